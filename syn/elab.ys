# Structural checks: latches, loops, undriven and multiply driven nets
read_slang -DSYNTHESIS -f rtl/tg_top.f --top {TOP} {OPTIONS}
hierarchy -check -top {TOP}
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
stat -top {TOP}
