+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/common/tg_fifo.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_wrr_arb.sv
rtl/common/tg_ram_1r1w.sv
rtl/xbar/tg_xbar_queue.sv
rtl/xbar/tg_xbar_req.sv
rtl/xbar/tg_xbar_req_pick.sv
rtl/xbar/tg_xbar_rsp.sv
rtl/xbar/tg_xbar_probe.sv
rtl/xbar/tg_xbar.sv
dv/unit/xbar/tb_xbar.sv
