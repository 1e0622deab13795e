# Unbounded by k-induction over 6 steps
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fv_slot -G ERRORS=1 pv_pkg.sv pv_slot_rc.sv pv_slot_escape.sv pv_slot_map.sv pv_slot.sv fv_slot.sv
prep -top fv_slot

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_slot_rc.sv
../../rtl/pv_slot_escape.sv
../../rtl/pv_slot_map.sv
../../rtl/pv_slot.sv
fv_slot.sv
