+incdir+rtl/common
rtl/common/tg_wfq.sv
dv/unit/wfq/tb_wfq.sv
