# Proof for mutant m01 on the unchanged RTL: whenever the sync request unit
# would take its waiting request, the sync engine is ready
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 7
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS +incdir+. tg_formal_reset.sv tg_pkg.sv tg_l1_pkg.sv tg_rr_arb.sv tg_ram_1r1w.sv tg_fifo.sv tg_l1_sysrel.sv tg_sync_epoch.sv tg_sync.sv tg_l1_syncreq.sv m01_formal.sv --top tg_m01_formal
prep -top tg_m01_formal

[files]
../../rtl/common/tg_assert.svh
../../rtl/pkg/tg_pkg.sv
../../rtl/l1/tg_l1_pkg.sv
../../rtl/common/tg_rr_arb.sv
../../rtl/common/tg_ram_1r1w.sv
../../rtl/common/tg_fifo.sv
../../rtl/l1/tg_l1_sysrel.sv
../../rtl/l1/tg_sync_epoch.sv
../../rtl/l1/tg_sync.sv
../../rtl/l1/tg_l1_syncreq.sv
m01_formal.sv
../../formal/tg_formal_reset.sv
