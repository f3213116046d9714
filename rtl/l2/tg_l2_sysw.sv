// L2 slice system-scope writes waiting for memory
//
// A system-scope write merges like any other write and also sends its words
// to memory through a write-back entry. Its acknowledgment request is held
// here until that entry has its write response, and then goes on to the
// probe gating like every other acknowledgment, with the error flag set if
// memory refused the write.
module tg_l2_sysw
  import tg_pkg::*;
  import tg_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Room for one more write, counting the one on its way from S2 to S3
    output logic room_o,
    input  logic reserve_i,

    // The write's acknowledgment and write-back entry, from S3
    input logic                  put_valid_i,
    input ack_req_t              put_ack_i,
    input logic     [WbIdxW-1:0] put_wb_idx_i,

    // Write responses
    input logic              wb_done_i,
    input logic [WbIdxW-1:0] wb_done_idx_i,
    input logic              wb_done_err_i,

    // Acknowledgments to the probe gating
    output logic     ack_valid_o,
    output ack_req_t ack_o,
    input  logic     ack_ready_i
);
  `include "tg_assert.svh"

  localparam int unsigned NumPlace = 4;
  localparam int unsigned PlaceW = $clog2(NumPlace);
  localparam int unsigned CountW = $clog2(NumPlace + 1);

  logic [NumPlace-1:0] used_q;
  logic [NumPlace-1:0] done_q;
  logic [NumPlace-1:0] err_q;
  logic [NumPlace-1:0][WbIdxW-1:0] wb_idx_q;
  ack_req_t [NumPlace-1:0] ack_q;
  logic pending_q;

  logic [CountW-1:0] used_count;
  logic [PlaceW-1:0] free_idx;
  logic [PlaceW-1:0] out_idx;
  logic out_any;

  always_comb begin
    used_count = '0;
    free_idx = '0;
    out_idx = '0;
    out_any = 1'b0;
    for (int place = NumPlace - 1; place >= 0; place--) begin
      used_count = used_count + CountW'(used_q[place]);
      if (!used_q[place]) begin
        free_idx = PlaceW'(place);
      end
      if (used_q[place] && done_q[place]) begin
        out_idx = PlaceW'(place);
        out_any = 1'b1;
      end
    end
  end

  assign room_o = used_count + CountW'(pending_q) < CountW'(NumPlace);

  always_comb begin
    ack_o = ack_q[out_idx];
    ack_o.rsp.err = err_q[out_idx];
  end

  assign ack_valid_o = out_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      done_q <= '0;
      err_q <= '0;
      pending_q <= 1'b0;
    end else begin
      pending_q <= reserve_i;
      for (int unsigned place = 0; place < NumPlace; place++) begin
        if (used_q[place] && !done_q[place] && wb_done_i && wb_idx_q[place] == wb_done_idx_i) begin
          done_q[place] <= 1'b1;
          err_q[place]  <= wb_done_err_i;
        end
      end
      if (ack_valid_o && ack_ready_i) begin
        used_q[out_idx] <= 1'b0;
      end
      if (put_valid_i) begin
        used_q[free_idx] <= 1'b1;
        done_q[free_idx] <= 1'b0;
        err_q[free_idx]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (put_valid_i) begin
      ack_q[free_idx] <= put_ack_i;
      wb_idx_q[free_idx] <= put_wb_idx_i;
    end
  end

  `TG_ASSERT(L2SyswPutRoom, put_valid_i |-> !used_q[free_idx])
  `TG_ASSERT(L2SyswPutReserved, put_valid_i |-> pending_q)
  `TG_ASSERT(L2SyswReserveRoom, reserve_i |-> room_o)
  `TG_ASSERT_KNOWN(L2SyswAckValidKnown, ack_valid_o)

endmodule
