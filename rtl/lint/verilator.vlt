`verilator_config

// Packages hold the vocabulary shared by every unit, so each build uses only part of it
lint_off -rule UNUSEDPARAM -file "*/pv_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pv_s3_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pv_syn_tables_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/pv_dbf_pkg.sv"
