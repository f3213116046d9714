[tasks]
id4
id8

[options]
mode prove

[engines]
abc pdr

[script]
id4: read_slang -DSYNTHESIS tg_formal_reset.sv tg_mem_idpool.sv tg_mem_idpool_formal.sv --top tg_mem_idpool_formal -G NumId=4
id8: read_slang -DSYNTHESIS tg_formal_reset.sv tg_mem_idpool.sv tg_mem_idpool_formal.sv --top tg_mem_idpool_formal -G NumId=8
prep -top tg_mem_idpool_formal

[files]
../rtl/common/tg_assert.svh
../rtl/mem/tg_mem_idpool.sv
tg_mem_idpool_formal.sv
tg_formal_reset.sv
