rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/pv_cabac_tables_pkg.sv
rtl/pv_cabac_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_syn_pkg.sv
rtl/pv_syn_mvp.sv
rtl/pv_intra_bins.sv
dv/common/tb_stop_on_error.sv
dv/unit/bins/tb_bins.sv
