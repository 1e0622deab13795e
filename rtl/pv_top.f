rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_ram_sp.sv
rtl/pv_sync.sv
rtl/pv_fifo.sv
rtl/pv_ctl.sv
rtl/pv_slot_rc.sv
rtl/pv_slot_escape.sv
rtl/pv_slot_map.sv
rtl/pv_slot.sv
rtl/pv_mem_stage.sv
rtl/pv_mem_rd.sv
rtl/pv_mem_wr.sv
rtl/pv_mem.sv
rtl/pv_win_fetch.sv
rtl/pv_win_srcfetch.sv
rtl/pv_win_luma.sv
rtl/pv_win_chroma.sv
rtl/pv_win_src.sv
rtl/pv_win.sv
rtl/pv_ime_absdiff.sv
rtl/pv_ime_sad41.sv
rtl/pv_ime_pred.sv
rtl/pv_ime_coarse.sv
rtl/pv_ime_fine.sv
rtl/pv_ime.sv
rtl/pv_fme_pkg.sv
rtl/pv_fme_interp.sv
rtl/pv_fme_satd.sv
rtl/pv_fme_best.sv
rtl/pv_fme_choice.sv
rtl/pv_fme_skip.sv
rtl/pv_fme.sv
rtl/pv_intra_pred.sv
rtl/pv_intra_i4.sv
rtl/pv_intra_i8.sv
rtl/pv_intra_skip.sv
rtl/pv_intra_sad.sv
rtl/pv_xfm_fdct.sv
rtl/pv_xfm_quant.sv
rtl/pv_xfm_inv.sv
rtl/pv_xfm_quant8.sv
rtl/pv_xfm_blk8.sv
rtl/pv_xfm_engine8.sv
rtl/pv_xfm_recon.sv
rtl/pv_xfm_mc.sv
rtl/pv_xfm_dc.sv
rtl/pv_xfm_sum.sv
rtl/pv_xfm_rows.sv
rtl/pv_xfm_chroma.sv
rtl/pv_xfm_engine4.sv
rtl/pv_xfm.sv
rtl/pv_cabac_tables_pkg.sv
rtl/pv_cabac_pkg.sv
rtl/pv_syn_tables_pkg.sv
rtl/pv_syn_pkg.sv
rtl/pv_syn_cavlc.sv
rtl/pv_syn_nb.sv
rtl/pv_syn_mvp.sv
rtl/pv_syn_hdr.sv
rtl/pv_syn_mb.sv
rtl/pv_syn_cabac.sv
rtl/pv_syn_pack.sv
rtl/pv_syn.sv
rtl/pv_cabac_bin.sv
rtl/pv_cabac_ctx.sv
rtl/pv_cabac_arith.sv
rtl/pv_cabac_put.sv
rtl/pv_cabac_coder.sv
rtl/pv_cabac_nal.sv
rtl/pv_cabac_ring.sv
rtl/pv_cabac_fifo.sv
rtl/pv_cabac.sv
rtl/pv_dbf_pkg.sv
rtl/pv_dbf_filter.sv
rtl/pv_dbf_bs.sv
rtl/pv_dbf_store.sv
rtl/pv_dbf_wbuf.sv
rtl/pv_dbf.sv
rtl/pv_intra_bins.sv
rtl/pv_intra_pcm.sv
rtl/pv_intra_nbr.sv
rtl/pv_intra_rec.sv
rtl/pv_intra.sv
rtl/pv_top.sv
