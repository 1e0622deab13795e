rtl/pv_pkg.sv
rtl/pv_cabac_tables_pkg.sv
rtl/pv_cabac_pkg.sv
rtl/pv_syn_tables_pkg.sv
rtl/pv_syn_pkg.sv
rtl/sim/fakeregfile_128x64.sv
rtl/sim/fakeregfile_64x64.sv
rtl/sim/fakeregfile_32x46.sv
rtl/pv_ram_1r1w.sv
rtl/pv_syn_cavlc.sv
rtl/pv_syn_nb.sv
rtl/pv_syn_mvp.sv
rtl/pv_syn_hdr.sv
rtl/pv_syn_mb.sv
rtl/pv_syn_cabac.sv
rtl/pv_syn_pack.sv
rtl/pv_syn.sv
dv/common/tb_stop_on_error.sv
dv/unit/syn/tb_syn.sv
