rtl/pkg/tg_pkg.sv
rtl/common/tg_fifo.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_ram_sp.sv
rtl/common/tg_ram_1r1w.sv
rtl/l1/tg_l1_pkg.sv
rtl/l1/tg_coal.sv
rtl/l1/tg_l1rd.sv
rtl/l1/tg_l1mshr.sv
rtl/l1/tg_l1mshr_grant.sv
rtl/l1/tg_l1mshr_send.sv
rtl/l1/tg_l1mshr_wst.sv
rtl/l1/tg_l1_oq.sv
rtl/l1/tg_l1wr_track.sv
rtl/l1/tg_l1wr.sv
rtl/l1/tg_l1wr_room.sv
rtl/l1/tg_sync_epoch.sv
rtl/l1/tg_sync.sv
rtl/l1/tg_l1_write.sv
rtl/l1/tg_l1_pipe.sv
rtl/l1/tg_l1_syncreq.sv
rtl/l1/tg_l1_amorel.sv
rtl/l1/tg_l1_activity.sv
rtl/l1/tg_l1.sv
rtl/l1/tg_l1_sysrel.sv
rtl/l1/tg_l1_rsp.sv
dv/unit/l1/tb_l1.sv
