+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/mem/tg_mem_pkg.sv
rtl/mem/tg_mem_reg.sv
dv/unit/mem/tb_tg_mem_reg.sv
