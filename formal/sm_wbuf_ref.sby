[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_ram_1r1w.sv sm_wbuf_ref.sv sm_wbuf_ref_formal.sv --top sm_wbuf_ref_formal
prep -top sm_wbuf_ref_formal

[files]
../rtl/sm_pkg.sv
../rtl/common/sm_ram_1r1w.sv
../rtl/sm_wbuf_ref.sv
sm_wbuf_ref_formal.sv
