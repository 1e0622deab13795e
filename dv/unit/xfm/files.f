rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_xfm_fdct.sv
rtl/pv_xfm_quant.sv
rtl/pv_xfm_inv.sv
rtl/pv_xfm_mc.sv
rtl/pv_xfm_dc.sv
rtl/pv_xfm_quant8.sv
rtl/pv_xfm_blk8.sv
rtl/pv_xfm_engine8.sv
rtl/pv_xfm_recon.sv
rtl/pv_xfm_sum.sv
rtl/pv_xfm_rows.sv
rtl/pv_xfm_chroma.sv
rtl/pv_xfm_engine4.sv
rtl/pv_xfm.sv
dv/common/tb_stop_on_error.sv
dv/unit/xfm/tb_xfm.sv
