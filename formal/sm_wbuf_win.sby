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
read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_fifo.sv sm_skid.sv sm_ram_1r1w.sv sm_ram_sp.sv sm_rr_arb.sv sm_wbuf_pkg.sv sm_wbuf_win_seq.sv sm_wbuf_opslot.sv sm_wbuf_win.sv sm_wbuf_win_formal.sv --top sm_wbuf_win_formal
prep -top sm_wbuf_win_formal

[files]
../rtl/sm_pkg.sv
../rtl/common/sm_fifo.sv
../rtl/common/sm_skid.sv
../rtl/common/sm_ram_1r1w.sv
../rtl/common/sm_ram_sp.sv
../rtl/common/sm_rr_arb.sv
../rtl/sm_wbuf_pkg.sv
../rtl/sm_wbuf_win_seq.sv
../rtl/sm_wbuf_opslot.sv
../rtl/sm_wbuf_win.sv
sm_wbuf_win_formal.sv
