rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_win_fetch.sv
rtl/pv_win_srcfetch.sv
rtl/pv_win_luma.sv
rtl/pv_win_chroma.sv
rtl/pv_win_src.sv
rtl/pv_win.sv
dv/common/tb_stop_on_error.sv
dv/unit/win/tb_win.sv
