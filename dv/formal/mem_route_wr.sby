# Unbounded by k-induction over 2 steps, for the write side of the routing checks
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_mem -G CHECK_RD=0 pv_pkg.sv pv_ram_1r1w.sv pv_fifo.sv pv_mem_stage.sv pv_mem_rd.sv pv_mem_wr.sv pv_mem.sv fv_mem.sv
prep -top fv_mem
# Drop the read path checks, which mem_route_rd and mem_route cover
chformal -assert -remove a:src=pv_mem_rd*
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
