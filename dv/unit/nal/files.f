rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_cabac_tables_pkg.sv
rtl/pv_cabac_pkg.sv
rtl/pv_cabac_bin.sv
rtl/pv_cabac_ctx.sv
rtl/pv_cabac_arith.sv
rtl/pv_cabac_put.sv
rtl/pv_cabac_coder.sv
rtl/pv_cabac_nal.sv
rtl/pv_cabac_ring.sv
rtl/pv_cabac_fifo.sv
rtl/pv_cabac.sv
dv/common/tb_stop_on_error.sv
dv/unit/nal/tb_nal.sv
