checkers/sm_hs_checker.sv
checkers/sm_fifo_checker.sv
checkers/sm_admin_checker.sv
checkers/sm_bch_checker.sv
checkers/sm_chan_checker.sv
checkers/sm_chan_die_checker.sv
checkers/sm_chunk_checker.sv
checkers/sm_dma_checker.sv
checkers/sm_dma_copy_checker.sv
checkers/sm_dma_prp_checker.sv
checkers/sm_queue_checker.sv
checkers/sm_recover_checker.sv
checkers/sm_regs_checker.sv
checkers/sm_sched_checker.sv
checkers/sm_vector_checker.sv
checkers/sm_vector_list_checker.sv
checkers/sm_wbuf_checker.sv
checkers/sm_wbuf_count_checker.sv
checkers/sm_wbuf_copy_checker.sv
checkers/sm_wbuf_wrarb_checker.sv
checkers/sm_wbuf_opslot_checker.sv
checkers/sm_chunk_record_checker.sv
checkers/sm_chunk_pad_checker.sv
checkers/sm_media_route_checker.sv
checkers/sm_enc_source_checker.sv
checkers/sm_admin_log_checker.sv
checkers/sm_chunk_note_checker.sv
checkers/sm_admin_log_count_checker.sv
checkers/sm_admin_log_smart_checker.sv
checkers/sm_admin_log_errors_checker.sv
checkers/sm_sched_die_checker.sv
checkers/sm_ram_1r1w_checker.sv
