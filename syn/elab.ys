# Structural checks of the whole design: latches, loops, undriven and multiply driven nets
read_slang -DSYNTHESIS -f rtl/tg_top.f --top tg_top {PARAMS} {HIERARCHY}
hierarchy -check -top tg_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit
stat -top tg_top
