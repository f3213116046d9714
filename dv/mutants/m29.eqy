# The shape choice is elaborated only in the macro build, so the flop build
# of the mutant is compared with the unchanged RAM
[gold]
read_slang -DSYNTHESIS +incdir+rtl/common rtl/pkg/tg_pkg.sv rtl/common/tg_ram_1r1w.sv --top tg_ram_1r1w -G Depth=64 -G Width=100
prep -top tg_ram_1r1w

[gate]
read_slang -DSYNTHESIS +incdir+rtl/common rtl/pkg/tg_pkg.sv {COPY}/rtl/common/tg_ram_1r1w.sv --top tg_ram_1r1w -G Depth=64 -G Width=100
prep -top tg_ram_1r1w

[strategy sby]
use sby
depth 2
engine smtbmc
