rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_cabac_ring.sv
dv/common/tb_stop_on_error.sv
dv/mutants/tests/ring_space/tb_ring_space.sv
