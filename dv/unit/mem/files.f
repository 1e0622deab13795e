rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_mem_stage.sv
rtl/pv_mem_rd.sv
rtl/pv_mem_wr.sv
rtl/pv_mem.sv
dv/common/tb_stop_on_error.sv
dv/unit/mem/tb_mem_pkg.sv
dv/unit/mem/tb_mem_axi.sv
dv/unit/mem/tb_mem.sv
