# Backlog clamp at all ones
# A sum equal to the largest backlog gives the same value whether it is clamped or truncated,
# so clamping from that value up instead of above it changes no output.

[gold]
read_slang {gold}/pv_pkg.sv {gold}/pv_slot_escape.sv --top pv_slot_escape
prep -top pv_slot_escape

[gate]
read_slang {gate}/pv_pkg.sv {gate}/pv_slot_escape.sv --top pv_slot_escape
prep -top pv_slot_escape

# Prove each signal as one partition instead of each bit
[collect *]
join *

[strategy sat]
use sat
depth 5
