[tasks]
depth3

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS tg_formal_reset.sv tg_ram_1r1w.sv tg_xbar_queue.sv tg_xbar_queue_formal.sv --top tg_xbar_queue_formal -G Depth=3 -G DataW=1
prep -top tg_xbar_queue_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_ram_1r1w.sv
../rtl/xbar/tg_xbar_queue.sv
tg_xbar_queue_formal.sv
tg_formal_reset.sv
