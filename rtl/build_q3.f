+define+SM_NUM_CHANNELS=2
+define+SM_DIES_PER_CHANNEL=1
+define+SM_NUM_IO_QUEUES=3
-F sm_rtl.f
