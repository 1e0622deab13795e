rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
dv/common/tb_stop_on_error.sv
dv/unit/fifo/tb_fifo_check.sv
dv/unit/fifo/tb_fifo.sv
