-f rtl/pv_top.f
-f rtl/sim/models.f
dv/top/tb_axi_mem.sv
dv/top/tb_top.sv
