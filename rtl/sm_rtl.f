sm_pkg.sv
sm_bch_tables_pkg.sv
sm_chan_pkg.sv
sm_dma_pkg.sv
sm_vector_pkg.sv
sm_wbuf_pkg.sv
sm_admin_log_pkg.sv
sm_chunk_pkg.sv
common/sm_reset_sync.sv
common/sm_ram_1r1w.sv
common/sm_ram_sp.sv
common/sm_fifo.sv
common/sm_fifo_ram.sv
common/sm_rr_arb.sv
common/sm_skid.sv
sm_regs_msix.sv
sm_regs.sv
sm_queue_arb.sv
sm_queue_db.sv
sm_queue_fetch.sv
sm_queue_irq.sv
sm_queue_post.sv
sm_queue_qop.sv
sm_queue_rr.sv
sm_queue.sv
sm_admin_page.sv
sm_admin_feat.sv
sm_admin_aer.sv
sm_admin_align.sv
sm_admin_chunk.sv
sm_admin_log_count.sv
sm_admin_log_errors.sv
sm_admin_log_smart.sv
sm_admin_log_beats.sv
sm_admin_log.sv
sm_admin.sv
sm_dma_bch.sv
sm_dma_bufrd.sv
sm_dma_copy.sv
sm_dma_fill.sv
sm_dma_prp.sv
sm_dma_qlane.sv
sm_dma_rd.sv
sm_dma_wlane.sv
sm_dma_wr.sv
sm_dma.sv
sm_vector_admit.sv
sm_vector_dispatch.sv
sm_vector_fill.sv
sm_vector_front.sv
sm_vector_list.sv
sm_vector_walk.sv
sm_vector.sv
sm_chunk_pool.sv
sm_chunk_scan.sv
sm_chunk_record.sv
sm_chunk_pad.sv
sm_chunk_offline.sv
sm_chunk_table.sv
sm_chunk_update.sv
sm_chunk_note.sv
sm_chunk.sv
sm_wbuf_copy.sv
sm_wbuf_fill.sv
sm_wbuf_rd.sv
sm_wbuf_ref.sv
sm_wbuf_win.sv
sm_wbuf_win_seq.sv
sm_wbuf_opslot.sv
sm_wbuf_wr.sv
sm_wbuf_wrarb.sv
sm_wbuf.sv
sm_sched_alloc.sv
sm_sched_die.sv
sm_sched_report.sv
sm_sched.sv
sm_chan_bus.sv
sm_chan_die.sv
sm_chan_pgbuf.sv
sm_chan_rdbuf.sv
sm_chan.sv
sm_bch_bm.sv
sm_bch_chien.sv
sm_bch_dec.sv
sm_bch_enc.sv
sm_bch_gf_mul.sv
sm_bch_out.sv
sm_bch_syndrome.sv
sm_bch.sv
sm_recover_pkg.sv
sm_recover_op.sv
sm_recover_output.sv
sm_recover_tag.sv
sm_recover.sv
sm_enc_source.sv
sm_media_route.sv
sm_top.sv
