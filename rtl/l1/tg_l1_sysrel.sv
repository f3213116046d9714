// System-scope release of the L1. A completed synchronization that still owes
// its system step is parked in the place the coalescer gave its wavefront, one
// SYS_RELEASE message per slice goes out with the place as its ID, and the
// completion moves on once every slice has acknowledged. Parked completions go
// ahead of the queue head, so a release waiting for its walks never holds
// another one's completion. The messages leave through an output register.
module tg_l1_sysrel
  import tg_pkg::*;
  import tg_l1_pkg::*;
#(
    parameter int unsigned NumSlice = 8
) (
    input logic   clk_i,
    input logic   rst_ni,
    input cu_id_t cu_id_i,

    // Head of the completion queue
    input  logic       head_valid_i,
    input  logic       head_system_i,
    input  sys_place_t head_place_i,
    input  sync_done_t head_i,
    input  rel_evt_t   head_rel_evt_i,
    output logic       head_pop_o,

    // Completions for the pipeline, the system step done
    output logic       out_valid_o,
    output sync_done_t out_o,
    output rel_evt_t   out_rel_evt_o,
    input  logic       out_pop_i,

    // SYS_RELEASE messages towards the output queue
    output logic      send_valid_o,
    output ctx_t      send_ctx_o,
    output req_flit_t send_flit_o,
    input  logic      send_ready_i,

    // Acknowledgments from the slices
    input logic     rsp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // An acknowledgment needs only its kind, context, id and error flag.
    input rsp_hdr_t rsp_hdr_i
    // verilator lint_on UNUSEDSIGNAL
);
  `include "tg_assert.svh"

  localparam int unsigned SliceCountW = $clog2(NumSlice + 1);
  typedef logic [SliceCountW-1:0] slice_count_t;
  typedef logic [SysPlaces-1:0] place_vec_t;

  place_vec_t parked_q;
  slice_count_t [SysPlaces-1:0] sent_q, acked_q;
  place_vec_t err_q;
  sync_done_t [SysPlaces-1:0] done_q;
  rel_evt_t [SysPlaces-1:0] rel_evt_q;

  // Parked completions whose walks are all acknowledged
  place_vec_t finished, sending;
  sys_place_t finish_pick, send_pick, ack_place;
  logic park, finish_out, send_take, ack;

  always_comb begin
    for (int unsigned place = 0; place < SysPlaces; place++) begin
      finished[place] = parked_q[place] && acked_q[place] == slice_count_t'(NumSlice);
      sending[place]  = parked_q[place] && sent_q[place] != slice_count_t'(NumSlice);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  // The index outputs of the arbiters are used instead.
  place_vec_t finish_grant, send_grant;
  // verilator lint_on UNUSEDSIGNAL
  logic finish_any, send_any;
  logic [SysPlaceW-1:0] finish_idx, send_idx;

  tg_rr_arb #(
      .N(SysPlaces)
  ) u_finish_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (finished),
      .take_i     (finish_out),
      .grant_o    (finish_grant),
      .grant_idx_o(finish_idx),
      .valid_o    (finish_any)
  );

  tg_rr_arb #(
      .N(SysPlaces)
  ) u_send_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (sending),
      .take_i     (send_take),
      .grant_o    (send_grant),
      .grant_idx_o(send_idx),
      .valid_o    (send_any)
  );

  assign finish_pick = sys_place_t'(finish_idx);
  assign send_pick = sys_place_t'(send_idx);

  // Output: finished walks first, then the queue head when it owes nothing
  assign park = head_valid_i && head_system_i && !finish_any;
  assign out_valid_o = finish_any || (head_valid_i && !head_system_i);
  assign finish_out = finish_any && out_pop_i;
  assign head_pop_o = park || (!finish_any && head_valid_i && !head_system_i && out_pop_i);

  always_comb begin
    if (finish_any) begin
      out_o = done_q[finish_pick];
      out_o.err = done_q[finish_pick].err || err_q[finish_pick];
      out_rel_evt_o = rel_evt_q[finish_pick];
    end else begin
      out_o = head_i;
      out_rel_evt_o = head_rel_evt_i;
    end
  end

  // One message per slice; line s belongs to slice s. The picked message is
  // registered before the output queue, whose admission would otherwise follow
  // the place arbiter in the same cycle, and is counted as sent when loaded.
  logic send_valid_q;
  req_flit_t send_flit_q;
  req_flit_t send_flit;

  assign send_take = send_any && (!send_valid_q || send_ready_i);

  always_comb begin
    send_flit = '0;
    send_flit.hdr.kind = REQ_SYS_RELEASE;
    send_flit.hdr.src = cu_id_i;
    send_flit.hdr.ctx = done_q[send_pick].ctx;
    send_flit.hdr.line = line_addr_t'(sent_q[send_pick]);
    send_flit.hdr.scope = SCOPE_SYSTEM;
    send_flit.hdr.rel = 1'b1;
    send_flit.hdr.id = l1_id_t'(send_pick);
    send_flit.hdr.op = done_q[send_pick].op;
    send_flit.hdr.wave = done_q[send_pick].wave;
    send_flit.hdr.last = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_valid_q <= 1'b0;
    end else if (send_take) begin
      send_valid_q <= 1'b1;
    end else if (send_ready_i) begin
      send_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_take) send_flit_q <= send_flit;
  end

  assign send_valid_o = send_valid_q;
  assign send_ctx_o = send_flit_q.hdr.ctx;
  assign send_flit_o = send_flit_q;

  assign ack = rsp_valid_i && rsp_hdr_i.kind == RSP_SYS_RELEASE_ACK;
  assign ack_place = sys_place_t'(rsp_hdr_i.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parked_q <= '0;
      sent_q   <= '0;
      acked_q  <= '0;
      err_q    <= '0;
    end else begin
      if (finish_out) parked_q[finish_pick] <= 1'b0;
      if (park) begin
        parked_q[head_place_i] <= 1'b1;
        sent_q[head_place_i]   <= '0;
        acked_q[head_place_i]  <= '0;
        err_q[head_place_i]    <= 1'b0;
      end
      if (send_take) sent_q[send_pick] <= sent_q[send_pick] + 1'b1;
      if (ack) begin
        acked_q[ack_place] <= acked_q[ack_place] + 1'b1;
        if (rsp_hdr_i.err) err_q[ack_place] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      done_q[head_place_i]    <= head_i;
      rel_evt_q[head_place_i] <= head_rel_evt_i;
    end
  end

  // The coalescer gives a place to one system-scope release at a time
  `TG_ASSERT(SysrelParkFree, park |-> !parked_q[head_place_i])
  `TG_ASSERT(SysrelAckExpected,
             ack |-> parked_q[ack_place] && acked_q[ack_place] < sent_q[ack_place])
  `TG_ASSERT(SysrelAckContext, ack |-> rsp_hdr_i.ctx == done_q[ack_place].ctx)
  `TG_ASSERT(SysrelAckId, ack |-> int'(rsp_hdr_i.id) < int'(SysPlaces))
  `TG_ASSERT(SysrelPopValid, out_pop_i |-> out_valid_o)
  `TG_ASSERT(SysrelSendCount, send_any |-> sent_q[send_pick] < slice_count_t'(NumSlice))
  // The registered message belongs to a parked place that has counted it
  `TG_ASSERT(SysrelOutParked,
             send_valid_o |-> parked_q[sys_place_t'(send_flit_q.hdr.id)] &&
             sent_q[sys_place_t'(send_flit_q.hdr.id)] > slice_count_t'(send_flit_q.hdr.line))
  `TG_ASSERT_STABLE(SysrelOutStable, send_valid_o, send_ready_i, send_flit_o)

endmodule
