# Unbounded by k-induction over 6 steps, for the read credit count alone
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_mem -G FILL_FIRST=1 pv_pkg.sv pv_ram_1r1w.sv pv_fifo.sv pv_mem_stage.sv pv_mem_rd.sv pv_mem_wr.sv pv_mem.sv fv_mem.sv
prep -top fv_mem
# Keep only the credit count and its invariants here, because mem_route runs the unit checks
chformal -assert -remove a:src=pv_mem*
memory_map

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_ram_1r1w.sv
../../rtl/pv_fifo.sv
../../rtl/pv_mem_stage.sv
../../rtl/pv_mem_rd.sv
../../rtl/pv_mem_wr.sv
../../rtl/pv_mem.sv
fv_mem.sv
