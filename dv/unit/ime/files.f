rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_ime_absdiff.sv
rtl/pv_ime_sad41.sv
rtl/pv_ime_pred.sv
rtl/pv_ime_coarse.sv
rtl/pv_ime_fine.sv
rtl/pv_ime.sv
dv/common/tb_stop_on_error.sv
dv/unit/ime/tb_ime.sv
