rtl/pv_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_win_fetch.sv
rtl/pv_win_srcfetch.sv
rtl/pv_win_luma.sv
rtl/pv_win_chroma.sv
rtl/pv_win_src.sv
rtl/pv_win.sv
dv/unit/win/tb_win.sv
