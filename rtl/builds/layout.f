-GDQ_WIDTH=16
-GDEVICE_WIDTH=16
-GRANKS=1
-GQUEUE_DEPTH=8
-GPORTS=2
