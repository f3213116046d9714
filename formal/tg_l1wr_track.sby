[tasks]
ctx2
cover

[options]
ctx2: mode prove
cover: mode cover
ctx2: depth 5
cover: depth 19
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS tg_formal_reset.sv tg_track_pkg_formal.sv tg_rr_arb.sv tg_ram_1r1w.sv tg_l1wr_track.sv tg_l1wr_track_markers.sv tg_l1wr_track_formal.sv --top tg_l1wr_track_formal
prep -top tg_l1wr_track_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_rr_arb.sv
../rtl/common/tg_ram_1r1w.sv
../rtl/l1/tg_l1wr_track.sv
tg_track_pkg_formal.sv
tg_l1wr_track_markers.sv
tg_l1wr_track_formal.sv
tg_formal_reset.sv
