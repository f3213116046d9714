rtl/pkg/tg_pkg.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_fifo.sv
rtl/common/tg_ram_1r1w.sv
rtl/l1/tg_l1wr_track.sv
rtl/l1/tg_l1wr.sv
rtl/l1/tg_l1wr_room.sv
rtl/l1/tg_sync_epoch.sv
rtl/l1/tg_sync.sv
rtl/l1/tg_l1_write.sv
dv/unit/l1_write/tb_l1_write.sv
