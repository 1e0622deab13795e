rtl/pv_pkg.sv
rtl/pv_dbf_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_dbf_filter.sv
rtl/pv_dbf_bs.sv
rtl/pv_dbf_store.sv
rtl/pv_dbf_wbuf.sv
rtl/pv_dbf.sv
dv/common/tb_stop_on_error.sv
dv/unit/dbf/tb_dbf.sv
