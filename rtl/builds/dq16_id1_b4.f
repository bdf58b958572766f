-GDQ_WIDTH=16
-GDEVICE_WIDTH=16
-GRANKS=1
-GQUEUE_DEPTH=8
-GPORTS=2
-GID_WIDTH=1
-GBUFFER_LINES=4
-GMERGE_SLOTS=1
