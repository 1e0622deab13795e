# Bounded from reset at 24 steps. All 16 read credits can be in use at step 22,
# and a read beyond them would be counted by step 23.
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_mem -G FILL_FIRST=1 pv_pkg.sv pv_ram_1r1w.sv pv_fifo.sv pv_mem_stage.sv pv_mem_rd.sv pv_mem_wr.sv pv_mem.sv fv_mem.sv
prep -top fv_mem
# Keep only the credit count here, because mem_route runs the unit checks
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
