rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_ram_sp.sv
dv/common/tb_stop_on_error.sv
dv/unit/ram/tb_ram_check.sv
dv/unit/ram/tb_ram.sv
