# Elaboration check of the whole design
read_slang -f rtl/pv_top.f -f rtl/sim/models.f --top pv_top
hierarchy -check -top pv_top
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
