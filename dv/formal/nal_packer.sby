[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top fv_nal pv_pkg.sv pv_cabac_tables_pkg.sv pv_cabac_pkg.sv pv_cabac_nal.sv fv_nal.sv
prep -top fv_nal

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_cabac_tables_pkg.sv
../../rtl/pv_cabac_pkg.sv
../../rtl/pv_cabac_nal.sv
fv_nal.sv
