[tasks]
grant
span
grant_late
span_late

[options]
grant: mode prove
grant_late: mode prove
span: mode bmc
span: depth 20
span_late: mode bmc
span_late: depth 20

[engines]
grant: abc pdr
grant_late: abc pdr
span: abc bmc3
span_late: abc bmc3

[script]
grant: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal -G CheckSpan=0
span: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal
grant_late: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal -G CheckSpan=0 -G LateAccept=1 -G LateCharge=1
span_late: read_slang -DSYNTHESIS tg_formal_reset.sv tg_wfq.sv tg_wfq_formal.sv --top tg_wfq_formal -G LateAccept=1 -G LateCharge=1
prep -top tg_wfq_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_wfq.sv
tg_wfq_formal.sv
tg_formal_reset.sv
