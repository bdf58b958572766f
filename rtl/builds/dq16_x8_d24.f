-GDQ_WIDTH=16
-GDEVICE_WIDTH=8
-GRANKS=1
-GQUEUE_DEPTH=24
-GPORTS=3
