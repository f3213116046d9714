// AXI ID table and response routing of one memory direction
//
// An issued burst takes a free ID from the pool, or the fixed ID of its
// exclusive line, and the table keeps its slice, owner, context and line. A
// registered R or B beat is looked up by ID and routed to its slice in the
// next cycle. The last beat marks the ID done; a finished burst keeps its ID
// until its completion has been reported, and the ID is freed a cycle later.
module tg_mem_ids
  import tg_pkg::*;
  import tg_mem_pkg::*;
#(
    // Transaction number or tag that the owning slice gets back
    parameter type OwnerT = mem_tag_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Issue from the context queues
    input  logic                    issue_valid_i,
    input  logic                    out_ready_i,
    output logic                    issue_ready_o,
    output logic                    issue_o,
    input  logic                    issue_slice_i,
    input  ctx_t                    issue_ctx_i,
    input  line_addr_t              issue_line_i,
    input  OwnerT                   issue_owner_i,
    input  logic                    issue_excl_i,
    input  excl_hash_t              issue_hash_i,
    output logic       [AxiIdW-1:0] issue_axi_id_o,

    // An exclusive claims its line's ID when it is picked
    input  logic                 pick_excl_i,
    input  logic                 pick_slice_i,
    input  excl_hash_t           pick_hash_i,
    output logic [ExclIds-1:0] excl_busy_o,

    // Registered R or B beat
    input  logic              rsp_valid_i,
    input  logic [AxiIdW-1:0] rsp_id_i,
    input  logic              rsp_last_i,
    input  logic              rsp_err_i,
    output pool_id_t          rsp_pool_o,
    output OwnerT             rsp_owner_o,

    // Routed beat, a cycle later
    output logic [MemSlices-1:0] route_valid_o,

    // Finished bursts
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o
);
  `include "tg_assert.svh"

  typedef struct packed {
    logic slice;
    OwnerT owner;
    ctx_t ctx;
    line_addr_t line;
    logic excl;
    excl_hash_t hash;
  } id_entry_t;

  logic issue;
  logic id_avail;
  pool_id_t id_next;
  logic free_valid_q;
  pool_id_t free_id_q;
  logic [MemOutstanding-1:0] id_busy;
  id_entry_t table_q[MemOutstanding];
  logic [ExclIds-1:0] excl_busy_q;
  pool_id_t excl_pool_q[ExclIds];
  pool_id_t rsp_pool;
  // verilator lint_off UNUSEDSIGNAL
  // the response path needs only the slice and owner of the entry
  id_entry_t rsp_entry;
  // verilator lint_on UNUSEDSIGNAL
  logic route_valid_q;
  logic route_slice_q;
  logic [MemOutstanding-1:0] err_q;
  logic [MemOutstanding-1:0] done_q;
  pool_id_t done_id;
  logic done_any;
  logic done_take;

  assign issue_ready_o = id_avail && out_ready_i;
  assign issue = issue_valid_i && issue_ready_o;
  assign issue_o = issue;

  tg_mem_idpool #(
      .NumId(MemOutstanding)
  ) u_ids (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .alloc_i     (issue),
      .avail_o     (id_avail),
      .id_o        (id_next),
      .free_valid_i(free_valid_q),
      .free_id_i   (free_id_q),
      .busy_o      (id_busy)
  );

  assign issue_axi_id_o = issue_excl_i ? excl_axi_id(issue_slice_i, issue_hash_i) :
      normal_axi_id(id_next);

  // ID table
  always_ff @(posedge clk_i) begin
    if (issue) begin
      table_q[id_next] <= '{
          slice: issue_slice_i,
          owner: issue_owner_i,
          ctx: issue_ctx_i,
          line: issue_line_i,
          excl: issue_excl_i,
          hash: issue_hash_i
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue && issue_excl_i) begin
      excl_pool_q[{issue_slice_i, issue_hash_i}] <= id_next;
    end
  end

  // Lookup by ID, then the route register
  assign rsp_pool = rsp_id_i[ExclIdBit] ? excl_pool_q[rsp_id_i[ExclIdW-1:0]] : rsp_id_i[PoolIdW-1:0];
  assign rsp_entry = table_q[rsp_pool];
  assign rsp_pool_o = rsp_pool;
  assign rsp_owner_o = rsp_entry.owner;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= 1'b0;
      route_slice_q <= 1'b0;
    end else begin
      route_valid_q <= rsp_valid_i;
      if (rsp_valid_i) begin
        route_slice_q <= rsp_entry.slice;
      end
    end
  end

  for (genvar slice = 0; slice < MemSlices; slice++) begin : g_route
    assign route_valid_o[slice] = route_valid_q && (route_slice_q == 1'(slice));
  end

  // Error and completion per ID
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q  <= '0;
      done_q <= '0;
    end else begin
      if (done_take) begin
        done_q[done_id] <= 1'b0;
        err_q[done_id]  <= 1'b0;
      end
      if (rsp_valid_i) begin
        if (rsp_err_i) begin
          err_q[rsp_pool] <= 1'b1;
        end
        if (rsp_last_i) begin
          done_q[rsp_pool] <= 1'b1;
        end
      end
    end
  end

  // Completion report, then the ID and its exclusive slot are freed
  assign done_any = (done_q != '0);
  assign done_id = pool_id_t'(lowest_set_index(PickMax'(done_q)));
  assign done_valid_o = done_any;
  assign done_o = '{ctx: table_q[done_id].ctx, line: table_q[done_id].line, err: err_q[done_id]};
  assign done_take = done_any && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
      free_id_q    <= '0;
      excl_busy_q  <= '0;
    end else begin
      free_valid_q <= done_take;
      if (done_take) begin
        free_id_q <= done_id;
      end
      if (pick_excl_i) begin
        excl_busy_q[{pick_slice_i, pick_hash_i}] <= 1'b1;
      end
      if (free_valid_q && table_q[free_id_q].excl) begin
        excl_busy_q[{table_q[free_id_q].slice, table_q[free_id_q].hash}] <= 1'b0;
      end
    end
  end

  assign excl_busy_o = excl_busy_q;

  `TG_ASSERT(RspOfBusyId, rsp_valid_i |-> id_busy[rsp_pool] && !done_q[rsp_pool])
  `TG_ASSERT(RspExclIdMapped, rsp_valid_i && rsp_id_i[ExclIdBit] |-> excl_busy_q[rsp_id_i[ExclIdW-1:0]])
  `TG_ASSERT(DoneOfBusyId, done_valid_o |-> id_busy[done_id])
  `TG_ASSERT(PickExclFree, pick_excl_i |-> !excl_busy_q[{pick_slice_i, pick_hash_i}])
  `TG_ASSERT(IssueExclHeld, issue && issue_excl_i |-> excl_busy_q[{issue_slice_i, issue_hash_i}])
  `TG_ASSERT_KNOWN(RouteValidKnown, route_valid_o)

`ifndef SYNTHESIS
  // Exclusive slots of the IDs still held
  logic [ExclIds-1:0] excl_in_flight;

  always_comb begin
    excl_in_flight = '0;
    for (int unsigned id = 0; id < MemOutstanding; id++) begin
      if (id_busy[id] && table_q[id].excl) begin
        excl_in_flight[{table_q[id].slice, table_q[id].hash}] = 1'b1;
      end
    end
  end

  logic rsp_entry_matches;

  assign rsp_entry_matches = rsp_id_i[ExclIdBit] ?
      rsp_entry.excl && {rsp_entry.slice, rsp_entry.hash} == rsp_id_i[ExclIdW-1:0] :
      !rsp_entry.excl && rsp_pool == rsp_id_i[PoolIdW-1:0];

  `TG_ASSERT(IdsExclIdUnique,
             issue && issue_excl_i |-> !excl_in_flight[{issue_slice_i, issue_hash_i}])
  `TG_ASSERT(IdsRspEntryMatchesId, rsp_valid_i |-> rsp_entry_matches)
  `TG_ASSERT(IdsRouteToIssuer,
             rsp_valid_i |=> route_valid_o == MemSlices'(1) << $past(rsp_entry.slice))
`endif

endmodule
