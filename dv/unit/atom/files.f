+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/l2/tg_atom.sv
dv/unit/atom/tb_atom.sv
