-GDQ_WIDTH=32
-GDEVICE_WIDTH=8
-GRANKS=2
-GQUEUE_DEPTH=16
-GPORTS=2
