+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/common/tg_fifo.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_ram_1r1w.sv
rtl/l2/tg_l2sync.sv
dv/unit/l2sync/tb_l2sync.sv
