[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 6

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_admin_log_pkg.sv sm_admin_log_count.sv sm_admin_log_errors.sv sm_admin_log_errors_formal.sv --top sm_admin_log_errors_formal
cover: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -G FREE_START=1 sm_pkg.sv sm_admin_log_pkg.sv sm_admin_log_count.sv sm_admin_log_errors.sv sm_admin_log_errors_formal.sv --top sm_admin_log_errors_formal
prep -top sm_admin_log_errors_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_admin_log_pkg.sv
../rtl/sm_admin_log_count.sv
../rtl/sm_admin_log_errors.sv
sm_admin_log_errors_formal.sv
