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
read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_sched_die.sv sm_sched_die_formal.sv --top sm_sched_die_formal
prep -top sm_sched_die_formal

[files]
../rtl/sm_pkg.sv
../rtl/sm_sched_die.sv
sm_sched_die_formal.sv
