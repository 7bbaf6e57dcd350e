[tasks]
prove

[options]
prove: mode prove
prove: depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_queue_rr.sv sm_queue_irq.sv sm_queue_irq_formal.sv --top sm_queue_irq_formal
prep -top sm_queue_irq_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_queue_rr.sv
../rtl/sm_queue_irq.sv
sm_queue_irq_formal.sv
