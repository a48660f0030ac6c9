# Whole-design elaboration: no latches, loops, undriven or multiply driven nets
read_slang -f rtl/qh_rnic.f --top qh_rnic
hierarchy -check -top qh_rnic
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
