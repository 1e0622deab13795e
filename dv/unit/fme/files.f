rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_fme_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fme_interp.sv
rtl/pv_fme_satd.sv
rtl/pv_fme_best.sv
rtl/pv_fme_choice.sv
rtl/pv_fme_skip.sv
rtl/pv_fme.sv
dv/common/tb_stop_on_error.sv
dv/unit/fme/tb_fme.sv
