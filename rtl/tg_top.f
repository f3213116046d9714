+incdir+rtl/common
rtl/pkg/tg_pkg.sv
rtl/l1/tg_l1_pkg.sv
rtl/l2/tg_l2_pkg.sv
rtl/mem/tg_mem_pkg.sv
rtl/common/tg_fifo.sv
rtl/common/tg_ram_1r1w.sv
rtl/common/tg_ram_1r1w_macro.sv
rtl/common/tg_ram_sp.sv
rtl/common/tg_ram_sp_macro.sv
rtl/common/tg_rr_arb.sv
rtl/common/tg_rst_sync.sv
rtl/common/tg_wrr_arb.sv
rtl/common/tg_wfq.sv
rtl/l1/tg_coal.sv
rtl/l1/tg_l1.sv
rtl/l1/tg_l1_amorel.sv
rtl/l1/tg_l1_activity.sv
rtl/l1/tg_l1_oq.sv
rtl/l1/tg_l1_pipe.sv
rtl/l1/tg_l1_rsp.sv
rtl/l1/tg_l1_sysrel.sv
rtl/l1/tg_l1_syncreq.sv
rtl/l1/tg_l1_write.sv
rtl/l1/tg_l1mshr.sv
rtl/l1/tg_l1mshr_grant.sv
rtl/l1/tg_l1mshr_send.sv
rtl/l1/tg_l1mshr_wst.sv
rtl/l1/tg_l1rd.sv
rtl/l1/tg_l1wr.sv
rtl/l1/tg_l1wr_room.sv
rtl/l1/tg_l1wr_track.sv
rtl/l1/tg_sync.sv
rtl/l1/tg_sync_epoch.sv
rtl/xbar/tg_xbar.sv
rtl/xbar/tg_xbar_probe.sv
rtl/xbar/tg_xbar_queue.sv
rtl/xbar/tg_xbar_req.sv
rtl/xbar/tg_xbar_req_pick.sv
rtl/xbar/tg_xbar_rsp.sv
rtl/l2/tg_atom.sv
rtl/l2/tg_l2.sv
rtl/l2/tg_l2_ack.sv
rtl/l2/tg_l2_atom_track.sv
rtl/l2/tg_l2_atq.sv
rtl/l2/tg_l2_data.sv
rtl/l2/tg_l2_decide.sv
rtl/l2/tg_l2_excl.sv
rtl/l2/tg_l2_in.sv
rtl/l2/tg_l2_merge.sv
rtl/l2/tg_l2_pick.sv
rtl/l2/tg_l2_range.sv
rtl/l2/tg_l2_rsp.sv
rtl/l2/tg_l2_step.sv
rtl/l2/tg_l2_sysw.sv
rtl/l2/tg_l2_walk.sv
rtl/l2/tg_l2_wb.sv
rtl/l2/tg_l2_park.sv
rtl/l2/tg_l2mshr.sv
rtl/l2/tg_l2sync.sv
rtl/l2/tg_l2tag.sv
rtl/mem/tg_hinv.sv
rtl/mem/tg_mem.sv
rtl/mem/tg_mem_idpool.sv
rtl/mem/tg_mem_ids.sv
rtl/mem/tg_mem_rd.sv
rtl/mem/tg_mem_reg.sv
rtl/mem/tg_mem_sched.sv
rtl/mem/tg_mem_wr.sv
rtl/csr/tg_csr.sv
rtl/csr/tg_csr_errlog.sv
rtl/csr/tg_csr_stats.sv
rtl/tg_top.sv
