rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/pv_xfm_quant8.sv
rtl/pv_xfm_blk8.sv
dv/common/tb_stop_on_error.sv
dv/unit/xfm8/tb_xfm8.sv
