# Row credit cast width
# The credit subtracts a 7-bit macroblock row count, so a cast to CREDIT_W - 1 (7) bits keeps its value.

[gold]
read_slang {gold}/pv_pkg.sv {gold}/sim/fakeregfile_128x64.sv {gold}/sim/fakeregfile_64x64.sv {gold}/sim/fakeregfile_32x46.sv {gold}/pv_ram_1r1w.sv {gold}/pv_fifo.sv {gold}/pv_sync.sv {gold}/pv_ctl.sv --top pv_ctl
prep -top pv_ctl
memory_map

[gate]
read_slang {gate}/pv_pkg.sv {gate}/sim/fakeregfile_128x64.sv {gate}/sim/fakeregfile_64x64.sv {gate}/sim/fakeregfile_32x46.sv {gate}/pv_ram_1r1w.sv {gate}/pv_fifo.sv {gate}/pv_sync.sv {gate}/pv_ctl.sv --top pv_ctl
prep -top pv_ctl
memory_map

# Prove each signal as one partition, because a partition for every bit of the 462-bit
# configuration and the register file gives about 1,500 yosys runs
[collect *]
join *

[strategy sat]
use sat
depth 5
