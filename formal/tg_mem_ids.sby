[tasks]
id4

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS tg_formal_reset.sv tg_ids_pkg_formal.sv tg_ids_mem_pkg_formal.sv tg_mem_idpool.sv tg_mem_ids.sv tg_mem_ids_formal.sv --top tg_mem_ids_formal
prep -top tg_mem_ids_formal

[files]
../rtl/common/tg_assert.svh
../rtl/mem/tg_mem_idpool.sv
../rtl/mem/tg_mem_ids.sv
tg_ids_pkg_formal.sv
tg_ids_mem_pkg_formal.sv
tg_mem_ids_formal.sv
tg_formal_reset.sv
