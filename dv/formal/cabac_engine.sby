[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top fv_cabac pv_pkg.sv pv_cabac_tables_pkg.sv pv_cabac_pkg.sv pv_cabac_arith.sv fv_cabac.sv
prep -top fv_cabac

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_cabac_tables_pkg.sv
../../rtl/pv_cabac_pkg.sv
../../rtl/pv_cabac_arith.sv
fv_cabac.sv
