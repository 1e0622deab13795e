rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_intra_pred.sv
rtl/pv_intra_i4.sv
rtl/pv_intra_i8.sv
rtl/pv_intra_skip.sv
rtl/pv_intra_sad.sv
rtl/pv_syn_pkg.sv
rtl/pv_syn_mvp.sv
rtl/pv_intra_bins.sv
rtl/pv_intra_pcm.sv
rtl/pv_intra_nbr.sv
rtl/pv_intra_rec.sv
rtl/pv_intra.sv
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
dv/common/tb_stop_on_error.sv
dv/unit/intra/tb_intra.sv
