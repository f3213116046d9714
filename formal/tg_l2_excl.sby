[tasks]
buf2
cover

[options]
buf2: mode prove
buf2: depth 4
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS tg_formal_reset.sv tg_pkg.sv tg_mem_pkg.sv tg_l2_pkg.sv tg_l2_excl.sv tg_l2_excl_reads.sv tg_l2_excl_formal.sv --top tg_l2_excl_formal
prep -top tg_l2_excl_formal

[files]
../rtl/common/tg_assert.svh
../rtl/pkg/tg_pkg.sv
../rtl/mem/tg_mem_pkg.sv
../rtl/l2/tg_l2_pkg.sv
../rtl/l2/tg_l2_excl.sv
tg_l2_excl_reads.sv
tg_l2_excl_formal.sv
tg_formal_reset.sv
