[tasks]
grant
span

[options]
grant: mode prove
span: mode bmc
span: depth 20

[engines]
grant: abc pdr
span: abc bmc3

[script]
grant: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal -G CheckSpan=0
span: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal
prep -top tg_wfq_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_wfq.sv
tg_wfq_formal.sv
tg_formal_reset.sv
