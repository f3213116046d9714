// Error log: the first error since the log was last cleared, and a count of all
// of them. Error events from every CU and slice are reduced to the
// lowest-numbered one and a count in one registered stage. The memory ports
// are not a source, because the slice that issued a failed burst reports it.
module tg_csr_errlog
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input err_evt_t [NumCu-1:0]    l1_err_evt_i,
    input err_evt_t [NumSlice-1:0] sl_err_evt_i,

    // Software side
    input logic        clear_i,
    input logic        count_write_i,
    input logic [15:0] count_wdata_i,

    output logic             valid_o,
    output addr_t            addr_o,
    output ctx_t             ctx_o,
    output err_kind_e        kind_o,
    output logic      [15:0] count_o,
    output logic             logged_o
);
  `include "tg_assert.svh"

  localparam int unsigned NumSrc = NumCu + NumSlice;
  localparam int unsigned SrcCountW = $clog2(NumSrc + 1);
  localparam int unsigned LogCountW = 16;

  err_evt_t [NumSrc-1:0] source;
  err_evt_t first;
  logic [SrcCountW-1:0] count_now;

  err_evt_t first_q;
  logic [SrcCountW-1:0] count_now_q;

  logic log_valid_q;
  addr_t log_addr_q;
  ctx_t log_ctx_q;
  err_kind_e log_kind_q;
  logic [LogCountW-1:0] log_count_q;
  logic [LogCountW:0] count_sum;

  assign source = {sl_err_evt_i, l1_err_evt_i};

  always_comb begin
    first = '0;
    count_now = '0;
    for (int index = NumSrc - 1; index >= 0; index--) begin
      if (source[index].valid) begin
        first = source[index];
      end
    end
    for (int index = 0; index < NumSrc; index++) begin
      count_now = count_now + SrcCountW'(source[index].valid);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q     <= '0;
      count_now_q <= '0;
    end else begin
      first_q     <= first;
      count_now_q <= count_now;
    end
  end

  // A clear and a new error in one cycle leave the new error logged
  assign count_sum = {1'b0, log_count_q} + (LogCountW + 1)'(count_now_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_addr_q  <= '0;
      log_ctx_q   <= '0;
      log_kind_q  <= ERR_NONE;
      log_count_q <= '0;
    end else begin
      if (clear_i) begin
        log_valid_q <= 1'b0;
        log_addr_q  <= '0;
        log_ctx_q   <= '0;
        log_kind_q  <= ERR_NONE;
      end
      if (first_q.valid && (!log_valid_q || clear_i)) begin
        log_valid_q <= 1'b1;
        log_addr_q  <= first_q.addr;
        log_ctx_q   <= first_q.ctx;
        log_kind_q  <= first_q.kind;
      end
      if (count_write_i) begin
        log_count_q <= count_wdata_i;
      end else if (count_sum[LogCountW]) begin
        log_count_q <= '1;
      end else begin
        log_count_q <= count_sum[LogCountW-1:0];
      end
    end
  end

  assign valid_o  = log_valid_q;
  assign addr_o   = log_addr_q;
  assign ctx_o    = log_ctx_q;
  assign kind_o   = log_kind_q;
  assign count_o  = log_count_q;
  assign logged_o = first_q.valid;

  for (genvar index = 0; index < NumSrc; index++) begin : g_src
    `TG_ASSERT_KNOWN(ErrEvtValidKnown, source[index].valid)
    `TG_ASSERT(ErrEvtHasKind, source[index].valid |-> source[index].kind != ERR_NONE)
  end

endmodule
