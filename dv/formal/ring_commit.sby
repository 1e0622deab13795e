# Unbounded by k-induction over 8 steps
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_ring pv_pkg.sv pv_ram_1r1w.sv pv_fifo.sv pv_cabac_ring.sv fv_ring.sv
prep -top fv_ring
memory_map

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_ram_1r1w.sv
../../rtl/pv_fifo.sv
../../rtl/pv_cabac_ring.sv
fv_ring.sv
