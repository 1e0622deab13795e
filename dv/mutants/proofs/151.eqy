# Guard on a zero offset
# A zero offset held at 0 by the guard is still 0, so holding offsets at or below 0 instead of
# below 0 changes no output. The hold flag itself differs on a zero offset, so it is left
# unmatched and the offset after the hold is proved instead.

[gold]
read_slang {gold}/pv_pkg.sv {gold}/pv_slot_rc.sv --top pv_slot_rc
prep -top pv_slot_rc

[gate]
read_slang {gate}/pv_pkg.sv {gate}/pv_slot_rc.sv --top pv_slot_rc
prep -top pv_slot_rc

[match *]
gold-nomatch guard_held
gate-nomatch guard_held

# Prove each signal as one partition instead of each bit
[collect *]
join *

[strategy sat]
use sat
depth 5
