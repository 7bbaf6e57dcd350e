[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_admin_log_pkg.sv sm_fifo.sv sm_admin_log_beats.sv sm_admin_log_beats_formal.sv --top sm_admin_log_beats_formal
prep -top sm_admin_log_beats_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_admin_log_pkg.sv
../rtl/common/sm_fifo.sv
../rtl/sm_admin_log_beats.sv
sm_admin_log_beats_formal.sv
