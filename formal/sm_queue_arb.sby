[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_queue_rr.sv sm_queue_arb.sv sm_queue_arb_formal.sv --top sm_queue_arb_formal
cover: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -DSM_FORMAL_COVER sm_pkg.sv sm_queue_rr.sv sm_queue_arb.sv sm_queue_arb_formal.sv --top sm_queue_arb_formal
prep -top sm_queue_arb_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_queue_rr.sv
../rtl/sm_queue_arb.sv
sm_queue_arb_formal.sv
