+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/common/tg_fifo.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_wrr_arb.sv
rtl/common/tg_ram_1r1w.sv
rtl/mem/tg_mem_pkg.sv
rtl/mem/tg_mem_idpool.sv
rtl/mem/tg_mem_sched.sv
rtl/mem/tg_mem_reg.sv
rtl/mem/tg_mem_ids.sv
rtl/mem/tg_mem_rd.sv
rtl/mem/tg_mem_wr.sv
rtl/mem/tg_mem.sv
dv/unit/mem/tb_tg_mem.sv
