[tasks]
n3w2
n4w2
wait_n3w2

[options]
mode prove

[engines]
abc pdr

[script]
n3w2: read_slang -DSYNTHESIS tg_formal_reset.sv tg_rr_arb.sv tg_wrr_arb.sv tg_arb_wait_formal.sv tg_wrr_arb_formal.sv --top tg_wrr_arb_formal -G N=3 -G WeightW=2 -G CheckWait=0
n4w2: read_slang -DSYNTHESIS tg_formal_reset.sv tg_rr_arb.sv tg_wrr_arb.sv tg_arb_wait_formal.sv tg_wrr_arb_formal.sv --top tg_wrr_arb_formal -G N=4 -G WeightW=2 -G CheckWait=0
wait_n3w2: read_slang -DSYNTHESIS tg_formal_reset.sv tg_rr_arb.sv tg_wrr_arb.sv tg_arb_wait_formal.sv tg_wrr_arb_formal.sv --top tg_wrr_arb_formal -G N=3 -G WeightW=2
prep -top tg_wrr_arb_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_rr_arb.sv
../rtl/common/tg_wrr_arb.sv
tg_arb_wait_formal.sv
tg_wrr_arb_formal.sv
tg_formal_reset.sv
