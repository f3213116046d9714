// Unit testbench for tg_l1: random wavefront traffic against a model of the crossbar side
module tb_l1 #(
    parameter int NumSliceTb = 2
);
  import tg_pkg::*;
  import tg_l1_pkg::*;

  localparam int CuIndex = 1;
  localparam int NumWaves = 8;
  localparam int NumTbCtx = 4;
  localparam int LinesPerWave = 4;
  localparam int NumData = 4;
  localparam int InstrPerWave = 1500;
  localparam int MaxOutstanding = 10;
  localparam int WatchdogCycles = 100000;
  localparam int SyncBound = 3000;
  localparam line_addr_t PrivateBase = line_addr_t'('h1000);
  localparam line_addr_t DataBase = line_addr_t'('h2000);
  localparam line_addr_t FlagLine = line_addr_t'('h3000);

  logic clk;
  logic rst_n;
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // DUT
  cfg_t cfg;
  logic cu_req_valid;
  logic [NumCtx-1:0] cu_req_ready;
  cu_req_t cu_req;
  logic cu_rsp_valid, cu_rsp_ready;
  cu_rsp_t cu_rsp;
  logic req_valid;
  req_flit_t req_flit;
  logic [NumCtx-1:0] req_ctx_ready;
  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic probe_valid;
  probe_t probe;
  logic [NumSliceTb-1:0] probe_credit;
  rel_evt_t rel_evt;
  err_evt_t err_evt;

  ctx_mask_t ctx_busy, ctx_stall, ctx_request;

  tg_l1 #(
      .NumSlice(NumSliceTb)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cu_id_i        (cu_id_t'(CuIndex)),
      .cfg_i          (cfg),
      .ctx_backlog_i  ('0),
      .cu_req_valid_i (cu_req_valid),
      .cu_req_ready_o (cu_req_ready),
      .cu_req_i       (cu_req),
      .cu_rsp_valid_o (cu_rsp_valid),
      .cu_rsp_ready_i (cu_rsp_ready),
      .cu_rsp_o       (cu_rsp),
      .req_valid_o    (req_valid),
      .req_flit_o     (req_flit),
      .req_ctx_ready_i(req_ctx_ready),
      .rsp_valid_i    (rsp_valid),
      .rsp_flit_i     (rsp_flit),
      .probe_valid_i  (probe_valid),
      .probe_i        (probe),
      .probe_credit_o (probe_credit),
      .ctx_busy_o     (ctx_busy),
      .ctx_stall_o    (ctx_stall),
      .ctx_request_o  (ctx_request),
      .range_flush_valid_i(1'b0),
      .range_flush_ctx_i  ('0),
      .range_flush_done_o (),
      .rel_evt_o      (rel_evt),
      .err_evt_o      (err_evt)
  );

  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL @%0d: %s", cycle, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endfunction

  // Word access on a line
  function automatic logic [63:0] get_value(logic [LineBits-1:0] data, int word, bit wide);
    logic [63:0] value;
    value = {32'b0, data[word*32+:32]};
    if (wide) value[63:32] = data[(word+1)*32+:32];
    return value;
  endfunction

  function automatic logic [LineBits-1:0] put_value(logic [LineBits-1:0] data, int word, bit wide,
                                                    logic [63:0] value);
    data[word*32+:32] = value[31:0];
    if (wide) data[(word+1)*32+:32] = value[63:32];
    return data;
  endfunction

  function automatic logic [LineBits-1:0] initial_line(line_addr_t line);
    logic [LineBits-1:0] data;
    for (int word = 0; word < LineWords; word++) begin
      data[word*32+:32] = {line[15:0], 8'h5a, 8'(word)};
    end
    return data;
  endfunction

  // Far atomic, written from the operation list
  function automatic logic [63:0] amo_apply(amo_e amo, bit wide, logic [63:0] old,
                                            logic [63:0] data, logic [63:0] cmp);
    logic [63:0] result;
    logic signed [63:0] old_s, data_s;
    if (!wide) begin
      old = {32'b0, old[31:0]};
      data = {32'b0, data[31:0]};
      cmp = {32'b0, cmp[31:0]};
      old_s = 64'(signed'(old[31:0]));
      data_s = 64'(signed'(data[31:0]));
    end else begin
      old_s  = signed'(old);
      data_s = signed'(data);
    end
    case (amo)
      AMO_ADD:  result = old + data;
      AMO_AND:  result = old & data;
      AMO_OR:   result = old | data;
      AMO_XOR:  result = old ^ data;
      AMO_SMIN: result = (old_s < data_s) ? old : data;
      AMO_SMAX: result = (old_s > data_s) ? old : data;
      AMO_UMIN: result = (old < data) ? old : data;
      AMO_UMAX: result = (old > data) ? old : data;
      AMO_SWAP: result = data;
      default:  result = (old == cmp) ? data : old;
    endcase
    if (!wide) result = {32'b0, result[31:0]};
    return result;
  endfunction

  // Crossbar side: memory, reservations, responses, probes
  logic [LineBits-1:0] mem[line_addr_t];
  bit [NumWaves-1:0] reservation[line_addr_t];
  int unsigned data_version = 0;
  int unsigned flag_version = 0;

  function automatic logic [LineBits-1:0] mem_read(line_addr_t line);
    if (!mem.exists(line)) mem[line] = initial_line(line);
    return mem[line];
  endfunction

  typedef struct {
    longint ready_at;
    int beats;
    rsp_flit_t flit[4];
  } pending_rsp_t;

  pending_rsp_t rsp_queue[$];
  rsp_flit_t rsp_rest[$];
  bit rsp_mid;
  int wide_atomics = 0;
  int chunk_followers = 0;
  bit last_atomic_full[NumCtx];
  line_addr_t last_atomic_line[NumCtx];
  req_flit_t msg_beats[NumCtx][$];
  line_addr_t probe_queue[$];
  int credits[NumSliceTb];
  int stall_left[NumCtx];
  int reads_seen = 0, writes_seen = 0, atomics_seen = 0, probes_sent = 0;
  // System-scope releases: slices asked since the place's last release, acks
  // sent per context. The L1 numbers its messages by system place, and several
  // releases of one context can be asking the slices at once.
  int sys_acks[NumCtx];
  bit [NumSliceTb-1:0] sys_slices[SysPlaces];
  int sys_writes = 0, sys_releases = 0;
  bit sc_outcome[NumWaves];
  int sc_done = 0, sc_succeeded = 0;

  function automatic void serve(req_flit_t beats[$]);
    pending_rsp_t rsp;
    req_hdr_t hdr;
    logic [LineBits-1:0] data;
    hdr = beats[0].hdr;
    check(hdr.src == cu_id_t'(CuIndex), "request source");
    rsp.ready_at = cycle + $urandom_range(4, 70);
    foreach (rsp.flit[beat]) rsp.flit[beat] = '0;
    rsp.flit[0].hdr.dst = cu_id_t'(CuIndex);
    rsp.flit[0].hdr.ctx = hdr.ctx;
    rsp.flit[0].hdr.line = hdr.line;
    rsp.flit[0].hdr.id = hdr.id;
    rsp.flit[0].hdr.epoch = hdr.epoch;
    data = mem_read(hdr.line);
    case (hdr.kind)
      REQ_READ: begin
        reads_seen++;
        check(beats.size() == 1, "read is one beat");
        rsp.beats = 2;
        rsp.flit[0].hdr.kind = RSP_READ_DATA;
        rsp.flit[1] = rsp.flit[0];
        rsp.flit[0].data = data[BeatBits-1:0];
        rsp.flit[1].data = data[LineBits-1:BeatBits];
        rsp.flit[1].hdr.beat = 2'd1;
        rsp.flit[1].hdr.last = 1'b1;
      end
      REQ_WRITE: begin
        writes_seen++;
        if (hdr.scope == SCOPE_SYSTEM) sys_writes++;
        check(beats.size() == 2 && beats[1].hdr.last && !beats[0].hdr.last, "write is two beats");
        for (int beat = 0; beat < 2; beat++) begin
          for (int byte_index = 0; byte_index < BeatBytes; byte_index++) begin
            if (beats[beat].mask[byte_index]) begin
              data[(beat*BeatBytes+byte_index)*8+:8] = beats[beat].data[byte_index*8+:8];
            end
          end
        end
        mem[hdr.line] = data;
        reservation[hdr.line] = '0;
        rsp.beats = 1;
        rsp.flit[0].hdr.kind = RSP_WRITE_ACK;
        rsp.flit[0].hdr.last = 1'b1;
      end
      REQ_ATOMIC: begin
        atomics_seen++;
        // One result beat with eight old values. A chunk that follows a full
        // chunk of its context's line continues a line of more than eight lanes.
        rsp.beats = 1;
        if (beats.size() == 2 && beats[0].hdr.slot_valid == '1 && beats[1].hdr.slot_valid == '1)
          wide_atomics++;
        if (last_atomic_full[hdr.ctx] && last_atomic_line[hdr.ctx] == hdr.line) chunk_followers++;
        last_atomic_full[hdr.ctx] = beats.size() == 2 && beats[1].hdr.slot_valid == '1;
        last_atomic_line[hdr.ctx] = hdr.line;
        rsp.flit[0].hdr.kind = RSP_ATOMIC_RESULT;
        for (int beat = 1; beat < rsp.beats; beat++) begin
          rsp.flit[beat] = rsp.flit[0];
          rsp.flit[beat].hdr.beat = 2'(beat);
        end
        rsp.flit[rsp.beats-1].hdr.last = 1'b1;
        check(beats.size() <= 2, "atomic of at most two beats");
        for (int beat = 0; beat < beats.size(); beat++) begin
          check(beats[beat].hdr.beat == ReqBeatW'(beat), "atomic beat number");
          check(beats[beat].hdr.last == (beat == beats.size() - 1), "atomic last beat");
          check(beats[beat].hdr.id == hdr.id, "atomic beats share the id");
          for (int slot = 0; slot < AmoSlotsPerReqBeat; slot++) begin
            if (beats[beat].hdr.slot_valid[slot]) begin
              int word;
              bit wide;
              logic [63:0] old, value, cmp;
              word = int'(beats[beat].hdr.slot_word[slot]);
              wide = beats[beat].hdr.size == SIZE_8B;
              value = beats[beat].data[slot*128+:64];
              cmp = beats[beat].data[slot*128+64+:64];
              old = get_value(data, word, wide);
              rsp.flit[beat/2].data[((beat%2)*AmoSlotsPerReqBeat+slot)*64+:64] = old;
              if (hdr.op == OP_LR) begin
                if (!reservation.exists(hdr.line)) reservation[hdr.line] = '0;
                reservation[hdr.line][hdr.wave[2:0]] = 1'b1;
              end else if (hdr.op == OP_SC) begin
                if (reservation.exists(hdr.line) && reservation[hdr.line][hdr.wave[2:0]]) begin
                  data = put_value(data, word, wide, value);
                  reservation[hdr.line] = '0;
                end else begin
                  rsp.flit[0].hdr.sc_fail = 1'b1;
                end
                sc_outcome[hdr.wave[2:0]] = rsp.flit[0].hdr.sc_fail;
              end else begin
                data = put_value(data, word, wide, amo_apply(hdr.amo, wide, old, value, cmp));
                reservation[hdr.line] = '0;
              end
            end
          end
        end
        mem[hdr.line] = data;
      end
      REQ_SYS_RELEASE: begin
        check(beats.size() == 1 && hdr.last && hdr.beat == '0, "system release is one beat");
        check(int'(hdr.line) < NumSliceTb && int'(hdr.id) < SysPlaces &&
              !sys_slices[hdr.id][hdr.line], "one system release per slice and place");
        if (int'(hdr.line) < NumSliceTb) sys_slices[hdr.id][hdr.line] = 1'b1;
        if (sys_slices[hdr.id] == '1) sys_slices[hdr.id] = '0;
        rsp.beats = 1;
        rsp.flit[0].hdr.kind = RSP_SYS_RELEASE_ACK;
        rsp.flit[0].hdr.last = 1'b1;
        sys_acks[hdr.ctx]++;
      end
      default: check(1'b0, "unexpected request kind");
    endcase
    rsp_queue.push_back(rsp);
  endfunction

  // CU side: instructions in flight and the expected memory
  class instr_c;
    op_e op;
    int wave;
    lane_mask_t active;
    lane_mask_t err;
    lane_mask_t covered;
    logic [63:0] expect_value[NumLane];
    addr_t addr[NumLane];
    // 0 exact, 1 at least the bound, 2 any value
    int check_kind[NumLane];
    int unsigned bound;
    bit wide;
    bit blocks;
    bit flag;
    bit empty_seen;
    bit refused;
    line_addr_t sc_line;
    int sc_word;
    logic [63:0] sc_value;
    longint issued_at;
    bit system;
    int sys_acks_at_issue;
    bit drains;
    longint transfer_at;
    // Transfer that started the read drain: the last issue without released
    longint drain_at;
    // The request as first issued, and the lanes handed back and not yet issued again
    cu_req_t req;
    lane_mask_t retry_lanes;
    bit in_cu;
    int order;
    // A release with lanes, its reissue beat taken, and its issue with
    // released set not yet transferred
    bit step_first;
    bit released;
    bit reissue_pending;
  endclass

  logic [LineBits-1:0] model[line_addr_t];
  instr_c in_flight[int];
  int outstanding[NumWaves];
  int issued[NumWaves];
  bit blocked[NumWaves];
  instr_tag_t next_tag[NumWaves];
  int unsigned acq_bound[NumWaves];
  addr_t last_lr[NumWaves];
  bit has_lr[NumWaves];
  int completed = 0;
  // Handed-back instructions of each wave, oldest first, to be issued again
  int retry_keys[NumWaves][$];
  int hand_backs = 0, whole_hand_backs = 0, issued_again = 0;
  int reissues = 0, released_hand_backs = 0, reissues_at_reset = 0;
  int resets_done = 0;
  int expected_errors = 0;
  int seen_errors = 0;
  bit final_phase = 0;

  function automatic logic [LineBits-1:0] model_read(line_addr_t line);
    if (!model.exists(line)) model[line] = initial_line(line);
    return model[line];
  endfunction

  function automatic line_addr_t private_line(int wave, int index);
    return PrivateBase + line_addr_t'((wave * LinesPerWave + index) * 8);
  endfunction

  function automatic ctx_t ctx_of(int wave);
    return ctx_t'(wave % NumTbCtx);
  endfunction

  // Builds one instruction of the wave and applies it to the model
  function automatic cu_req_t make_instr(int wave, output instr_c rec);
    cu_req_t req;
    int kind;
    int lines;
    line_addr_t pick[4];
    req = '0;
    rec = new();
    rec.wave = wave;
    rec.issued_at = cycle;
    req.ctx = ctx_of(wave);
    req.wave = wave_t'(wave);
    req.tag = next_tag[wave];
    req.scope = SCOPE_DEVICE;
    req.size = ($urandom_range(0, 3) == 0) ? SIZE_8B : SIZE_4B;
    kind = $urandom_range(0, 99);
    lines = ($urandom_range(0, 9) < 6) ? 1 : $urandom_range(2, 4);
    for (int index = 0; index < 4; index++) begin
      pick[index] = private_line(wave, $urandom_range(0, LinesPerWave - 1));
    end
    if (kind < 32) req.op = OP_LOAD;
    else if (kind < 52) req.op = OP_STORE;
    else if (kind < 60) req.op = OP_ATOMIC;
    else if (kind < 65) begin
      req.op  = OP_STORE;
      req.rel = 1'b1;
    end else if (kind < 72) begin
      req.op   = OP_LOAD;
      rec.flag = 0;
      for (int index = 0; index < 4; index++) begin
        pick[index] = DataBase + line_addr_t'($urandom_range(0, NumData - 1) * 8);
      end
      req.size = SIZE_4B;
    end else if (kind < 76) begin
      req.op   = OP_LOAD;
      req.acq  = 1'b1;
      rec.flag = 1;
      req.size = SIZE_4B;
    end else if (kind < 81) begin
      req.op = OP_FENCE;
      req.fence_pred = fence_set_t'($urandom_range(0, 3));
      req.fence_succ = fence_set_t'($urandom_range(0, 3));
    end else if (kind < 83) begin
      req.op = OP_LOAD;
      lines  = 0;
    end else if (kind < 85) begin
      req.op  = OP_STORE;
      req.acq = ($urandom_range(0, 1) == 1);
    end else if (kind < 88) begin
      req.op = OP_LR;
      lines  = 1;
    end else if (kind < 90) begin
      req.op = OP_SC;
      lines  = 1;
    end else begin
      req.op = OP_LOAD;
    end
    if ((req.rel || (req.op == OP_FENCE && req.fence_pred.w)) && $urandom_range(0, 2) == 0) begin
      req.scope = SCOPE_SYSTEM;
      rec.system = req.op != OP_ATOMIC;
      rec.sys_acks_at_issue = sys_acks[req.ctx];
    end
    if (req.op == OP_ATOMIC) begin
      req.amo = amo_e'($urandom_range(0, 9));
      req.acq = ($urandom_range(0, 3) == 0);
      req.rel = ($urandom_range(0, 3) == 0);
    end
    rec.op = req.op;
    rec.wide = req.size == SIZE_8B;
    rec.drains = (req.rel && (req.op == OP_STORE || req.op == OP_ATOMIC)) ||
                 (req.op == OP_FENCE && req.fence_pred.r);

    // Lanes
    if (req.op != OP_FENCE && lines > 0) begin
      if (rec.flag || req.op == OP_LR || req.op == OP_SC) begin
        req.lane_mask = lane_mask_t'(1) << $urandom_range(0, NumLane - 1);
      end else begin
        case ($urandom_range(
            0, 3
        ))
          0: req.lane_mask = '1;
          1: req.lane_mask = lane_mask_t'($urandom());
          2: req.lane_mask = lane_mask_t'(1) << $urandom_range(0, NumLane - 1);
          default: req.lane_mask = lane_mask_t'($urandom()) & lane_mask_t'($urandom());
        endcase
      end
      for (int lane = 0; lane < NumLane; lane++) begin
        int word;
        line_addr_t line;
        line = rec.flag ? FlagLine : pick[$urandom_range(0, lines-1)];
        word = rec.flag ? 0 : $urandom_range(0, LineWords - 1);
        if (rec.wide) word = word & ~1;
        req.lane[lane].addr = {line, 7'(word * 4)};
        if ($urandom_range(0, 199) == 0) req.lane[lane].addr += rec.wide ? 4 : 2;
        req.lane[lane].data = {$urandom(), $urandom()};
        req.lane[lane].cmp  = {$urandom(), $urandom()};
        if (req.op == OP_SC && has_lr[wave] && $urandom_range(0, 3) != 0) begin
          req.lane[lane].addr = last_lr[wave];
        end
        if (req.op == OP_LR) last_lr[wave] = req.lane[lane].addr;
        rec.addr[lane] = req.lane[lane].addr;
      end
      if (req.op == OP_LR) has_lr[wave] = 1'b1;
    end
    rec.active = req.lane_mask;

    // Errors: a refused instruction logs once, an accepted one once per line
    // with misaligned lanes
    begin
      bit refused;
      line_addr_t err_lines[$];
      refused = (req.op == OP_STORE && req.acq);
      for (int lane = 0; lane < NumLane; lane++) begin
        bit misaligned;
        misaligned = rec.wide ? (req.lane[lane].addr[2:0] != 0) : (req.lane[lane].addr[1:0] != 0);
        if (req.lane_mask[lane] && (refused || misaligned)) begin
          rec.err[lane] = 1'b1;
          if (!refused) begin
            bit seen;
            seen = 0;
            foreach (err_lines[index]) begin
              if (err_lines[index] == req.lane[lane].addr[AddrW-1:LineOffW]) seen = 1;
            end
            if (!seen) err_lines.push_back(req.lane[lane].addr[AddrW-1:LineOffW]);
          end
        end
      end
      expected_errors += refused ? 1 : err_lines.size();
      rec.refused = refused;
    end

    // Model, in lane order
    for (int lane = 0; lane < NumLane; lane++) begin
      line_addr_t line;
      int word;
      logic [LineBits-1:0] data;
      logic [63:0] old;
      if (!req.lane_mask[lane] || rec.err[lane]) continue;
      line = req.lane[lane].addr[AddrW-1:LineOffW];
      word = int'(req.lane[lane].addr[LineOffW-1:2]);
      if (line >= DataBase) begin
        rec.check_kind[lane] = rec.flag ? 2 : 1;
        rec.bound = acq_bound[wave];
        continue;
      end
      data = model_read(line);
      old  = get_value(data, word, rec.wide);
      if (req.op == OP_LOAD || req.op == OP_LR) begin
        rec.expect_value[lane] = old;
      end else if (req.op == OP_SC) begin
        rec.sc_line  = line;
        rec.sc_word  = word;
        rec.sc_value = req.lane[lane].data;
      end else if (req.op == OP_STORE) begin
        model[line] = put_value(data, word, rec.wide, req.lane[lane].data);
      end else if (req.op == OP_ATOMIC) begin
        if (req.amo == AMO_CAS && $urandom_range(0, 1) == 1) req.lane[lane].cmp = old;
        rec.expect_value[lane] = old;
        model[line] = put_value(
            data,
            word,
            rec.wide,
            amo_apply(
                req.amo, rec.wide, old, req.lane[lane].data, req.lane[lane].cmp)
        );
      end
    end
    // The testbench also waits for an SC, whose outcome decides the model
    rec.blocks = req.op == OP_FENCE || req.acq || req.rel || req.op == OP_SC;
    rec.step_first = req.rel && (req.op == OP_STORE || req.op == OP_ATOMIC) && req.lane_mask != '0 &&
        !rec.refused;
    rec.req = req;
    return req;
  endfunction

  // The instruction still has lanes, or its one beat, owed by the L1
  function automatic bit in_l1(instr_c rec);
    return !rec.in_cu || (rec.active & ~rec.covered & ~rec.retry_lanes) != '0;
  endfunction

  // An atomic with rel counts as a load of its context from its first
  // transfer to its last beat, also while it is back in the CU
  function automatic bit read_in_l1(instr_c rec);
    return in_l1(rec) || (rec.op == OP_ATOMIC && rec.step_first);
  endfunction

  // Response beats
  function automatic void take_beat(cu_rsp_t beat);
    int key;
    instr_c rec;
    key = int'(beat.wave) * 256 + int'(beat.tag);
    if (!in_flight.exists(key)) begin
      check(1'b0, $sformatf("beat for unknown wave %0d tag %0d", beat.wave, beat.tag));
      return;
    end
    rec = in_flight[key];
    check(beat.op == rec.op, "beat op");
    check(beat.ctx == ctx_of(rec.wave), "beat context");
    if (beat.reissue) begin
      check(!beat.retry && beat.lane_done == '0 && beat.lane_err == '0 && beat.sc_fail == '0 &&
            beat.lane_retry == '0 && beat.data == '0, "a reissue beat completes nothing");
      check(rec.step_first && !rec.released && !rec.in_cu,
            "one reissue beat, for a release with lanes before its step");
      check(rec.covered == '0, "no lane of a release done before its step");
      if (rec.system) begin
        check(sys_acks[ctx_of(rec.wave)] - rec.sys_acks_at_issue >= NumSliceTb,
              "reissue after every slice's write-back round");
      end
      rec.in_cu = 1'b1;
      rec.released = 1'b1;
      rec.reissue_pending = 1'b1;
      rec.retry_lanes = rec.active;
      begin
        int place;
        place = retry_keys[rec.wave].size();
        while (place > 0 && in_flight[retry_keys[rec.wave][place-1]].order > rec.order) place--;
        retry_keys[rec.wave].insert(place, key);
      end
      reissues++;
      return;
    end
    if (beat.retry) begin
      lane_mask_t line_lanes;
      check(beat.lane_done == '0 && beat.lane_err == '0 && beat.sc_fail == '0 && beat.data == '0,
            "a retry beat completes nothing");
      check(!rec.in_cu, "one retry beat per issue");
      check(!rec.refused, "a refused instruction is not handed back");
      check((beat.lane_retry & ~rec.active) == '0, "handed-back lanes are active lanes");
      check((beat.lane_retry & rec.covered) == '0, "handed-back lanes are not done");
      if (rec.op == OP_FENCE) check(beat.lane_retry == '0, "a fence hands back no lanes");
      // Lines are handed back whole
      line_lanes = '0;
      for (int lane = 0; lane < NumLane; lane++) begin
        for (int other = 0; other < NumLane; other++) begin
          if (beat.lane_retry[other] && rec.active[lane] &&
              rec.addr[lane][AddrW-1:LineOffW] == rec.addr[other][AddrW-1:LineOffW])
            line_lanes[lane] = 1'b1;
        end
      end
      check(line_lanes == beat.lane_retry, "handed-back lanes cover their lines");
      rec.in_cu = 1'b1;
      rec.retry_lanes = beat.lane_retry;
      // Issued again in program order, also when an instruction issued again
      // comes back a second time behind a younger one
      begin
        int place;
        place = retry_keys[rec.wave].size();
        while (place > 0 && in_flight[retry_keys[rec.wave][place-1]].order > rec.order) place--;
        retry_keys[rec.wave].insert(place, key);
      end
      hand_backs++;
      if (rec.op != OP_FENCE && beat.lane_retry == rec.active) whole_hand_backs++;
      if (rec.released) released_hand_backs++;
      return;
    end
    check(!rec.step_first || rec.released, "a release with lanes is answered after its reissue");
    check(beat.lane_retry == '0, "lane_retry only on a retry beat");
    check((beat.lane_done & rec.retry_lanes) == '0, "handed-back lane done before its issue");
    check((beat.lane_done & rec.covered) == '0, "lane answered twice");
    check((beat.lane_done & ~rec.active) == '0, "unexpected done lane");
    check((beat.lane_err & ~beat.lane_done) == '0, "error lanes are done lanes");
    check(beat.lane_err == (beat.lane_done & rec.err), "error lanes");
    if (rec.op == OP_SC) begin
      for (int lane = 0; lane < NumLane; lane++) begin
        if (beat.lane_done[lane] && !beat.lane_err[lane]) begin
          check(beat.sc_fail[lane] == sc_outcome[rec.wave], "SC outcome");
          sc_done++;
          if (!beat.sc_fail[lane]) begin
            sc_succeeded++;
            model[rec.sc_line] =
                put_value(model_read(rec.sc_line), rec.sc_word, rec.wide, rec.sc_value);
          end
        end
      end
    end else begin
      check(beat.sc_fail == '0, "sc_fail only on SC");
    end
    if (beat.lane_done == '0) begin
      check(!rec.empty_seen && rec.active == '0,
            "empty beat only for an instruction without lanes");
      rec.empty_seen = 1'b1;
    end else if (rec.refused) begin
      check(beat.lane_done == rec.active, "refused instruction answers every lane at once");
    end else begin
      // One beat per line: exactly the active lanes of one line
      line_addr_t line;
      lane_mask_t same;
      line = rec.addr[$clog2(NumLane)'(0)][AddrW-1:LineOffW];
      for (int lane = NumLane - 1; lane >= 0; lane--) begin
        if (beat.lane_done[lane]) line = rec.addr[lane][AddrW-1:LineOffW];
      end
      same = '0;
      for (int lane = 0; lane < NumLane; lane++) begin
        if (rec.active[lane] && rec.addr[lane][AddrW-1:LineOffW] == line) same[lane] = 1'b1;
      end
      check(beat.lane_done == same, $sformatf(
            "beat covers line %h: %h, expected %h", line, beat.lane_done, same));
    end
    for (int lane = 0; lane < NumLane; lane++) begin
      if (!beat.lane_done[lane] || beat.lane_err[lane] || rec.op == OP_STORE ||
          rec.op == OP_SC) begin
        check(beat.data[lane] == '0, "data of lanes without a value is zero");
        continue;
      end
      case (rec.check_kind[lane])
        0:
        check(beat.data[lane] == rec.expect_value[lane], $sformatf(
              "wave %0d tag %0d lane %0d op %0d wide %0d addr %h: %h, expected %h",
              rec.wave,
              beat.tag,
              lane,
              rec.op,
              rec.wide,
              rec.addr[lane],
              beat.data[lane],
              rec.expect_value[lane]
              ));
        1:
        check(beat.data[lane][31:0] >= rec.bound && beat.data[lane][31:0] <= data_version,
              $sformatf(
              "wave %0d data %0d outside [%0d, %0d]",
              rec.wave,
              beat.data[lane][31:0],
              rec.bound,
              data_version
              ));
        default: begin
          check(beat.data[lane][31:0] <= flag_version, "flag value");
          if (rec.flag && beat.data[lane][31:0] > acq_bound[rec.wave]) begin
            acq_bound[rec.wave] = beat.data[lane][31:0];
          end
        end
      endcase
    end
    rec.covered |= beat.lane_done;
    if (rec.covered == rec.active && (rec.active != '0 || rec.empty_seen)) begin
      // A release or read drain responds only after every older load of its context
      if (rec.drains && !rec.refused) begin
        foreach (in_flight[other]) begin
          if (in_flight[other] != rec && ctx_of(
                  in_flight[other].wave
              ) == ctx_of(
                  rec.wave
              ) && (in_flight[other].op == OP_LOAD || in_flight[other].op == OP_ATOMIC) &&
                  in_flight[other].drain_at < rec.drain_at && read_in_l1(in_flight[other])) begin
            check(1'b0, $sformatf(
                  "drain of wave %0d (%s at %0d) passes an older %s of wave %0d at %0d",
                  rec.wave,
                  rec.op.name(),
                  rec.drain_at,
                  in_flight[other].op.name(),
                  in_flight[other].wave,
                  in_flight[other].drain_at
                  ));
          end
        end
      end
      // Acknowledgments are queued with a delay, so every slice answered before the release responds
      if (rec.system && !rec.refused) begin
        check(sys_acks[ctx_of(rec.wave)] - rec.sys_acks_at_issue >= NumSliceTb,
              "system release waits for every slice");
        sys_releases++;
      end
      if (rec.blocks) begin
        check(cycle - rec.issued_at < SyncBound, "synchronization completes in time");
        blocked[rec.wave] = 1'b0;
      end
      outstanding[rec.wave]--;
      completed++;
      in_flight.delete(key);
    end
  endfunction

  // Stimulus and checks, one step per clock
  cu_req_t next_req;
  instr_c next_rec;
  int next_wave;
  bit next_again = 0;
  int next_again_key;

  // A release fence offered in the first cycle after each reset ends, held
  // until it transfers
  bit reset_sync_offer = 0;
  longint reset_end_cycle = -1;
  int reset_sync_offers = 0, reset_sync_waits = 0, sync_unit_refusals = 0;

  task automatic offer_reset_sync(int wave, scope_e scope);
    instr_c  rec;
    cu_req_t req;
    req = '0;
    rec = new();
    req.op = OP_FENCE;
    req.ctx = ctx_of(wave);
    req.wave = wave_t'(wave);
    req.tag = next_tag[wave];
    req.scope = scope;
    req.fence_pred = '{r: 1'b1, w: 1'b1};
    req.fence_succ = '{r: 1'b1, w: 1'b1};
    rec.op = OP_FENCE;
    rec.wave = wave;
    rec.blocks = 1'b1;
    rec.drains = 1'b1;
    rec.issued_at = cycle;
    rec.system = scope == SCOPE_SYSTEM;
    rec.sys_acks_at_issue = sys_acks[req.ctx];
    next_wave = wave;
    next_rec = rec;
    cu_req = req;
    cu_req_valid = 1'b1;
    reset_sync_offer = 1'b1;
    reset_end_cycle = cycle;
  endtask

  initial begin
    cfg = '0;
    for (int ctx = 0; ctx < NumCtx; ctx++) cfg.ctx[ctx].miss_cap = MissCapW'(L1CtxMissCap);
    rst_n = 1'b0;
    cu_req_valid = 1'b0;
    cu_req = '0;
    cu_rsp_ready = 1'b0;
    req_ctx_ready = '0;
    rsp_valid = 1'b0;
    rsp_flit = '0;
    probe_valid = 1'b0;
    probe = '0;
    rsp_mid = 0;
    for (int slice = 0; slice < NumSliceTb; slice++) credits[slice] = InvPlacesPerSlice;
    for (int ctx = 0; ctx < NumCtx; ctx++) stall_left[ctx] = 0;
    for (int wave = 0; wave < NumWaves; wave++) begin
      has_lr[wave] = 0;
      sc_outcome[wave] = 0;
      outstanding[wave] = 0;
      issued[wave] = 0;
      blocked[wave] = 0;
      next_tag[wave] = '0;
      acq_bound[wave] = 0;
    end
    begin
      int unsigned seed;
      if (!$value$plusargs("seed=%d", seed)) seed = 1234;
      void'($urandom(seed));
    end
    repeat (5) @(posedge clk);
    @(negedge clk);
    offer_reset_sync(0, SCOPE_DEVICE);
    rst_n = 1'b1;
  end

  // Event trace of one line, for debugging (+trace=<line in hex>)
  line_addr_t trace_line;
  bit tracing;
  initial tracing = $value$plusargs("trace=%h", trace_line);

  always @(posedge clk) begin
    if (tracing && rst_n) begin
      if (dut.wc_req_valid && dut.wc_req_ready && dut.wc_req.line == trace_line)
        $display(
            "%0d wc op %0d ctx %0d mask %h data %h through %0d",
            cycle,
            dut.wc_req.op,
            dut.wc_req.ctx,
            dut.wc_req.mask,
            dut.wc_req.data,
            dut.wc_req.through
        );
      if (dut.wt_start_valid && dut.wt_start_line == trace_line) $display("%0d wt_start", cycle);
      if (req_valid && req_ctx_ready[req_flit.hdr.ctx] && req_flit.hdr.line == trace_line)
        $display(
            "%0d req kind %0d ctx %0d id %0d beat %0d mask %h data %h",
            cycle,
            req_flit.hdr.kind,
            req_flit.hdr.ctx,
            req_flit.hdr.id,
            req_flit.hdr.beat,
            req_flit.mask,
            req_flit.data
        );
      if (rsp_valid && rsp_flit.hdr.line == trace_line)
        $display(
            "%0d rsp kind %0d id %0d beat %0d data %h",
            cycle,
            rsp_flit.hdr.kind,
            rsp_flit.hdr.id,
            rsp_flit.hdr.beat,
            rsp_flit.data
        );
      if (dut.rd_install && dut.u_pipe.p1_q.req.line == trace_line)
        $display("%0d install way %0d entry %0d", cycle, dut.install_way, dut.u_pipe.p1_q.inst_id);
      if (dut.u_pipe.p4_q.valid && dut.u_pipe.p4_adv && dut.u_pipe.p4_q.req.line == trace_line)
        $display(
            "%0d p4 kind %0d ctx %0d wave %0d tag %0d hit %0d kill %0d cover %0d overlap %0d miss %0d merge %0d alloc %0d id %0d inst %0d wcmask %h reqmask %h",
            cycle,
            dut.u_pipe.p4_q.req.kind,
            dut.u_pipe.p4_q.req.ctx,
            dut.u_pipe.p4_q.req.wave,
            dut.u_pipe.p4_q.req.tag,
            dut.u_pipe.p4_q.rc_hit,
            dut.u_pipe.p4_q.kill,
            dut.u_pipe.p4_cover,
            dut.u_pipe.p4_overlap,
            dut.u_pipe.p4_miss,
            dut.merge,
            dut.alloc,
            dut.alloc ? dut.free_id : dut.merge_id,
            dut.alloc_install,
            dut.u_pipe.p4_wc_mask,
            dut.u_pipe.p4_q.req.mask
        );
      if (dut.rc_clear && dut.u_pipe.p3_q.req.line == trace_line) $display("%0d atomic clear", cycle);
      if (dut.u_rd.valid_q[trace_line[5:0]] != dut.u_rd.valid_d[trace_line[5:0]])
        $display(
            "%0d set valid %b -> %b",
            cycle,
            dut.u_rd.valid_q[trace_line[5:0]],
            dut.u_rd.valid_d[trace_line[5:0]]
        );
      if (dut.u_pipe.p2_q.valid && dut.u_pipe.p2_q.req.line == trace_line && dut.u_pipe.p2_match != 0)
        $display("%0d p2 match %b", cycle, dut.u_pipe.p2_match);
      if (dut.u_rd.q2_valid_q && dut.u_rd.q2_q.line == trace_line)
        $display("%0d probe applied", cycle);
    end
  end

  // Paths of the pipeline that the run reached
  int hits = 0, covers = 0, partials = 0, merges = 0, kills = 0, dropped_installs = 0;
  int installs = 0, acq_waits = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_pipe.p4_adv && dut.u_pipe.p4_load && dut.u_pipe.p4_use_rc && !dut.u_pipe.p4_cover) hits++;
      if (dut.u_pipe.p4_adv && dut.u_pipe.p4_load && dut.u_pipe.p4_cover) covers++;
      if (dut.u_pipe.p4_adv && dut.u_pipe.p4_wc_want) partials++;
      if (dut.merge) merges++;
      if (dut.u_pipe.p4_adv && dut.u_pipe.p4_load && dut.u_pipe.p4_q.kill) kills++;
      if (dut.u_pipe.p1_adv && dut.u_pipe.p1_q.inst && !dut.inst_ok) dropped_installs++;
      if (dut.rd_install) installs++;
      if (dut.u_rsp.r_valid_q && dut.u_rsp.r_wait_q != 0) acq_waits++;
    end
  end

  always @(posedge clk) begin
    if (tracing && rst_n && dut.send_valid && !dut.send_ready)
      $display(
          "%0d send waits ctx %0d count %0d shared %0d mid %b busy %b two %0d",
          cycle,
          dut.send_ctx,
          dut.u_oq.count_q[dut.send_ctx],
          dut.u_oq.shared_q,
          dut.oq_wt_mid[dut.send_ctx],
          dut.wt_busy[dut.send_ctx],
          dut.send_two
      );
  end

  // Every lane of a line request lies in its line
  always @(posedge clk) begin
    if (rst_n && dut.lreq_valid && dut.lreq_ready && !dut.lreq.retry) begin
      int key;
      key = int'(dut.lreq.wave) * 256 + int'(dut.lreq.tag);
      if (in_flight.exists(key)) begin
        for (int lane = 0; lane < NumLane; lane++) begin
          if (dut.lreq.lanes[lane]) begin
            check(in_flight[key].addr[lane][AddrW-1:LineOffW] == dut.lreq.line, $sformatf(
                  "wave %0d tag %0d lane %0d of line %h in request for %h",
                  dut.lreq.wave,
                  dut.lreq.tag,
                  lane,
                  in_flight[key].addr[lane][AddrW-1:LineOffW],
                  dut.lreq.line
                  ));
          end
        end
      end
    end
  end

  // Request and stall bits of the last cycle at the CU port
  ctx_mask_t last_request = '0;
  ctx_mask_t last_stall = '0;
  // Offers made before the ready bits first rise after a reset are not stalls
  bit ready_seen = 1'b0;

  // Remote writer: data lines first, then the flag once their probes are in
  int writer_state = 0;
  int writer_wait = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_request = '0;
      last_stall = '0;
      ready_seen = 1'b0;
    end
    if (rst_n) begin
      if (cu_req_valid && reset_sync_offer) begin
        if (cycle == reset_end_cycle) reset_sync_offers++;
        else reset_sync_waits++;
        if (cu_req_ready[cu_req.ctx]) reset_sync_offer = 1'b0;
      end
      if (dut.sync_req_valid && !dut.sync_req_ready) sync_unit_refusals++;
      cycle++;

      // Context activity outputs, the request and stall bits a cycle after the port
      begin
        ctx_mask_t want_busy;
        want_busy = '0;
        foreach (in_flight[key]) begin
          if (in_l1(in_flight[key]) || in_flight[key].reissue_pending) begin
            want_busy[ctx_of(in_flight[key].wave)] = 1'b1;
          end
        end
        check(ctx_request == last_request, "ctx_request_o marks the transfer");
        check(ctx_stall == last_stall, "ctx_stall_o marks a refused offer");
        check((want_busy & ~ctx_busy) == '0, "ctx_busy_o covers every instruction in flight");
        last_request = '0;
        last_stall = '0;
        if (cu_req_valid && cu_req_ready[cu_req.ctx]) last_request[cu_req.ctx] = 1'b1;
        if (cu_req_ready != '0) ready_seen = 1'b1;
        if (ready_seen && cu_req_valid && !cu_req_ready[cu_req.ctx]) last_stall[cu_req.ctx] = 1'b1;
      end

      // CU port
      if (cu_req_valid && cu_req_ready[cu_req.ctx] && next_again) begin
        instr_c rec;
        rec = in_flight[next_again_key];
        check(cu_req.lane_mask == rec.retry_lanes, "issued again with the handed-back lanes");
        check(cu_req.released == rec.released, "issued again with the released mark");
        rec.transfer_at = cycle;
        if (!rec.released) rec.drain_at = cycle;
        rec.in_cu = 1'b0;
        rec.retry_lanes = '0;
        rec.reissue_pending = 1'b0;
        void'(retry_keys[rec.wave].pop_front());
        issued_again++;
      end else if (cu_req_valid && cu_req_ready[cu_req.ctx]) begin
        next_rec.transfer_at = cycle;
        next_rec.drain_at = cycle;
        next_rec.order = issued[next_wave];
        in_flight[next_wave*256+int'(cu_req.tag)] = next_rec;
        outstanding[next_wave]++;
        issued[next_wave]++;
        next_tag[next_wave]++;
        if (next_rec.blocks) blocked[next_wave] = 1'b1;
      end
      if (cu_rsp_valid && cu_rsp_ready) take_beat(cu_rsp);
      if (err_evt.valid) seen_errors++;

      // Requests from the L1
      if (req_valid && req_ctx_ready[req_flit.hdr.ctx]) begin
        msg_beats[req_flit.hdr.ctx].push_back(req_flit);
        if (req_flit.hdr.last) begin
          serve(msg_beats[req_flit.hdr.ctx]);
          msg_beats[req_flit.hdr.ctx].delete();
        end
      end
      for (int slice = 0; slice < NumSliceTb; slice++) begin
        if (probe_credit[slice]) credits[slice]++;
        check(credits[slice] <= InvPlacesPerSlice, "probe credits");
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      // Probes and the remote writer
      probe_valid = 1'b0;
      if (probe_queue.size() > 0) begin
        slice_id_t slice;
        slice = slice_of(probe_queue[0], $clog2(NumSliceTb));
        if (credits[slice] > 0) begin
          probe_valid = 1'b1;
          probe.line  = probe_queue.pop_front();
          probe.slice = slice;
          credits[slice]--;
          probes_sent++;
        end
      end
      if (writer_wait > 0) writer_wait--;
      else if (probe_queue.size() == 0 && !probe_valid) begin
        if (writer_state == 0) begin
          logic [LineBits-1:0] data;
          data_version++;
          for (int word = 0; word < LineWords; word++) data[word*32+:32] = data_version;
          for (int line = 0; line < NumData; line++) begin
            mem[DataBase+line_addr_t'(line*8)] = data;
            probe_queue.push_back(DataBase + line_addr_t'(line * 8));
          end
          writer_state = 1;
        end else begin
          logic [LineBits-1:0] data;
          data = mem_read(FlagLine);
          data[31:0] = data_version;
          flag_version = data_version;
          mem[FlagLine] = data;
          probe_queue.push_back(FlagLine);
          writer_state = 0;
          writer_wait  = $urandom_range(10, 120);
        end
      end

      // Contexts stalled at the crossbar now and then
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        if (stall_left[ctx] > 0) stall_left[ctx]--;
        else if ($urandom_range(0, 99) == 0) stall_left[ctx] = $urandom_range(1, 40);
        req_ctx_ready[ctx] = stall_left[ctx] == 0;
      end

      // Responses, the beats of one message back to back
      rsp_valid = 1'b0;
      if (rsp_mid) begin
        rsp_valid = 1'b1;
        rsp_flit  = rsp_rest.pop_front();
        rsp_mid   = rsp_rest.size() != 0;
        // A probe next to the last beat of a fill makes an acquire wait for it
        if (!probe_valid && $urandom_range(0, 1) == 0) begin
          line_addr_t line;
          slice_id_t  slice;
          line  = DataBase + line_addr_t'($urandom_range(0, NumData - 1) * 8);
          slice = slice_of(line, $clog2(NumSliceTb));
          if (credits[slice] > 0) begin
            probe_valid = 1'b1;
            probe.line  = line;
            probe.slice = slice;
            credits[slice]--;
            probes_sent++;
          end
        end
      end else if (rsp_queue.size() > 0 && $urandom_range(0, 3) != 0) begin
        int pick;
        pick = $urandom_range(0, rsp_queue.size() - 1);
        if (rsp_queue[pick].ready_at <= cycle) begin
          rsp_valid = 1'b1;
          rsp_flit  = rsp_queue[pick].flit[0];
          for (int beat = 1; beat < rsp_queue[pick].beats; beat++) rsp_rest.push_back(rsp_queue[pick].flit[beat]);
          rsp_mid = rsp_queue[pick].beats > 1;
          rsp_queue.delete(pick);
        end
      end

      cu_rsp_ready = $urandom_range(0, 4) != 0;

      // Next instruction: a wave that may issue and whose context is ready. A
      // wave with handed-back instructions issues the oldest of them again,
      // with its handed-back lanes, before anything new.
      if (!final_phase && !reset_sync_offer) begin
        cu_req_valid = 1'b0;
        next_again = 1'b0;
      end
      if (!final_phase && !reset_sync_offer && $urandom_range(0, 3) != 0) begin
        int start;
        start = $urandom_range(0, NumWaves - 1);
        for (int step = 0; step < NumWaves; step++) begin
          int wave;
          wave = (start + step) % NumWaves;
          if (retry_keys[wave].size() != 0) begin
            if (cu_req_ready[ctx_of(wave)]) begin
              next_again = 1'b1;
              next_again_key = retry_keys[wave][0];
              cu_req = in_flight[next_again_key].req;
              cu_req.lane_mask = in_flight[next_again_key].retry_lanes;
              cu_req.released = in_flight[next_again_key].released;
              cu_req_valid = 1'b1;
              break;
            end
          end else if (!blocked[wave] && outstanding[wave] < MaxOutstanding &&
              issued[wave] < InstrPerWave && cu_req_ready[ctx_of(
                  wave
              )] && !final_phase) begin
            next_wave = wave;
            next_req = make_instr(wave, next_rec);
            cu_req = next_req;
            cu_req_valid = 1'b1;
            break;
          end
        end
      end
    end
  end

  // End of test: release every context, then compare memory with the model
  initial begin
    longint start;
    int total;
    wait (rst_n);

    // Reset in the middle of traffic: everything in flight is abandoned, the
    // memory keeps its contents, and traffic resumes right after
    do begin
      @(posedge clk);
      total = 0;
      for (int wave = 0; wave < NumWaves; wave++) total += issued[wave];
    end while (total < NumWaves * InstrPerWave / 3 && cycle < WatchdogCycles);
    @(negedge clk);
    rst_n = 1'b0;
    cu_req_valid = 1'b0;
    rsp_valid = 1'b0;
    probe_valid = 1'b0;
    rsp_mid = 0;
    repeat (4) begin
      @(negedge clk);
      check(cu_req_ready == '0, "no ready in reset");
    end
    foreach (in_flight[key]) if (in_flight[key].reissue_pending) reissues_at_reset++;
    in_flight.delete();
    for (int wave = 0; wave < NumWaves; wave++) retry_keys[wave].delete();
    next_again = 1'b0;
    rsp_queue.delete();
    rsp_rest.delete();
    probe_queue.delete();
    reservation.delete();
    for (int ctx = 0; ctx < NumCtx; ctx++) msg_beats[ctx].delete();
    foreach (sys_slices[place]) sys_slices[place] = '0;
    for (int slice = 0; slice < NumSliceTb; slice++) credits[slice] = InvPlacesPerSlice;
    for (int wave = 0; wave < NumWaves; wave++) begin
      outstanding[wave] = 0;
      blocked[wave] = 0;
      acq_bound[wave] = 0;
      has_lr[wave] = 0;
    end
    foreach (model[line]) model[line] = mem_read(line);
    // Errors of abandoned instructions may or may not have been logged
    expected_errors = seen_errors;
    resets_done++;
    offer_reset_sync(1, SCOPE_SYSTEM);
    rst_n = 1'b1;

    start = cycle;
    while (cycle - start < WatchdogCycles) begin
      bit all_issued;
      @(posedge clk);
      all_issued = 1;
      for (int wave = 0; wave < NumWaves; wave++) begin
        if (issued[wave] < InstrPerWave) all_issued = 0;
      end
      if (all_issued && in_flight.size() == 0) break;
    end
    check(in_flight.size() == 0, $sformatf("%0d instructions still in flight", in_flight.size()));

    // One device-scope release fence per context writes its write cache through
    final_phase = 1;
    next_again = 1'b0;
    @(negedge clk);
    for (int wave = 0; wave < NumTbCtx; wave++) begin
      instr_c  rec;
      cu_req_t req;
      req = '0;
      rec = new();
      req.op = OP_FENCE;
      req.ctx = ctx_of(wave);
      req.wave = wave_t'(wave);
      req.tag = next_tag[wave];
      req.scope = SCOPE_DEVICE;
      req.fence_pred.w = 1'b1;
      rec.op = OP_FENCE;
      rec.wave = wave;
      rec.blocks = 1'b1;
      rec.issued_at = cycle;
      start = cycle;
      while (!cu_req_ready[req.ctx] && cycle - start < 10000) @(negedge clk);
      check(cu_req_ready[req.ctx], "final fence accepted");
      next_wave = wave;
      next_rec = rec;
      cu_req = req;
      cu_req_valid = 1'b1;
      @(negedge clk);
      cu_req_valid = 1'b0;
    end
    start = cycle;
    while (in_flight.size() != 0 && cycle - start < 10000) @(posedge clk);
    check(in_flight.size() == 0, "final releases complete");
    repeat (200) @(posedge clk);

    foreach (model[line]) begin
      check(mem_read(line) == model[line], $sformatf("line %h in memory", line));
    end
    check(ctx_busy == '0, "no context busy once everything is released");
    check(seen_errors == expected_errors, $sformatf(
          "error events %0d, expected %0d", seen_errors, expected_errors));
    check(reads_seen > 100 && writes_seen > 100 && atomics_seen > 20 && probes_sent > 100,
          "traffic reached every path");
    $display("atomic chunks of eight slots %0d, chunks after a full chunk of their line %0d", wide_atomics,
             chunk_followers);
    check(wide_atomics > 5 && chunk_followers > 5, "atomic lines of more than eight lanes as chunks");
    $display("instructions %0d, reads %0d, writes %0d, atomics %0d, probes %0d, cycles %0d",
             completed, reads_seen, writes_seen, atomics_seen, probes_sent, cycle);
    $display("hits %0d, write-cache covers %0d, partial overlaps %0d, merges %0d, killed %0d",
             hits, covers, partials, merges, kills);
    $display("installs %0d, dropped installs %0d, acquire wait cycles %0d, SC %0d (%0d succeeded)",
             installs, dropped_installs, acq_waits, sc_done, sc_succeeded);
    check(sc_succeeded > 10 && sc_done - sc_succeeded > 10, "SC succeeds and fails");
    check(sys_releases > 10 && sys_writes > 5, "system releases and system-scope writes");
    $display("system releases %0d, system-scope writes %0d", sys_releases, sys_writes);
    check(resets_done == 1, "reset in mid-traffic");
    $display("retry beats %0d (%0d whole instructions), instructions issued again %0d",
             hand_backs, whole_hand_backs, issued_again);
    check(hand_backs > 0 && issued_again > 0, "lanes handed back and issued again");
    $display("reissue beats %0d, retry beats of released issues %0d, reissues pending at reset %0d",
             reissues, released_hand_backs, reissues_at_reset);
    check(reissues > 20, "releases handed back for their reissue");
    $display("fences offered in the first cycle after reset %0d, cycles waited %0d",
             reset_sync_offers, reset_sync_waits);
    $display("cycles a synchronization request met a sync unit not ready %0d",
             sync_unit_refusals);
    check(reset_sync_offers == 2, "a fence offered in the first cycle after each reset");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_l1 failed");
    $finish;
  end

endmodule
