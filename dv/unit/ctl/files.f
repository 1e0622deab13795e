// Compile the testbench at -O0. Verilator inlines every APB task call into one process, so
// -O1 costs about 100 s more processor time to compile, and the run takes well under a second.
-MAKEFLAGS OPT_FAST=-O0
rtl/pv_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_fifo.sv
rtl/pv_sync.sv
rtl/pv_ctl.sv
dv/common/tb_stop_on_error.sv
dv/unit/ctl/tb_ctl.sv
