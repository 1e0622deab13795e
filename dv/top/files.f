-f rtl/pv_top.f
dv/top/tb_axi_mem.sv
dv/top/tb_top.sv
