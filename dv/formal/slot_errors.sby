# Bounded from reset at 37 steps with read, reconstruction and overflow errors allowed.
# A whole 4x2 frame can end at step 36.
[options]
mode bmc
depth 37

[engines]
abc bmc3

[script]
read_slang -DFORMAL --top fv_slot -G ERRORS=1 pv_pkg.sv pv_slot_rc.sv pv_slot_escape.sv pv_slot.sv fv_slot.sv
prep -top fv_slot

[files]
../../rtl/pv_pkg.sv
../../rtl/pv_slot_rc.sv
../../rtl/pv_slot_escape.sv
../../rtl/pv_slot.sv
fv_slot.sv
