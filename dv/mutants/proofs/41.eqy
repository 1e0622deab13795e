# Wider cast in the SATD column sum
# The sum is truncated to PART_W + 2 bits on assignment and every operand is unsigned, so
# widening one cast to PART_W + 3 bits only adds a carry bit that is dropped.

[gold]
read_slang {gold}/pv_pkg.sv {gold}/pv_fme_pkg.sv {gold}/pv_fme_satd.sv --top pv_fme_satd
prep -top pv_fme_satd

[gate]
read_slang {gate}/pv_pkg.sv {gate}/pv_fme_pkg.sv {gate}/pv_fme_satd.sv --top pv_fme_satd
prep -top pv_fme_satd

# Prove each signal as one partition instead of each bit
[collect *]
join *

[strategy sat]
use sat
depth 5
