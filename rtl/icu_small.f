icu_assembler.v
icu_bit_packer.v
icu_bit_reader.v
icu_coef_store.v
icu_crc32.v
icu_dec_buffer.v
icu_dec_front.v
icu_dec_lane.v
icu_dec_fetch.v
icu_dec_visit.v
icu_dec_summary.v
icu_dec_summary_kind.v
icu_dec_decide.v
icu_dec_update.v
icu_desc_check.v
icu_dwt_delay.v
icu_dwt_sat.v
icu_enc_geometry.v
icu_enc_lane.v
icu_enc_control.v
icu_enc_prescan.v
icu_enc_records.v
icu_enc_decode.v
icu_enc_emit.v
icu_enc_search.v
icu_enc_visit.v
icu_fifo.v
icu_fifo_ram.v
icu_fwd_col.v
icu_fwd_dwt.v
icu_fwd_engine.v
icu_fwd_lane.v
icu_fwd_linebuf.v
icu_fwd_pack.v
icu_fwd_row.v
icu_fwd_step.v
icu_hdr_check.v
icu_inv_col.v
icu_inv_dwt.v
icu_inv_engine.v
icu_inv_fetch.v
icu_inv_lane.v
icu_inv_row.v
icu_inv_step.v
icu_job_queue.v
icu_lane_buffer.v
icu_lift97_mul.v
icu_maxplane.v
icu_quality.v
icu_ram_1r1w.v
icu_ram_sp.v
icu_read_dma.v
icu_read_port.v
icu_read_raw.v
icu_read_unpack.v
icu_recon_store.v
icu_regs.v
icu_row_pair.v
icu_sample_pack.v
icu_scheduler.v
icu_secded_dec.v
icu_secded_enc.v
icu_tree_addr.v
icu_tree_writer.v
icu_write_dma.v
icu_write_ring.v
icu_write_rows.v
icu_top.v
