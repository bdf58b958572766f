-GDQ_WIDTH=64
-GDEVICE_WIDTH=16
-GRANKS=1
-GQUEUE_DEPTH=32
-GPORTS=4
