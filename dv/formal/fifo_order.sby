[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL --top fv_fifo pv_ram_1r1w.sv pv_fifo.sv fv_mark_count.sv fv_fifo.sv
prep -top fv_fifo
memory_map

[files]
../../rtl/pv_ram_1r1w.sv
../../rtl/pv_fifo.sv
fv_mark_count.sv
fv_fifo.sv
