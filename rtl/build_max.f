+define+SM_NUM_CHANNELS=16
+define+SM_DIES_PER_CHANNEL=8
+define+SM_NUM_IO_QUEUES=64
-F sm_rtl.f
