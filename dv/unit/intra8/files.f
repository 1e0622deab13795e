rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/pv_intra_pred.sv
rtl/pv_intra_i8.sv
dv/common/tb_stop_on_error.sv
dv/unit/intra8/tb_intra8.sv
