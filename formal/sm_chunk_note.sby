[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 4

[engines]
smtbmc bitwuzla

[script]
prove: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 sm_pkg.sv sm_ram_1r1w.sv sm_chunk_note.sv sm_chunk_note_formal.sv --top sm_chunk_note_formal
cover: read_slang -DSM_NUM_CHANNELS=2 -DSM_DIES_PER_CHANNEL=1 -DSM_NUM_IO_QUEUES=2 -G FREE_START=1 sm_pkg.sv sm_ram_1r1w.sv sm_chunk_note.sv sm_chunk_note_formal.sv --top sm_chunk_note_formal
prep -top sm_chunk_note_formal

[files]
../rtl/sm_pkg.sv
../rtl/common/sm_ram_1r1w.sv
../rtl/sm_chunk_note.sv
sm_chunk_note_formal.sv
