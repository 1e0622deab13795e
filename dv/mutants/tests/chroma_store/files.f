rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_xfm_chroma.sv
dv/common/tb_stop_on_error.sv
dv/mutants/tests/chroma_store/tb_chroma_store.sv
