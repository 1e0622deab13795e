rtl/pv_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fme.sv
dv/unit/fme/tb_fme.sv
