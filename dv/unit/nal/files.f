rtl/pv_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_cabac_nal.sv
rtl/pv_cabac_ring.sv
rtl/pv_cabac.sv
dv/unit/nal/tb_nal.sv
