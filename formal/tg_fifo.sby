[tasks]
flop5
flop4
ram

[options]
flop5: mode prove
flop4: mode prove
ram: mode prove
ram: depth 4

[engines]
flop5: abc pdr
flop4: abc pdr
ram: smtbmc bitwuzla

[script]
flop5: read_slang -DSYNTHESIS tg_formal_reset.sv tg_ram_1r1w.sv tg_fifo.sv tg_fifo_formal.sv --top tg_fifo_formal -G Depth=5 -G Width=4
flop4: read_slang -DSYNTHESIS tg_formal_reset.sv tg_ram_1r1w.sv tg_fifo.sv tg_fifo_formal.sv --top tg_fifo_formal -G Depth=4 -G Width=4
ram: read_slang -DSYNTHESIS tg_formal_reset.sv tg_ram_1r1w.sv tg_fifo.sv tg_fifo_formal.sv --top tg_fifo_formal -G Depth=16 -G Width=257 -G CheckW=4 -G EmptyLag=1
prep -top tg_fifo_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_ram_1r1w.sv
../rtl/common/tg_fifo.sv
tg_fifo_formal.sv
tg_formal_reset.sv
