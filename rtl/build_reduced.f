+define+SM_NUM_CHANNELS=8
+define+SM_DIES_PER_CHANNEL=4
+define+SM_NUM_IO_QUEUES=16
+define+SM_CHUNKS_PER_PU=64
-F sm_rtl.f
