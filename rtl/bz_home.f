rtl/bz_atomic.v
rtl/bz_copy_reg.v
rtl/bz_ctrl.v
rtl/bz_ctrl_counter.v
rtl/bz_ctrl_events.v
rtl/bz_data_buf.v
rtl/bz_db_grant.v
rtl/bz_db_lines.v
rtl/bz_drain.v
rtl/bz_fifo.v
rtl/bz_home.v
rtl/bz_io_port.v
rtl/bz_io_port_beat.v
rtl/bz_io_port_dec.v
rtl/bz_io_port_rd.v
rtl/bz_io_port_wr.v
rtl/bz_mem_port.v
rtl/bz_mesh_egress.v
rtl/bz_mesh_ingress.v
rtl/bz_mp_write.v
rtl/bz_ram_1r1w.v
rtl/bz_ram_1r1w_be.v
rtl/bz_ram_1rw.v
rtl/bz_ram_fifo.v
rtl/bz_rb_chain.v
rtl/bz_rb_credit.v
rtl/bz_rb_dispatch.v
rtl/bz_rb_head_copy.v
rtl/bz_recall.v
rtl/bz_req_buffer.v
rtl/bz_resp_collect.v
rtl/bz_sf_alloc.v
rtl/bz_sf_bank.v
rtl/bz_sf_compare.v
rtl/bz_sf_decide.v
rtl/bz_sf_ecc_dec.v
rtl/bz_sf_ecc_enc.v
rtl/bz_sf_ecc_fix.v
rtl/bz_sf_ecc_row.v
rtl/bz_sf_hold.v
rtl/bz_sf_outcome.v
rtl/bz_sf_pipe.v
rtl/bz_sf_update.v
rtl/bz_sf_victim.v
rtl/bz_sf_walk.v
rtl/bz_snoop_gen.v
rtl/bz_sync.v
rtl/bz_tracker.v
rtl/bz_trk_at_ports.v
rtl/bz_trk_book.v
rtl/bz_trk_entry.v
rtl/bz_trk_issue.v
rtl/bz_trk_job.v
rtl/bz_trk_line_rd.v
rtl/bz_trk_lookable.v
rtl/bz_trk_mem.v
rtl/bz_trk_popcount.v
rtl/bz_trk_resp.v
rtl/bz_trk_result.v
rtl/bz_trk_rr.v
rtl/bz_trk_surrender.v
