[tasks]
n5
n4

[options]
mode prove

[engines]
abc pdr

[script]
n5: read_slang -DSYNTHESIS tg_formal_reset.sv tg_rr_arb.sv tg_arb_wait_formal.sv tg_rr_arb_formal.sv --top tg_rr_arb_formal -G N=5
n4: read_slang -DSYNTHESIS tg_formal_reset.sv tg_rr_arb.sv tg_arb_wait_formal.sv tg_rr_arb_formal.sv --top tg_rr_arb_formal -G N=4
prep -top tg_rr_arb_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_rr_arb.sv
tg_arb_wait_formal.sv
tg_rr_arb_formal.sv
tg_formal_reset.sv
