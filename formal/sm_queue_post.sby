[tasks]
order
progress
cover

[options]
order: mode prove
order: depth 2
progress: mode prove
progress: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
order: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_fifo.sv sm_queue_rr.sv sm_queue_post.sv sm_queue_post_formal.sv --top sm_queue_post_formal
progress: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -DSM_FORMAL_PROGRESS sm_pkg.sv sm_fifo.sv sm_queue_rr.sv sm_queue_post.sv sm_queue_post_formal.sv --top sm_queue_post_formal
cover: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_fifo.sv sm_queue_rr.sv sm_queue_post.sv sm_queue_post_formal.sv --top sm_queue_post_formal
prep -top sm_queue_post_formal

[files]
../rtl/sm_pkg.sv
../rtl/common/sm_fifo.sv
../rtl/sm_queue_rr.sv
../rtl/sm_queue_post.sv
sm_queue_post_formal.sv
