rtl/pv_pkg.sv
rtl/pv_s3_pkg.sv
rtl/pv_ram_1r1w.sv
rtl/pv_ram_sp.sv
rtl/pv_sync.sv
rtl/pv_fifo.sv
rtl/pv_ctl.sv
rtl/pv_slot.sv
rtl/pv_mem.sv
rtl/pv_win.sv
rtl/pv_ime.sv
rtl/pv_fme.sv
rtl/pv_intra.sv
rtl/pv_xfm.sv
rtl/pv_syn.sv
rtl/pv_cabac.sv
rtl/pv_dbf.sv
rtl/pv_top.sv
