# Bounded from reset at 12 steps, with a two-cycle quiet period.
[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_mem pv_pkg.sv pv_ram_1r1w.sv pv_fifo.sv pv_mem_stage.sv pv_mem_rd.sv pv_mem_wr.sv pv_mem.sv fv_mem.sv
prep -top fv_mem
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
