# Bounded from reset at 24 steps
[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_cabac_fifo pv_ram_1r1w.sv pv_cabac_fifo.sv fv_mark_count.sv fv_cabac_fifo.sv
prep -top fv_cabac_fifo
memory_map

[files]
../../rtl/pv_ram_1r1w.sv
../../rtl/pv_cabac_fifo.sv
fv_mark_count.sv
fv_cabac_fifo.sv
