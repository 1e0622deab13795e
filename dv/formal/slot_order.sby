# Bounded from reset at 38 steps with no errors.
# A whole 4x2 frame can end at step 36.
[options]
mode bmc
depth 38

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_slot -G ERRORS=0 pv_pkg.sv pv_slot_rc.sv pv_slot_escape.sv pv_slot.sv fv_slot.sv
prep -top fv_slot

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_slot_rc.sv
../../rtl/pv_slot_escape.sv
../../rtl/pv_slot.sv
fv_slot.sv
