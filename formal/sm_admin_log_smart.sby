[tasks]
counts
busy
cover

[options]
counts: mode prove
counts: depth 3
busy: mode prove
busy: depth 3
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
counts: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_admin_log_pkg.sv sm_admin_log_count.sv sm_admin_log_smart.sv sm_admin_log_smart_formal.sv --top sm_admin_log_smart_formal
busy: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -G BUSY=1 sm_pkg.sv sm_admin_log_pkg.sv sm_admin_log_count.sv sm_admin_log_smart.sv sm_admin_log_smart_formal.sv --top sm_admin_log_smart_formal
cover: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -G FREE_START=1 sm_pkg.sv sm_admin_log_pkg.sv sm_admin_log_count.sv sm_admin_log_smart.sv sm_admin_log_smart_formal.sv --top sm_admin_log_smart_formal
prep -top sm_admin_log_smart_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_admin_log_pkg.sv
../rtl/sm_admin_log_count.sv
../rtl/sm_admin_log_smart.sv
sm_admin_log_smart_formal.sv
