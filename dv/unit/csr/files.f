+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/csr/tg_csr_stats.sv
rtl/csr/tg_csr_errlog.sv
rtl/csr/tg_csr.sv
dv/unit/csr/tb_tg_csr.sv
