[tasks]
alloc
cover
wait
order
out_fifo

[options]
alloc: mode prove
alloc: depth 3
cover: mode cover
cover: depth 16
cover: vcd off
wait: mode bmc
wait: depth 32
order: mode bmc
order: depth 10
out_fifo: mode prove

[engines]
alloc: smtbmc bitwuzla
cover: smtbmc bitwuzla
wait: abc bmc3
order: abc bmc3
out_fifo: abc pdr

[script]
alloc: read_slang -DSYNTHESIS tg_formal_reset.sv tg_xbar_pkg_formal.sv tg_rr_arb.sv tg_wrr_arb.sv tg_ram_1r1w.sv tg_fifo.sv tg_xbar_queue_model_formal.sv tg_xbar_req_pick.sv tg_xbar_req.sv tg_xbar_req_track.sv tg_xbar_req_formal.sv --top tg_xbar_req_formal -G EndToEnd=0
cover: read_slang -DSYNTHESIS tg_formal_reset.sv tg_xbar_pkg_formal.sv tg_rr_arb.sv tg_wrr_arb.sv tg_ram_1r1w.sv tg_fifo.sv tg_xbar_queue_model_formal.sv tg_xbar_req_pick.sv tg_xbar_req.sv tg_xbar_req_track.sv tg_xbar_req_formal.sv --top tg_xbar_req_formal -G EndToEnd=0
wait: read_slang -DSYNTHESIS tg_formal_reset.sv tg_xbar_pkg_formal.sv tg_rr_arb.sv tg_wrr_arb.sv tg_ram_1r1w.sv tg_fifo.sv tg_xbar_queue_model_formal.sv tg_xbar_req_pick.sv tg_xbar_req.sv tg_xbar_req_track.sv tg_xbar_req_formal.sv --top tg_xbar_req_formal -G EndToEnd=0 -G CheckWait=1
order: read_slang -DSYNTHESIS tg_formal_reset.sv tg_xbar_pkg_formal.sv tg_rr_arb.sv tg_wrr_arb.sv tg_ram_1r1w.sv tg_fifo.sv tg_xbar_queue.sv tg_xbar_req_pick.sv tg_xbar_req.sv tg_xbar_req_track.sv tg_xbar_req_formal.sv --top tg_xbar_req_formal
out_fifo: read_slang -DSYNTHESIS tg_formal_reset.sv tg_ram_1r1w.sv tg_fifo.sv tg_fifo_formal.sv --top tg_fifo_formal -G Depth=3 -G Width=4
out_fifo: prep -top tg_fifo_formal
~out_fifo: prep -top tg_xbar_req_formal

[files]
../rtl/common/tg_assert.svh
../rtl/common/tg_rr_arb.sv
../rtl/common/tg_wrr_arb.sv
../rtl/common/tg_ram_1r1w.sv
../rtl/common/tg_fifo.sv
../rtl/xbar/tg_xbar_queue.sv
../rtl/xbar/tg_xbar_req_pick.sv
../rtl/xbar/tg_xbar_req.sv
tg_xbar_pkg_formal.sv
tg_xbar_queue_model_formal.sv
tg_xbar_req_track.sv
tg_xbar_req_formal.sv
tg_fifo_formal.sv
tg_formal_reset.sv
