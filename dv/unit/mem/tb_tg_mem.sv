// Unit testbench for tg_mem: two slice models against an AXI slave model
module tb_tg_mem;
  import tg_pkg::*;

  localparam int unsigned Cycles = 60000;
  localparam int unsigned Watchdog = Cycles + 20000;
  localparam int unsigned LinesPerSlice = 48;
  localparam int unsigned TxnPerSlice = 40;
  localparam int unsigned TagPerSlice = 128;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  `include "tb_checks.svh"

  // DUT
  cfg_t cfg;
  logic [1:0] rd_req_valid, rd_req_ready, wr_req_valid, wr_req_ready;
  mem_rd_req_t [1:0] rd_req;
  mem_wr_req_t [1:0] wr_req;
  logic [1:0] rd_rsp_valid, wr_rsp_valid, reg_grant;
  mem_rd_rsp_t [1:0] rd_rsp;
  mem_wr_rsp_t [1:0] wr_rsp;
  logic aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready;
  logic ar_valid, ar_ready, r_valid, r_ready;
  axi_ax_t aw, ar;
  axi_w_t   w;
  axi_b_t   b;
  axi_r_t   r;
  bw_evt_t  bw_evt;
  err_evt_t err_evt;

  tg_mem dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .rd_req_valid_i  (rd_req_valid),
      .rd_req_i        (rd_req),
      .rd_req_ready_o  (rd_req_ready),
      .wr_req_valid_i  (wr_req_valid),
      .wr_req_i        (wr_req),
      .wr_req_ready_o  (wr_req_ready),
      .rd_rsp_valid_o  (rd_rsp_valid),
      .rd_rsp_o        (rd_rsp),
      .wr_rsp_valid_o  (wr_rsp_valid),
      .wr_rsp_o        (wr_rsp),
      .reg_req_valid_i (2'b11),
      .reg_req_i       ('0),
      .reg_grant_o     (reg_grant),
      .m_axi_aw_valid_o(aw_valid),
      .m_axi_aw_ready_i(aw_ready),
      .m_axi_aw_o      (aw),
      .m_axi_w_valid_o (w_valid),
      .m_axi_w_ready_i (w_ready),
      .m_axi_w_o       (w),
      .m_axi_b_valid_i (b_valid),
      .m_axi_b_ready_o (b_ready),
      .m_axi_b_i       (b),
      .m_axi_ar_valid_o(ar_valid),
      .m_axi_ar_ready_i(ar_ready),
      .m_axi_ar_o      (ar),
      .m_axi_r_valid_i (r_valid),
      .m_axi_r_ready_o (r_ready),
      .m_axi_r_i       (r),
      .bw_evt_o        (bw_evt),
      .err_evt_o       (err_evt)
  );

  // ---------------------------------------------------------------------------
  // Shared state

  typedef logic [AxiDataW-1:0] beat_t;
  typedef beat_t line_beats_t[4];

  // Memory seen by the slave, and the value each slice expects
  typedef logic [LineAddrW+1:0] key_t;
  beat_t mem_store[key_t];
  beat_t shadow[key_t];

  function automatic key_t key(line_addr_t line, int beat);
    return {line, 2'(beat)};
  endfunction

  function automatic beat_t init_beat(line_addr_t line, int beat);
    return {8{line[31:0] ^ 32'(beat * 32'h9e37_79b9)}};
  endfunction

  function automatic bit error_line(line_addr_t line);
    return (line % 11) == 3;
  endfunction

  function automatic line_addr_t line_of(int slice, int index);
    return line_addr_t'(41'h1_0000 + index * 2 + slice + ((index % 5) << 20));
  endfunction

  int unsigned expect_rd_bytes[NumCtx];
  int unsigned expect_wr_bytes[NumCtx];
  int unsigned seen_rd_bytes  [NumCtx];
  int unsigned seen_wr_bytes  [NumCtx];
  int unsigned expect_rd_err, expect_wr_err, seen_rd_err, seen_wr_err;
  int unsigned excl_ok_writes, excl_failed_writes;

  // ---------------------------------------------------------------------------
  // Slice models

  typedef struct {
    bit busy;
    line_addr_t line;
    ctx_t ctx;
    bit excl;
    int beat;
  } txn_state_t;

  typedef struct {
    bit busy;
    line_addr_t line;
    ctx_t ctx;
    bit excl;
    bit charged;
    beat_t data[4];
    logic [AxiStrbW-1:0] strb[4];
  } tag_state_t;

  txn_state_t txn_state[2][TxnPerSlice];
  tag_state_t tag_state[2][TagPerSlice];
  int rd_outstanding[2][LinesPerSlice];
  bit wr_outstanding[2][LinesPerSlice];
  bit excl_pending[2][LinesPerSlice];
  int wr_beat[2];
  int wr_tag[2];
  int wr_index[2];
  bit wr_active[2];
  int rd_index[2];
  bit stop_issue;
  int unsigned reads_done, writes_done;

  function automatic int free_txn(int slice);
    int start = $urandom_range(TxnPerSlice - 1);
    for (int k = 0; k < TxnPerSlice; k++) begin
      int t = (start + k) % TxnPerSlice;
      if (!txn_state[slice][t].busy) return t;
    end
    return -1;
  endfunction

  function automatic int free_tag(int slice);
    int start = $urandom_range(TagPerSlice - 1);
    for (int k = 0; k < TagPerSlice; k++) begin
      int t = (start + k) % TagPerSlice;
      if (!tag_state[slice][t].busy) return t;
    end
    return -1;
  endfunction

  task automatic start_write(int slice, int index, bit excl);
    int tag = free_tag(slice);
    line_addr_t line = line_of(slice, index);
    ctx_t ctx = ctx_t'($urandom_range(NumCtx - 1));
    if (tag < 0) return;
    tag_state[slice][tag].busy = 1'b1;
    tag_state[slice][tag].line = line;
    tag_state[slice][tag].ctx  = ctx;
    tag_state[slice][tag].excl = excl;
    // A third of the bursts paid when their slice started them
    tag_state[slice][tag].charged = ($urandom_range(2) == 0);
    for (int beat = 0; beat < 4; beat++) begin
      tag_state[slice][tag].data[beat] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
      tag_state[slice][tag].strb[beat] = ($urandom_range(3) == 0) ? '1 : $urandom;
    end
    wr_outstanding[slice][index] = 1'b1;
    wr_active[slice] = 1'b1;
    wr_beat[slice] = 0;
    wr_tag[slice] = tag;
    wr_index[slice] = index;
    // An ordinary write changes the expected line now, an exclusive one only
    // if it succeeds, and a write that meets an error never
    if (!excl && !error_line(line)) begin
      for (int beat = 0; beat < 4; beat++) begin
        for (int byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
          if (tag_state[slice][tag].strb[beat][byte_index]) begin
            shadow[key(line, beat)][byte_index*8+:8] =
                tag_state[slice][tag].data[beat][byte_index*8+:8];
          end
        end
      end
    end
  endtask

  task automatic drive_write(int slice);
    int tag = wr_tag[slice];
    int beat = wr_beat[slice];
    wr_req_valid[slice] <= 1'b1;
    wr_req[slice].line  <= tag_state[slice][tag].line;
    wr_req[slice].ctx   <= tag_state[slice][tag].ctx;
    wr_req[slice].tag   <= mem_tag_t'(tag);
    wr_req[slice].excl  <= tag_state[slice][tag].excl;
    wr_req[slice].charged <= tag_state[slice][tag].charged;
    wr_req[slice].beat  <= 2'(beat);
    wr_req[slice].last  <= (beat == 3);
    wr_req[slice].data  <= tag_state[slice][tag].data[beat];
    wr_req[slice].strb  <= tag_state[slice][tag].strb[beat];
  endtask

  task automatic slice_step(int slice);
    // Write beats go back to back once a line has started
    if (wr_req_valid[slice] && wr_req_ready[slice]) begin
      wr_beat[slice]++;
      if (wr_beat[slice] == 4) begin
        wr_active[slice] = 1'b0;
        wr_req_valid[slice] <= 1'b0;
      end
    end
    if (!wr_active[slice] && !stop_issue && $urandom_range(1) == 0) begin
      int index = $urandom_range(LinesPerSlice - 1);
      if (rd_outstanding[slice][index] == 0 && !wr_outstanding[slice][index] &&
          !excl_pending[slice][index]) begin
        start_write(slice, index, 1'b0);
      end
    end
    if (wr_active[slice]) begin
      drive_write(slice);
    end

    // Reads
    if (rd_req_valid[slice] && rd_req_ready[slice]) begin
      rd_req_valid[slice] <= 1'b0;
    end
    if ((!rd_req_valid[slice] || rd_req_ready[slice]) && !stop_issue && $urandom_range(
            2
        ) == 0) begin
      int index = $urandom_range(LinesPerSlice - 1);
      int txn = free_txn(slice);
      bit excl = ($urandom_range(15) == 0);
      bit line_free = !wr_outstanding[slice][index] && !excl_pending[slice][index];
      if (excl) line_free = line_free && (rd_outstanding[slice][index] == 0);
      if (txn >= 0 && line_free) begin
        txn_state[slice][txn].busy = 1'b1;
        txn_state[slice][txn].line = line_of(slice, index);
        txn_state[slice][txn].ctx  = ctx_t'($urandom_range(NumCtx - 1));
        txn_state[slice][txn].excl = excl;
        txn_state[slice][txn].beat = 0;
        rd_outstanding[slice][index]++;
        if (excl) excl_pending[slice][index] = 1'b1;
        rd_req_valid[slice] <= 1'b1;
        rd_req[slice] <= '{
            line: txn_state[slice][txn].line,
            ctx: txn_state[slice][txn].ctx,
            txn: txn_id_t'(txn),
            excl: excl
        };
      end
    end
  endtask

  function automatic int index_of(int slice, line_addr_t line);
    for (int index = 0; index < LinesPerSlice; index++) begin
      if (line_of(slice, index) == line) return index;
    end
    return -1;
  endfunction

  // Responses arrive at the slice that asked, with its transaction or tag
  task automatic slice_responses(int slice);
    if (rd_rsp_valid[slice]) begin
      int txn = int'(rd_rsp[slice].txn);
      check(txn < TxnPerSlice && txn_state[slice][txn].busy, $sformatf(
            "slice %0d read response for idle txn %0d", slice, txn));
      if (txn < TxnPerSlice && txn_state[slice][txn].busy) begin
        line_addr_t line = txn_state[slice][txn].line;
        int beat = txn_state[slice][txn].beat;
        axi_resp_e want;
        beat_t want_data;
        bit data_ok;
        if (error_line(line)) want = AXI_SLVERR;
        else if (txn_state[slice][txn].excl) want = AXI_EXOKAY;
        else want = AXI_OKAY;
        check(int'(rd_rsp[slice].beat) == beat, $sformatf(
              "read beat %0d, expected %0d", rd_rsp[slice].beat, beat));
        check(rd_rsp[slice].last == (beat == 3), "read last flag");
        check(rd_rsp[slice].resp == want, $sformatf(
              "read resp %0d, expected %0d", rd_rsp[slice].resp, want));
        want_data = shadow[key(line, beat)];
        data_ok   = (rd_rsp[slice].data == want_data);
        check(data_ok, $sformatf(
              "read data slice %0d line %h beat %0d txn %0d excl %0d",
              slice,
              line,
              beat,
              txn,
              txn_state[slice][txn].excl
              ));
        if (!data_ok) $display("  got %h\n  exp %h", rd_rsp[slice].data[63:0], want_data[63:0]);
        txn_state[slice][txn].beat++;
        if (rd_rsp[slice].last) begin
          int index = index_of(slice, line);
          txn_state[slice][txn].busy = 1'b0;
          rd_outstanding[slice][index]--;
          reads_done++;
          expect_rd_bytes[txn_state[slice][txn].ctx] += 128;
          if (error_line(line)) expect_rd_err++;
          // The exclusive write follows its read's response
          if (txn_state[slice][txn].excl) begin
            if (!error_line(line) && !wr_active[slice] && !stop_issue) begin
              start_write(slice, index, 1'b1);
            end else begin
              excl_pending[slice][index] = 1'b0;
            end
          end
        end
      end
    end
    if (wr_rsp_valid[slice]) begin
      int tag = int'(wr_rsp[slice].tag);
      check(tag < TagPerSlice && tag_state[slice][tag].busy, $sformatf(
            "slice %0d write response for idle tag %0d", slice, tag));
      if (tag < TagPerSlice && tag_state[slice][tag].busy) begin
        line_addr_t line = tag_state[slice][tag].line;
        int index = index_of(slice, line);
        if (error_line(line)) begin
          check(wr_rsp[slice].resp == AXI_SLVERR, "write error response");
          expect_wr_err++;
        end else if (tag_state[slice][tag].excl) begin
          check(wr_rsp[slice].resp inside {AXI_EXOKAY, AXI_OKAY}, "exclusive write response");
          if (wr_rsp[slice].resp == AXI_EXOKAY) begin
            excl_ok_writes++;
            for (int beat = 0; beat < 4; beat++) begin
              for (int byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
                if (tag_state[slice][tag].strb[beat][byte_index]) begin
                  shadow[key(line, beat)][byte_index*8+:8] =
                      tag_state[slice][tag].data[beat][byte_index*8+:8];
                end
              end
            end
          end else begin
            excl_failed_writes++;
          end
          excl_pending[slice][index] = 1'b0;
        end else begin
          check(wr_rsp[slice].resp == AXI_OKAY, "write response");
        end
        expect_wr_bytes[tag_state[slice][tag].ctx] += 128;
        tag_state[slice][tag].busy   = 1'b0;
        wr_outstanding[slice][index] = 1'b0;
        writes_done++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI slave model

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_addr_t line;
    bit excl;
    int ready_at;
    int beat;
  } slave_rd_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_addr_t line;
    bit excl;
    int ready_at;
    axi_resp_e resp;
  } slave_wr_t;

  slave_rd_t rd_pending[$];
  slave_wr_t aw_waiting[$];
  slave_wr_t b_pending[$];
  bit rd_id_out[256];
  bit wr_id_out[256];
  int rd_id_count, wr_id_count, rd_id_max, wr_id_max;
  line_addr_t monitor[256];
  bit monitor_valid[256];
  bit excl_read_seen[logic [AxiIdW+LineAddrW-1:0]];
  int w_beat_count;
  beat_t w_data[4];
  logic [AxiStrbW-1:0] w_strb[4];
  int aw_count, w_burst_count;
  int cycle;
  int idle_cycles;
  int r_current;
  int b_current;

  // Burst shape and outstanding IDs of an address beat
  function automatic void take_address(axi_ax_t ax, string channel, string kind,
                                       ref bit id_out[256], ref int id_count, ref int id_max);
    check(ax.len == 3 && ax.size == 3'd5 && ax.burst == 2'b01, {channel, " burst shape"});
    check(ax.addr[6:0] == 0, {channel, " line aligned"});
    check(!id_out[ax.id], $sformatf("%s ID %0d already outstanding", channel, ax.id));
    id_out[ax.id] = 1'b1;
    id_count++;
    if (id_count > id_max) id_max = id_count;
    check(id_count <= 64, $sformatf("at most 64 %s outstanding", kind));
  endfunction

  task automatic slave_step();
    // AR
    if (ar_valid && ar_ready) begin
      slave_rd_t entry;
      take_address(ar, "AR", "reads", rd_id_out, rd_id_count, rd_id_max);
      entry.id = ar.id;
      entry.line = ar.addr[AddrW-1:7];
      entry.excl = ar.lock;
      entry.ready_at = cycle + 8 + $urandom_range(120);
      entry.beat = 0;
      if (ar.lock) begin
        monitor[ar.id] = entry.line;
        monitor_valid[ar.id] = 1'b1;
        excl_read_seen[{ar.id, entry.line}] = 1'b1;
      end
      rd_pending.push_back(entry);
    end

    // R: beats of different IDs interleave
    if (r_valid) begin
      rd_pending[r_current].beat++;
      if (rd_pending[r_current].beat == 4) begin
        rd_id_out[rd_pending[r_current].id] = 1'b0;
        rd_id_count--;
        rd_pending.delete(r_current);
      end
    end
    r_valid <= 1'b0;
    if ($urandom_range(4) != 0) begin
      int candidates[$];
      foreach (rd_pending[k]) if (rd_pending[k].ready_at <= cycle) candidates.push_back(k);
      if (candidates.size() > 0) begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        slave_rd_t entry = rd_pending[pick];
        r_current = pick;
        r_valid <= 1'b1;
        r.id <= entry.id;
        r.last <= (entry.beat == 3);
        if (!mem_store.exists(key(entry.line, 0))) begin
          for (int k = 0; k < 4; k++) mem_store[key(entry.line, k)] = init_beat(entry.line, k);
        end
        r.data <= mem_store[key(entry.line, entry.beat)];
        if (error_line(entry.line)) r.resp <= AXI_SLVERR;
        else r.resp <= entry.excl ? AXI_EXOKAY : AXI_OKAY;
      end
    end

    // AW
    if (aw_valid && aw_ready) begin
      slave_wr_t entry;
      take_address(aw, "AW", "writes", wr_id_out, wr_id_count, wr_id_max);
      entry.id   = aw.id;
      entry.line = aw.addr[AddrW-1:7];
      entry.excl = aw.lock;
      if (aw.lock) begin
        check(excl_read_seen.exists({aw.id, entry.line}),
              "exclusive write uses the ID of an exclusive read of its line");
      end
      aw_waiting.push_back(entry);
      aw_count++;
    end

    // W, in AW order and never ahead of AW
    if (w_valid && w_ready) begin
      check(aw_count > w_burst_count, "W beat before its AW");
      w_data[w_beat_count] = w.data;
      w_strb[w_beat_count] = w.strb;
      check(w.last == (w_beat_count == 3), "W last flag");
      w_beat_count++;
      if (w_beat_count == 4) begin
        slave_wr_t entry = aw_waiting.pop_front();
        w_beat_count = 0;
        w_burst_count++;
        if (!mem_store.exists(key(entry.line, 0))) begin
          for (int k = 0; k < 4; k++) mem_store[key(entry.line, k)] = init_beat(entry.line, k);
        end
        if (error_line(entry.line)) begin
          entry.resp = AXI_SLVERR;
        end else if (entry.excl) begin
          entry.resp = (monitor_valid[entry.id] && monitor[entry.id] == entry.line) ? AXI_EXOKAY : AXI_OKAY;
          monitor_valid[entry.id] = 1'b0;
        end else begin
          entry.resp = AXI_OKAY;
        end
        if (entry.excl ? (entry.resp == AXI_EXOKAY) : (entry.resp == AXI_OKAY)) begin
          for (int beat = 0; beat < 4; beat++) begin
            for (int byte_index = 0; byte_index < AxiStrbW; byte_index++) begin
              if (w_strb[beat][byte_index])
                mem_store[key(entry.line, beat)][byte_index*8+:8] = w_data[beat][byte_index*8+:8];
            end
          end
          // A plain write clears every monitor on the line
          for (int id = 0; id < 256; id++) begin
            if (monitor_valid[id] && monitor[id] == entry.line) monitor_valid[id] = 1'b0;
          end
        end
        entry.ready_at = cycle + 4 +
            (((cycle / 5000) % 3 == 1) ? $urandom_range(600) : $urandom_range(80));
        b_pending.push_back(entry);
      end
    end

    // B, any order
    if (b_valid) begin
      wr_id_out[b_pending[b_current].id] = 1'b0;
      wr_id_count--;
      b_pending.delete(b_current);
    end
    b_valid <= 1'b0;
    if ($urandom_range(3) != 0) begin
      int candidates[$];
      foreach (b_pending[k]) if (b_pending[k].ready_at <= cycle) candidates.push_back(k);
      if (candidates.size() > 0) begin
        int pick = candidates[$urandom_range(candidates.size()-1)];
        b_current = pick;
        b_valid <= 1'b1;
        b.id <= b_pending[pick].id;
        b.resp <= b_pending[pick].resp;
      end
    end

    // Backpressure comes in phases
    ar_ready <= ((cycle / 3000) % 4 == 1) ? ($urandom_range(7) == 0) : ($urandom_range(3) != 0);
    aw_ready <= ($urandom_range(3) != 0);
    w_ready  <= ((cycle / 2000) % 3 == 2) ? ($urandom_range(3) == 0) : ($urandom_range(4) != 0);
  endtask

  // Regulator of context 0: both slices ask for it with zero bytes every
  // cycle, so the pair takes turns and the second one needs a line to spare,
  // which a depth of 64 bytes never holds. Write bursts of context 0 that
  // come unpaid are charged a cycle after their first beat, and paid ones
  // never again.
  localparam longint RegRate = 300;
  localparam longint RegCap = 64 * 64;
  longint reg_level = 0;
  longint reg_pending = 0;
  bit reg_first = 1'b0;
  int reg_grants, reg_refusals;
  int reg_paid_bursts, reg_unpaid_bursts;

  task automatic regulator_step();
    logic [1:0] want;
    longint charge = 0;
    want = '0;
    // Nothing is granted before the port is active
    if (cycle > 1) want[reg_first] = (reg_level >= 0);
    check(reg_grant == want, $sformatf(
          "cycle %0d grants %b, expected %b (level %0d)", cycle, reg_grant, want, reg_level));
    if (cycle > 1) begin
      if (want[reg_first]) reg_grants++;
      else reg_refusals++;
    end
    for (int slice = 0; slice < 2; slice++) begin
      if (wr_req_valid[slice] && wr_req_ready[slice] && wr_req[slice].beat == 0 &&
          wr_req[slice].ctx == 0) begin
        if (wr_req[slice].charged) begin
          reg_paid_bursts++;
        end else begin
          reg_unpaid_bursts++;
          charge += 128 * 64;
        end
      end
    end
    if (cycle > 1) begin
      reg_level = ((reg_level + RegRate > RegCap) ? RegCap : reg_level + RegRate) - reg_pending;
    end
    reg_first   = !reg_first;
    reg_pending = charge;
  endtask

  // Events
  task automatic event_step();
    if (bw_evt.valid) begin
      check(bw_evt.bytes == 8'd128, "bandwidth event of one line");
      if (bw_evt.write) seen_wr_bytes[bw_evt.ctx] += 128;
      else seen_rd_bytes[bw_evt.ctx] += 128;
    end
    if (err_evt.valid) begin
      check(error_line(err_evt.addr[AddrW-1:7]) && err_evt.addr[6:0] == 0, "error event address");
      if (err_evt.kind == ERR_AXI_WRITE) seen_wr_err++;
      else if (err_evt.kind == ERR_AXI_READ) seen_rd_err++;
      else check(1'b0, "error event kind");
    end
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    void'($urandom(32'h6d656d31));
    cfg = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) cfg.ctx[ctx].weight = WeightW'(1 + ctx % 4);
    cfg.ctx[0].reg_enable = 1'b1;
    cfg.ctx[0].reg_rate = RegRateW'(RegRate);
    cfg.ctx[0].reg_depth = RegDepthW'(64);
    rd_req_valid = '0;
    wr_req_valid = '0;
    rd_req = '0;
    wr_req = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    b_valid = 1'b0;
    r = '0;
    b = '0;
    stop_issue = 1'b0;
    for (int s = 0; s < 2; s++) begin
      wr_active[s] = 1'b0;
      for (int index = 0; index < LinesPerSlice; index++) begin
        for (int k = 0; k < 4; k++)
        shadow[key(line_of(s, index), k)] = init_beat(line_of(s, index), k);
      end
    end
    repeat (5) @(posedge clk);
    check(rd_req_ready == '0 && wr_req_ready == '0 && reg_grant == '0 && !r_ready && !b_ready,
          "no ready or grant in reset");
    rst_n <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      regulator_step();
      slice_responses(0);
      slice_responses(1);
      slice_step(0);
      slice_step(1);
      slave_step();
      event_step();
      if (cycle > 3) check(r_ready && b_ready, "RREADY and BREADY high");
      if (cycle == Cycles) stop_issue = 1'b1;
      // Events trail the last response by a few cycles
      idle_cycles = (stop_issue && idle()) ? idle_cycles + 1 : 0;
      if (idle_cycles == 16) begin
        finish_test();
      end
      if (cycle > Watchdog) begin
        check(1'b0, "watchdog: traffic did not drain");
        finish_test();
      end
    end
  end

  function automatic bit idle();
    for (int s = 0; s < 2; s++) begin
      if (wr_active[s] || rd_req_valid[s]) return 1'b0;
      for (int t = 0; t < TxnPerSlice; t++) if (txn_state[s][t].busy) return 1'b0;
      for (int t = 0; t < TagPerSlice; t++) if (tag_state[s][t].busy) return 1'b0;
    end
    return rd_pending.size() == 0 && b_pending.size() == 0 && aw_waiting.size() == 0;
  endfunction

  task automatic finish_test();
    for (int s = 0; s < 2; s++) begin
      for (int t = 0; t < TxnPerSlice; t++) check(!txn_state[s][t].busy, "read never answered");
      for (int t = 0; t < TagPerSlice; t++) check(!tag_state[s][t].busy, "write never answered");
    end
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      check(seen_rd_bytes[ctx] == expect_rd_bytes[ctx], $sformatf("read bytes of context %0d", ctx
            ));
      check(seen_wr_bytes[ctx] == expect_wr_bytes[ctx], $sformatf("write bytes of context %0d", ctx
            ));
    end
    check(seen_rd_err == expect_rd_err, $sformatf(
          "read errors %0d, expected %0d", seen_rd_err, expect_rd_err));
    check(seen_wr_err == expect_wr_err, $sformatf(
          "write errors %0d, expected %0d", seen_wr_err, expect_wr_err));
    check(rd_id_max == 64, $sformatf("64 reads outstanding reached (max %0d)", rd_id_max));
    check(wr_id_max >= 32, $sformatf("many writes outstanding (max %0d)", wr_id_max));
    check(excl_ok_writes > 0, "some exclusive pairs succeed");
    check(reg_grants > 1000 && reg_refusals > 1000, $sformatf(
          "regulator grants %0d and refuses %0d", reg_grants, reg_refusals));
    check(reg_paid_bursts > 20 && reg_unpaid_bursts > 20, $sformatf(
          "context 0 sent %0d paid and %0d unpaid write bursts", reg_paid_bursts, reg_unpaid_bursts));
    $display("reads %0d writes %0d exclusive ok %0d failed %0d max outstanding rd %0d wr %0d",
             reads_done, writes_done, excl_ok_writes, excl_failed_writes, rd_id_max, wr_id_max);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tg_mem failed");
    $finish;
  endtask

endmodule
