// Unit testbench of one L2 slice: crossbar, probe and memory models around tg_l2
//
// Random reads, writes, atomics and host invalidations run over a few sets so
// that lines are evicted all the time. Expected data comes from a byte model
// of memory that is updated when a request is sent; the testbench never sends
// a read and a write of one line at once, so each read has one right answer,
// except in a directed phase where a write of the same CU and context follows
// a read or atomic that misses. System releases and system-scope writes are
// checked against memory when they are acknowledged. A quarter of the atomics
// are at system scope and run as exclusive pairs against a memory whose monitor
// fails some exclusive writes, within the retry limit.
// A second phase measures read bandwidth on lines that hit.
module tb_l2
  import tg_pkg::*;
#(
    parameter int unsigned NumCu = 16,
    parameter int unsigned NumSlice = 8
);
  localparam int unsigned NumOps = 6000;
  localparam int unsigned NumTags = 22;
  localparam int unsigned NumSets = 4;
  localparam int unsigned NumLines = NumTags * NumSets;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned BwReads = 3000;
  localparam int unsigned SliceBits = $clog2(NumSlice);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = !clk;

  cfg_t cfg;
  logic req_valid;
  req_flit_t req_flit;
  logic [NumCtx-1:0] ctx_stall;
  logic dut_req_valid;
  logic dut_req_ready;
  logic req_claim;
  logic bench_in_message_q;
  logic rsp_valid;
  rsp_flit_t rsp_flit;
  logic rsp_ready;
  logic probe_valid;
  probe_req_t probe;
  logic probe_ready;
  logic probe_done;
  probe_id_t probe_done_id;
  logic mem_rd_valid;
  mem_rd_req_t mem_rd;
  logic mem_rd_ready;
  logic mem_wr_valid;
  mem_wr_req_t mem_wr;
  logic mem_wr_ready;
  logic mem_rd_rsp_valid;
  mem_rd_rsp_t mem_rd_rsp;
  logic mem_wr_rsp_valid;
  mem_wr_rsp_t mem_wr_rsp;
  logic reg_req_valid;
  reg_req_t reg_req;
  logic reg_grant;
  logic [NumCtx-1:0] reg_open;
  int unsigned reg_asks = 0;
  int unsigned reg_refusals = 0;
  logic hinv_valid;
  hinv_req_t hinv;
  logic hinv_ready;
  logic hinv_ack_valid;
  hinv_id_t hinv_ack_id;
  logic hinv_ack_ready;
  err_evt_t err_evt;

  tg_l2 #(
      .NumSlice(NumSlice),
      .NumCu   (NumCu)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slice_id_i        (slice_id_t'(0)),
      .cfg_i             (cfg),
      .req_valid_i       (dut_req_valid),
      .req_flit_i        (req_flit),
      .req_ready_o       (dut_req_ready),
      .req_claim_i       (req_claim),
      .req_claim_ctx_i   (req_flit.hdr.ctx),
      .ctx_stall_o       (ctx_stall),
      .rsp_valid_o       (rsp_valid),
      .rsp_flit_o        (rsp_flit),
      .rsp_ready_i       (rsp_ready),
      .probe_valid_o     (probe_valid),
      .probe_o           (probe),
      .probe_ready_i     (probe_ready),
      .probe_done_i      (probe_done),
      .probe_done_id_i   (probe_done_id),
      .mem_rd_valid_o    (mem_rd_valid),
      .mem_rd_o          (mem_rd),
      .mem_rd_ready_i    (mem_rd_ready),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_o          (mem_wr),
      .mem_wr_ready_i    (mem_wr_ready),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid),
      .mem_rd_rsp_i      (mem_rd_rsp),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
      .mem_wr_rsp_i      (mem_wr_rsp),
      .reg_req_valid_o   (reg_req_valid),
      .reg_req_o         (reg_req),
      .reg_grant_i       (reg_grant),
      .reg_open_i        (reg_open),
      .hinv_valid_i      (hinv_valid),
      .hinv_i            (hinv),
      .hinv_ready_o      (hinv_ready),
      .hinv_ack_valid_o  (hinv_ack_valid),
      .hinv_ack_id_o     (hinv_ack_id),
      .hinv_ack_ready_i  (hinv_ack_ready),
      .range_cmd_i       ('0),
      .range_done_o      (),
      .err_evt_o         (err_evt)
  );

  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;
  int unsigned backpressure = 1;
  // +slow makes the response and probe channels mostly stalled
  bit slow = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("[%0d] FAIL %s", cycle, what);
      if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failed check");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference byte model and memory

  line_data_t expected[line_addr_t];
  line_data_t memory  [line_addr_t];

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int unsigned word = 0; word < LineWords; word++) begin
      value[word*32+:32] = 32'(line) * 32'h9e37_79b9 + word * 32'h0101_0101;
    end
    return value;
  endfunction

  function automatic line_data_t model_line(line_addr_t line);
    if (!expected.exists(line)) expected[line] = initial_line(line);
    return expected[line];
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    if (!memory.exists(line)) memory[line] = initial_line(line);
    return memory[line];
  endfunction

  // Clears the fold with the top bits, so the line belongs to slice 0
  function automatic line_addr_t on_slice0(line_addr_t line);
    slice_id_t fold;
    fold = slice_of(line, SliceBits);
    for (int unsigned bit_index = LineAddrW - SliceBits; bit_index < LineAddrW; bit_index++) begin
      line[bit_index] = fold[bit_index%SliceBits];
    end
    return line;
  endfunction

  function automatic line_addr_t pool_line(int unsigned index);
    line_addr_t  line;
    int unsigned tag = index / NumSets;
    int unsigned set = index % NumSets;
    line = '0;
    line[2:0] = 3'(tag);
    line[3+:L2SetW] = L2SetW'(set * 37);
    line[10+:8] = 8'(tag >> 3) + 8'h40;
    return on_slice0(line);
  endfunction

  // Per-line traffic in flight, kept so that each read has one answer
  int reads_out[line_addr_t];
  int writes_out[line_addr_t];
  int atoms_out[line_addr_t];
  int sys_atoms_out[line_addr_t];
  bit hinv_busy[line_addr_t];
  sector_mask_t atom_words[line_addr_t];
  ctx_t write_ctx[line_addr_t];
  bit sys_busy[line_addr_t];
  line_data_t sys_data[line_addr_t];
  line_mask_t sys_mask[line_addr_t];
  int unsigned sys_sent = 0;
  int unsigned sys_acked = 0;
  group_mask_t readers[line_addr_t];

  function automatic int count_of(ref int counts[line_addr_t], input line_addr_t line);
    return counts.exists(line) ? counts[line] : 0;
  endfunction

  function automatic bit line_idle(line_addr_t line);
    return count_of(reads_out, line) == 0 && count_of(writes_out, line) == 0 &&
        count_of(atoms_out, line) == 0 && !(hinv_busy.exists(line) && hinv_busy[line]);
  endfunction

  // Outstanding requests by CU and L1 id
  bit read_busy[NumCu][32];
  line_data_t read_expect[NumCu][32];
  line_addr_t read_line[NumCu][32];
  group_mask_t read_probed[NumCu][32];
  bit atom_busy[NumCu][32];
  logic [NumLane-1:0][LaneDataW-1:0] atom_expect[NumCu][32];
  line_addr_t atom_line[NumCu][32];
  int unsigned atom_beats[NumCu][32];
  int unsigned atom_slots[NumCu][32];
  int write_acks[string];
  int unsigned ops_sent = 0;
  int unsigned ops_done = 0;
  int unsigned read_errors_injected = 0;
  int unsigned read_errors_sent = 0;
  int unsigned write_errors_sent = 0;
  int unsigned read_error_events = 0;
  int unsigned write_error_events = 0;
  int unsigned sys_atoms_sent = 0;
  int unsigned sys_atoms_done = 0;
  int unsigned wide_atoms_sent = 0;
  int unsigned wide_sys_atoms_sent = 0;
  int unsigned atom_buffer_waits = 0;
  int unsigned atom_parked = 0;
  int unsigned excl_reads = 0;
  int unsigned excl_writes = 0;
  int unsigned excl_failed = 0;

  function automatic string write_key(cu_id_t cu, ctx_t ctx, line_addr_t line);
    return $sformatf("%0d/%0d/%0h", cu, ctx, line);
  endfunction

  // ---------------------------------------------------------------------------
  // Request driver

  // Like the crossbar, a message starts only while its context is not stalled,
  // and its first beat claims a place
  logic message_open;
  assign message_open  = bench_in_message_q || !ctx_stall[req_flit.hdr.ctx];
  assign dut_req_valid = req_valid && message_open;

  // The driver reads readiness right after it changes the flit, before the
  // continuous assignments above have settled, so it works it out itself
  function automatic logic flit_taken_now();
    return dut_req_ready && (bench_in_message_q || !ctx_stall[req_flit.hdr.ctx]);
  endfunction
  assign req_claim = dut_req_valid && dut_req_ready && !bench_in_message_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bench_in_message_q <= 1'b0;
    end else if (dut_req_valid && dut_req_ready) begin
      bench_in_message_q <= !req_flit.hdr.last;
    end
  end

  req_flit_t flits[$];
  bit phase_bandwidth = 0;

  // The regulator refuses one ask in four, and everything in the bandwidth phase
  always @(posedge clk) begin
    reg_grant <= phase_bandwidth || $urandom_range(0, 3) != 0;
    for (int index = 0; index < NumCtx; index++)
    reg_open[index] <= phase_bandwidth || $urandom_range(0, 3) != 0;
    if (rst_n && reg_req_valid) begin
      reg_asks++;
      if (!reg_grant) reg_refusals++;
      check(reg_req.bytes == 8'(LineBytes), "a regulator ask is one line of bytes");
    end
  end
  bit driver_stop = 0;

  // Inputs change at the falling edge, where every registered ready is settled
  task automatic send_message(req_flit_t message[$]);
    foreach (message[i]) begin
      @(negedge clk);
      req_valid = 1'b1;
      req_flit  = message[i];
      while (!flit_taken_now()) @(negedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;
  endtask

  function automatic req_hdr_t base_hdr(req_kind_e kind, cu_id_t cu, ctx_t ctx, line_addr_t line);
    req_hdr_t hdr;
    hdr = '0;
    hdr.kind = kind;
    hdr.src = cu;
    hdr.ctx = ctx;
    hdr.line = line;
    hdr.scope = SCOPE_DEVICE;
    hdr.last = 1'b1;
    return hdr;
  endfunction


  // System releases: bytes each context wrote, and per release the bytes that
  // memory must hold when it is acknowledged
  typedef logic [CtxW+LineAddrW-1:0] rel_key_t;
  logic [LineBytes-1:0][CtxW-1:0] byte_writer[line_addr_t];
  line_mask_t byte_written[line_addr_t];
  bit rel_busy[NumCtx];
  line_mask_t rel_mask[rel_key_t];
  line_data_t rel_data[rel_key_t];
  int writes_of_ctx[NumCtx];
  int unsigned releases_sent = 0;
  int unsigned releases_acked = 0;
  int unsigned release_errors = 0;
  int unsigned release_bytes = 0;

  // A write by one context after another's release started is newer than the release
  function automatic void note_bytes(line_addr_t line, line_mask_t mask, bit host, ctx_t ctx);
    logic [LineBytes-1:0][CtxW-1:0] writers;
    line_mask_t written;
    writers = byte_writer.exists(line) ? byte_writer[line] : '0;
    written = byte_written.exists(line) ? byte_written[line] : '0;
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (mask[b]) writers[b] = ctx;
    end
    byte_writer[line]  = writers;
    byte_written[line] = host ? (written & ~mask) : (written | mask);
    for (int unsigned c = 0; c < NumCtx; c++) begin
      if (rel_busy[c] && rel_mask.exists({ctx_t'(c), line}) && (host || ctx_t'(c) != ctx)) begin
        rel_mask[{ctx_t'(c), line}] &= ~mask;
      end
    end
  endfunction

  // Build one random operation; returns 0 when nothing could be sent
  function automatic bit make_op(output req_flit_t message[$]);
    int unsigned kind_roll;
    line_addr_t line;
    cu_id_t cu;
    ctx_t ctx;
    int unsigned tries;
    message = {};
    kind_roll = $urandom_range(0, 99);
    cu = cu_id_t'($urandom_range(0, NumCu - 1));
    ctx = ctx_t'($urandom_range(0, 7));
    if (rel_busy[ctx] || ctx_stall[ctx]) return 0;
    line = pool_line($urandom_range(0, NumLines - 1));
    if (kind_roll < 50) begin
      // Read
      int id;
      req_flit_t flit;
      if (count_of(
              writes_out, line
          ) != 0 || count_of(
              atoms_out, line
          ) != 0 || (hinv_busy.exists(
              line
          ) && hinv_busy[line]))
        return 0;
      id = -1;
      for (int i = 0; i < 32; i++) if (!read_busy[cu][i]) id = i;
      if (id < 0) return 0;
      flit = '0;
      flit.hdr = base_hdr(REQ_READ, cu, ctx, line);
      flit.hdr.id = l1_id_t'(id);
      read_busy[cu][id] = 1;
      read_probed[cu][id] = '0;
      read_expect[cu][id] = model_line(line);
      read_line[cu][id] = line;
      reads_out[line] = count_of(reads_out, line) + 1;
      message.push_back(flit);
    end else if (kind_roll < 88) begin
      // Write of random words
      line_data_t data;
      line_mask_t mask;
      line_data_t model;
      req_flit_t flit;
      sector_mask_t busy_words;
      bit sys;
      if (count_of(reads_out, line) != 0 || (hinv_busy.exists(line) && hinv_busy[line])) return 0;
      // The slice orders only one context's writes, so writes of two contexts never overlap in time
      if (count_of(writes_out, line) != 0 && write_ctx[line] != ctx) return 0;
      // A system-scope write is alone on its line, so memory holds its words at the ack
      if (sys_busy.exists(line) && sys_busy[line]) return 0;
      sys = count_of(writes_out, line) == 0 && $urandom_range(0, 7) == 0;
      write_ctx[line] = ctx;
      // Words of an atomic in flight are left alone, the rest may be written
      busy_words = (count_of(atoms_out, line) != 0) ? atom_words[line] : '0;
      data = '0;
      mask = '0;
      for (int unsigned word = 0; word < LineWords; word++) begin
        data[word*32+:32] = $urandom();
        if ($urandom_range(0, 3) == 0 && !busy_words[word]) mask[word*4+:4] = '1;
      end
      if (mask == '0) return 0;
      model = model_line(line);
      for (int unsigned b = 0; b < LineBytes; b++) begin
        if (mask[b]) model[b*8+:8] = data[b*8+:8];
      end
      expected[line] = model;
      note_bytes(line, mask, 0, ctx);
      writes_of_ctx[ctx]++;
      for (int unsigned beat = 0; beat < 2; beat++) begin
        flit = '0;
        flit.hdr = base_hdr(REQ_WRITE, cu, ctx, line);
        flit.hdr.rel = $urandom_range(0, 7) == 0;
        if (sys) flit.hdr.scope = SCOPE_SYSTEM;
        flit.hdr.beat = ReqBeatW'(beat);
        flit.hdr.last = beat == 1;
        flit.data = data[beat*BeatBits+:BeatBits];
        flit.mask = mask[beat*BeatBytes+:BeatBytes];
        message.push_back(flit);
      end
      if (sys) begin
        sys_busy[line] = 1;
        sys_data[line] = data;
        sys_mask[line] = mask;
        sys_sent++;
      end
      writes_out[line] = count_of(writes_out, line) + 1;
      write_acks[write_key(cu, ctx, line)] = (write_acks.exists(write_key(cu, ctx, line)) ?
                                              write_acks[write_key(cu, ctx, line)] : 0) + 1;
    end else if (kind_roll < 97) begin
      // Atomic add or swap on 8-byte words
      int id;
      int unsigned beats;
      line_data_t model;
      req_flit_t flit;
      logic [NumLane-1:0][LaneDataW-1:0] olds;
      bit system;
      if (!line_idle(line)) return 0;
      id = -1;
      for (int i = 0; i < 32; i++) if (!atom_busy[cu][i]) id = i;
      if (id < 0) return 0;
      beats  = $urandom_range(1, 2);
      model  = model_line(line);
      olds   = '0;
      system = $urandom_range(0, 3) == 0;
      for (int unsigned beat = 0; beat < beats; beat++) begin
        flit = '0;
        flit.hdr = base_hdr(REQ_ATOMIC, cu, ctx, line);
        if (system) flit.hdr.scope = SCOPE_SYSTEM;
        flit.hdr.op   = OP_ATOMIC;
        flit.hdr.amo  = (beat == 0) ? AMO_ADD : AMO_SWAP;
        flit.hdr.size = SIZE_8B;
        flit.hdr.id   = l1_id_t'(id);
        flit.hdr.beat = ReqBeatW'(beat);
        flit.hdr.last = beat == beats - 1;
        for (int unsigned k = 0; k < AmoSlotsPerReqBeat; k++) begin
          int unsigned word;
          logic [63:0] value;
          word = 2 * $urandom_range(0, LineWords / 4 - 1);
          value = {$urandom(), $urandom()};
          flit.hdr.slot_valid[k] = 1'b1;
          flit.hdr.slot_word[k] = WordIdxW'(word);
          flit.data[128*k+:64] = value;
          flit.data[128*k+64+:64] = '0;
        end
        message.push_back(flit);
      end
      // All beats of one message share the operation of its first beat
      for (int unsigned beat = 0; beat < beats; beat++) begin
        message[beat].hdr.amo = AMO_ADD;
        for (int unsigned k = 0; k < AmoSlotsPerReqBeat; k++) begin
          int unsigned word;
          logic [63:0] old;
          word = int'(message[beat].hdr.slot_word[k]);
          old = model[word*32+:64];
          olds[beat*4+k] = old;
          model[word*32+:64] = old + message[beat].data[128*k+:64];
        end
      end
      expected[line] = model;
      begin
        line_mask_t atom_bytes;
        atom_bytes = '0;
        for (int unsigned beat = 0; beat < beats; beat++) begin
          for (int unsigned k = 0; k < AmoSlotsPerReqBeat; k++) begin
            atom_bytes[int'(message[beat].hdr.slot_word[k])*4+:8] = '1;
          end
        end
        note_bytes(line, atom_bytes, 0, ctx);
      end
      writes_of_ctx[ctx]++;
      atom_words[line] = 32'h0000_ffff;
      atom_busy[cu][id] = 1;
      atom_expect[cu][id] = olds;
      atom_line[cu][id] = line;
      atom_beats[cu][id] = (beats + 1) / 2;
      atom_slots[cu][id] = 4 * beats;
      atoms_out[line] = count_of(atoms_out, line) + 1;
      if (beats == 2) wide_atoms_sent++;
      if (beats == 2 && system) wide_sys_atoms_sent++;
      if (system) begin
        sys_atoms_out[line] = count_of(sys_atoms_out, line) + 1;
        sys_atoms_sent++;
      end
    end else begin
      return 0;
    end
    return 1;
  endfunction

  // A read or atomic that misses, then a write of the same CU and context to
  // the same words: the write arrives while the fill is out and must not be
  // seen by the earlier request
  task automatic order_check(int unsigned round);
    line_addr_t line;
    req_flit_t flit;
    req_flit_t write[$];
    line_data_t model;
    line_data_t data;
    line_mask_t mask;
    bit atomic;
    line   = pool_line(NumLines + round);
    atomic = round % 2 == 1;
    model  = model_line(line);
    flit   = '0;
    if (atomic) begin
      flit.hdr = base_hdr(REQ_ATOMIC, 1, 2, line);
      flit.hdr.op = OP_ATOMIC;
      flit.hdr.amo = AMO_ADD;
      flit.hdr.size = SIZE_8B;
      flit.hdr.id = 0;
      flit.hdr.slot_valid[0] = 1'b1;
      flit.hdr.slot_word[0] = '0;
      flit.data[63:0] = 64'd5;
      atom_busy[1][0] = 1;
      atom_expect[1][0] = '0;
      atom_expect[1][0][0] = model[63:0];
      atom_line[1][0] = line;
      atom_beats[1][0] = 1;
      atom_slots[1][0] = 1;
      atoms_out[line] = count_of(atoms_out, line) + 1;
      model[63:0] = model[63:0] + 64'd5;
    end else begin
      flit.hdr = base_hdr(REQ_READ, 1, 2, line);
      flit.hdr.id = 0;
      read_busy[1][0] = 1;
      read_probed[1][0] = '0;
      read_expect[1][0] = model;
      read_line[1][0] = line;
      reads_out[line] = count_of(reads_out, line) + 1;
    end
    if (atomic) writes_of_ctx[2]++;
    ops_sent++;
    data = {LineWords{$urandom()}};
    mask = '0;
    mask[15:0] = '1;
    for (int unsigned b = 0; b < 16; b++) model[b*8+:8] = data[b*8+:8];
    expected[line] = model;
    for (int unsigned beat = 0; beat < 2; beat++) begin
      req_flit_t beat_flit;
      beat_flit = '0;
      beat_flit.hdr = base_hdr(REQ_WRITE, 1, 2, line);
      beat_flit.hdr.beat = ReqBeatW'(beat);
      beat_flit.hdr.last = beat == 1;
      beat_flit.data = data[beat*BeatBits+:BeatBits];
      beat_flit.mask = mask[beat*BeatBytes+:BeatBytes];
      write.push_back(beat_flit);
    end
    writes_out[line] = count_of(writes_out, line) + 1;
    write_ctx[line] = 2;
    write_acks[write_key(1, 2, line)] = (write_acks.exists(write_key(1, 2, line)) ?
                                         write_acks[write_key(1, 2, line)] : 0) + 1;
    writes_of_ctx[2]++;
    ops_sent++;
    send_message('{flit});
    send_message(write);
    wait (ops_done == ops_sent);
  endtask

  // A system release of a context with no write in flight
  task automatic send_release();
    ctx_t ctx;
    req_flit_t flit;
    int unsigned busy;
    busy = 0;
    for (int unsigned c = 0; c < NumCtx; c++) busy += rel_busy[c];
    ctx = ctx_t'($urandom_range(0, 7));
    if (busy >= 3 || rel_busy[ctx] || writes_of_ctx[ctx] != 0 || ctx_stall[ctx]) return;
    for (int unsigned index = 0; index < NumLines; index++) begin
      line_addr_t line;
      line_mask_t mine;
      line = pool_line(index);
      mine = '0;
      if (byte_written.exists(line)) begin
        for (int unsigned b = 0; b < LineBytes; b++) begin
          mine[b] = byte_written[line][b] && byte_writer[line][b] == ctx;
        end
      end
      if (mine != '0) begin
        rel_mask[{ctx, line}] = mine;
        rel_data[{ctx, line}] = model_line(line);
      end
    end
    rel_busy[ctx] = 1;
    releases_sent++;
    flit = '0;
    flit.hdr = base_hdr(REQ_SYS_RELEASE, cu_id_t'($urandom_range(0, NumCu - 1)), ctx, '0);
    flit.hdr.scope = SCOPE_SYSTEM;
    flit.hdr.id = l1_id_t'($urandom_range(0, 31));
    send_message('{flit});
  endtask

  // Reserved release places. Lines of sets the pool does not use are read by
  // CUs 14 and 15, so that every write to them must probe those readers. With
  // probe acceptance held, 32 writes of context 8 take every general
  // acknowledgment place, then context 9 sends two release-flagged writes and
  // context 10 one. Context 9's second write must wait while context 10 takes
  // a reserved place. A plain write of context 11 then waits as well, and we
  // count how often the two waiting heads are tried.
  localparam int unsigned SpreadLines = 36;

  function automatic line_addr_t spread_line(int unsigned index);
    line_addr_t line;
    line = '0;
    line[2:0] = 3'(index);
    line[3+:L2SetW] = L2SetW'(75 + index);
    line[10+:8] = 8'h90;
    return on_slice0(line);
  endfunction

  function automatic void plan_write(line_addr_t line, ctx_t ctx, bit rel,
                                     output req_flit_t message[$]);
    line_data_t data;
    line_mask_t mask;
    line_data_t model;
    message = {};
    data = {LineWords{$urandom()}};
    mask = '0;
    mask[4*($urandom_range(0, LineWords-1))+:4] = '1;
    model = model_line(line);
    for (int unsigned b = 0; b < LineBytes; b++) begin
      if (mask[b]) model[b*8+:8] = data[b*8+:8];
    end
    expected[line] = model;
    note_bytes(line, mask, 0, ctx);
    writes_of_ctx[ctx]++;
    writes_out[line] = count_of(writes_out, line) + 1;
    write_ctx[line] = ctx;
    write_acks[write_key(0, ctx, line)] = (write_acks.exists(write_key(0, ctx, line)) ?
                                           write_acks[write_key(0, ctx, line)] : 0) + 1;
    ops_sent++;
    for (int unsigned beat = 0; beat < 2; beat++) begin
      req_flit_t flit;
      flit = '0;
      flit.hdr = base_hdr(REQ_WRITE, 0, ctx, line);
      flit.hdr.rel = rel;
      flit.hdr.beat = ReqBeatW'(beat);
      flit.hdr.last = beat == 1;
      flit.data = data[beat*BeatBits+:BeatBits];
      flit.mask = mask[beat*BeatBytes+:BeatBytes];
      message.push_back(flit);
    end
  endfunction

  int unsigned seen_release_wait = 0;
  int unsigned seen_release_pass = 0;
  bit release_waiting[NumCtx];

  // Tries of waiting input heads
  localparam int unsigned RetryWindow = 320;
  bit retry_window = 0;
  int unsigned retry_tries[NumCtx];
  int unsigned retry_waits[NumCtx];
  int unsigned retry_wakes = 0;

  always @(posedge clk) begin
    if (rst_n && retry_window) begin
      if (dut.s2_valid && dut.s2_op.src == tg_l2_pkg::SRC_INPUT) retry_tries[dut.s2_op.req.ctx]++;
      if (dut.u_in.done_i && !dut.u_in.done_park_i && dut.u_in.done_wait_i) begin
        retry_waits[dut.u_in.done_ctx_i]++;
      end
      if (dut.input_wake) retry_wakes++;
    end
  end

  task automatic release_place_check();
    req_flit_t message[$];
    longint unsigned deadline;
    int unsigned saved_error_rate;
    // A read error would leave its line without sharers, and the write to it
    // would then take no acknowledgment place, so no errors are injected here
    saved_error_rate = error_rate;
    error_rate = 0;
    for (int unsigned index = 0; index < SpreadLines; index++) begin
      req_flit_t flit;
      cu_id_t cu;
      l1_id_t id;
      line_addr_t line;
      line = spread_line(index);
      cu = cu_id_t'(NumCu - 1 - index % 2);
      id = l1_id_t'(index / 2);
      flit = '0;
      flit.hdr = base_hdr(REQ_READ, cu, 0, line);
      flit.hdr.id = id;
      read_busy[cu][id] = 1;
      read_probed[cu][id] = '0;
      read_expect[cu][id] = model_line(line);
      read_line[cu][id] = line;
      reads_out[line] = count_of(reads_out, line) + 1;
      ops_sent++;
      send_message('{flit});
    end
    wait (ops_done == ops_sent);

    probes_held = 1;
    for (int unsigned index = 0; index < L2TxnGeneral; index++) begin
      plan_write(spread_line(index), 8, 0, message);
      send_message(message);
    end
    deadline = cycle + 2000;
    while (dut.general_credit && cycle < deadline) @(posedge clk);
    check(!dut.general_credit, "writes with held probes take every general acknowledgment place");
    plan_write(spread_line(32), 9, 1, message);
    send_message(message);
    plan_write(spread_line(33), 9, 1, message);
    send_message(message);
    repeat (100) @(posedge clk);
    plan_write(spread_line(34), 10, 1, message);
    send_message(message);
    deadline = cycle + 2000;
    while (seen_release_pass == 0 && cycle < deadline) @(posedge clk);

    // Nothing in the slice frees while the probes are held, so a failed head
    // is tried again only when the 32-cycle timer wraps. Context 11's plain
    // write finds no general acknowledgment place and waits beside context 9.
    // The bound allows one try per wrap, the first try, one try in flight at
    // the start and one whose failure falls on the wrap itself.
    retry_window = 1;
    plan_write(spread_line(35), 11, 0, message);
    send_message(message);
    repeat (RetryWindow) @(posedge clk);
    retry_window = 0;
    $display(
        "waiting heads over %0d cycles: context 9 tried %0d times, context 11 %0d times (%0d waits), %0d slice events",
        RetryWindow, retry_tries[9], retry_tries[11], retry_waits[11], retry_wakes);
    check(retry_waits[9] > 0 && retry_waits[11] > 0,
          "heads of contexts 9 and 11 failed and waited");
    check(
        retry_tries[9] <= RetryWindow / 32 + 3 + retry_wakes
            && retry_tries[11] <= RetryWindow / 32 + 3 + retry_wakes,
        "a waiting head is tried again only after a slice event or a timer wrap");
    probes_held = 0;
    wait (ops_done == ops_sent);
    error_rate = saved_error_rate;
  endtask

  // Reserved write-back entries and their debt. Contexts 2, 10 and 14, all
  // of weight 3, store into two ways each of one set, so every store after
  // their first two evicts a line of their own, and contexts 10 and 14 keep
  // the general entries busy until context 2 has sent its 48 stores. Each
  // context is sent its next store whenever it is not stalled. Context 2
  // makes every third store release-flagged, and while the other two wait
  // at the write scheduler its victim takes a reserved entry. The writes
  // stay at memory for 400 to 600 cycles here, so that the general entries
  // fill up.
  int unsigned write_due_min = 50;
  int unsigned write_due_max = 300;

  function automatic line_addr_t debt_line(int unsigned owner, int unsigned index);
    line_addr_t line;
    line = '0;
    line[2:0] = 3'(index);
    line[3+:L2SetW] = L2SetW'(101);
    line[10+:8] = 8'(8'h60 + 8'(owner * 48) + 8'(index / 8));
    return on_slice0(line);
  endfunction

  task automatic reserved_charge_check();
    req_flit_t message[$];
    cfg_t saved_cfg;
    saved_cfg = cfg;
    cfg.ctx[2].way_mask = 16'h0300;
    cfg.ctx[10].way_mask = 16'h0c00;
    cfg.ctx[14].way_mask = 16'h3000;
    cfg.ctx[2].wb_quota = WbQuotaW'(12);
    write_due_min = 400;
    write_due_max = 600;
    begin
      ctx_t owners[3] = '{10, 14, 2};
      int unsigned next[3] = '{0, 0, 0};
      while (next[2] < 48) begin
        bit sent_one;
        sent_one = 0;
        for (int unsigned k = 0; k < 3; k++) begin
          if (next[k] < 384 && !ctx_stall[owners[k]]) begin
            plan_write(debt_line(k, next[k]), owners[k], k == 2 && next[k] % 3 == 2, message);
            send_message(message);
            next[k]++;
            sent_one = 1;
          end
        end
        if (!sent_one) @(posedge clk);
      end
    end
    wait (ops_done == ops_sent);
    write_due_min = 50;
    write_due_max = 300;
    cfg = saved_cfg;
  endtask

  // Misses into a set whose 16 ways all fetch. Context 0 locks every way of
  // a set with reads held at memory. Context 6, at a quota of one entry,
  // parks a read of that set behind a held read of another set, and context
  // 1 sends one more read of the set. Neither may take an entry while the
  // set is locked. Context 6's read is granted when its first read lands,
  // finds the set locked and goes back to its park place, and its next
  // grant is not charged.
  // Misses that waited for their set, and grants of the park not charged again
  int unsigned seen_set_wait = 0;
  int unsigned seen_park_set_wait = 0;
  int unsigned seen_free_retake = 0;

  function automatic line_addr_t locked_set_line(int unsigned index);
    line_addr_t line;
    line = '0;
    line[2:0] = 3'(index);
    line[3+:L2SetW] = L2SetW'(index < 20 ? 90 : 91);
    line[10+:8] = 8'(8'hA0 + index / 8);
    return on_slice0(line);
  endfunction

  task automatic send_read(cu_id_t cu, ctx_t ctx, int unsigned id, line_addr_t line);
    req_flit_t flit;
    flit = '0;
    flit.hdr = base_hdr(REQ_READ, cu, ctx, line);
    flit.hdr.id = l1_id_t'(id);
    read_busy[cu][id] = 1;
    read_probed[cu][id] = '0;
    read_expect[cu][id] = model_line(line);
    read_line[cu][id] = line;
    reads_out[line] = count_of(reads_out, line) + 1;
    ops_sent++;
    send_message('{flit});
  endtask

  task automatic locked_set_check();
    int unsigned input_waits, park_waits, free_retakes, most_entries;
    longint unsigned deadline;
    logic [L2SetW-1:0] set;
    set = l2_set_of(locked_set_line(0));
    input_waits = seen_set_wait;
    park_waits = seen_park_set_wait;
    free_retakes = seen_free_retake;
    for (int unsigned index = 0; index < 16; index++) read_held[locked_set_line(index)] = 1;
    read_held[locked_set_line(20)] = 1;

    // Context 6 fills its quota of one entry, then parks a read of the set
    send_read(1, 6, 0, locked_set_line(20));
    deadline = cycle + 2000;
    while (dut.u_mshr.used_q[6] == '0 && cycle < deadline) @(posedge clk);
    send_read(1, 6, 1, locked_set_line(16));
    while (!dut.park_busy[6] && cycle < deadline) @(posedge clk);
    check(dut.park_busy[6], "context 6 parked its second read at its quota");

    // Context 0 locks the set
    for (int unsigned index = 0; index < 16; index++) send_read(0, 0, index, locked_set_line(index));
    while (dut.u_tag.lock_q[set] != '1 && cycle < deadline) @(posedge clk);
    check(dut.u_tag.lock_q[set] == '1, "every way of the set fetches");

    // Another context's read of the set, then context 6's grant
    send_read(1, 1, 2, locked_set_line(17));
    repeat (50) @(posedge clk);
    read_held.delete(locked_set_line(20));
    most_entries = 0;
    while (seen_park_set_wait == park_waits && cycle < deadline) @(posedge clk);
    repeat (200) begin
      int unsigned used;
      used = 0;
      for (int unsigned e = 0; e < L2TxnGeneral; e++) begin
        if (dut.u_mshr.state_q[e] != tg_l2_pkg::TXN_FREE) used++;
      end
      if (used > most_entries) most_entries = used;
      @(posedge clk);
    end
    $display("locked set: %0d input waits, %0d park waits, at most %0d general entries in use",
             seen_set_wait - input_waits, seen_park_set_wait - park_waits, most_entries);
    check(seen_set_wait > input_waits && seen_park_set_wait > park_waits,
          "misses to the locked set waited at the input and in the park");
    check(most_entries == 16, "the misses that wait for the locked set hold no transaction entry");

    read_held.delete();
    wait (ops_done == ops_sent);
    check(seen_free_retake > free_retakes, "the parked read's next grant was not charged");
  endtask

  // Host invalidations: the line is left alone until the acknowledgment
  hinv_id_t hinv_next_id = 0;
  line_addr_t hinv_line_of[hinv_id_t];
  int unsigned hinv_out = 0;

  task automatic send_hinv(line_addr_t line);
    hinv_busy[line] = 1;
    hinv_line_of[hinv_next_id] = line;
    hinv_out++;
    @(negedge clk);
    hinv_valid = 1'b1;
    hinv.line = line;
    hinv.id = hinv_next_id;
    while (!hinv_ready) @(negedge clk);
    @(negedge clk);
    hinv_valid = 1'b0;
    hinv_next_id++;
  endtask

  // ---------------------------------------------------------------------------
  // Response checker

  rsp_flit_t read_beat0[NumCu][32];
  int unsigned rsp_beats = 0;

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      rsp_flit_t flit;
      flit = rsp_flit;
      rsp_beats++;
      unique case (flit.hdr.kind)
        RSP_READ_DATA: begin
          check(read_busy[flit.hdr.dst][flit.hdr.id], $sformatf(
                "read data without a read cu%0d id%0d", flit.hdr.dst, flit.hdr.id));
          if (flit.hdr.beat == 0) begin
            read_beat0[flit.hdr.dst][flit.hdr.id] = flit;
            check(!flit.hdr.last, "read beat 0 is not last");
          end else begin
            line_addr_t line;
            line_data_t got;
            line = read_line[flit.hdr.dst][flit.hdr.id];
            got  = {flit.data, read_beat0[flit.hdr.dst][flit.hdr.id].data};
            check(flit.hdr.last && flit.hdr.line == line, "read beat 1 header");
            if (!flit.hdr.err) begin
              check(got == read_expect[flit.hdr.dst][flit.hdr.id], $sformatf(
                    "read data line %0h cu%0d id%0d got %h exp %h",
                    line,
                    flit.hdr.dst,
                    flit.hdr.id,
                    got[127:0],
                    read_expect[flit.hdr.dst][flit.hdr.id][127:0]
                    ));
              // A probe that met the read in flight keeps the L1 from installing it
              if (!read_probed[flit.hdr.dst][flit.hdr.id][group_of(flit.hdr.dst)]) begin
                readers[line] = (readers.exists(line) ? readers[line] : '0) |
                    group_mask_t'(1 << group_of(flit.hdr.dst));
              end
            end
            read_busy[flit.hdr.dst][flit.hdr.id] = 0;
            reads_out[line]--;
            ops_done++;
          end
        end
        RSP_WRITE_ACK: begin
          string key;
          key = write_key(flit.hdr.dst, flit.hdr.ctx, flit.hdr.line);
          check(write_acks.exists(key) && write_acks[key] > 0, $sformatf(
                "unexpected write ack %s", key));
          if (write_acks.exists(key)) write_acks[key]--;
          check(!readers.exists(flit.hdr.line) || readers[flit.hdr.line] == '0, $sformatf(
                "write ack of line %0h before its readers were probed", flit.hdr.line));
          check(flit.hdr.last, "write ack is one beat");
          if (sys_busy.exists(flit.hdr.line) && sys_busy[flit.hdr.line]) begin
            line_data_t got;
            got = memory_line(flit.hdr.line);
            for (int unsigned b = 0; b < LineBytes; b++) begin
              if (sys_mask[flit.hdr.line][b]) begin
                check(got[b*8+:8] == sys_data[flit.hdr.line][b*8+:8], $sformatf(
                      "memory byte %0d of line %0h at a system-scope write ack", b, flit.hdr.line));
              end
            end
            sys_busy[flit.hdr.line] = 0;
            sys_acked++;
          end
          writes_out[flit.hdr.line]--;
          writes_of_ctx[flit.hdr.ctx]--;
          ops_done++;
        end
        RSP_ATOMIC_RESULT: begin
          cu_id_t cu;
          l1_id_t id;
          cu = flit.hdr.dst;
          id = flit.hdr.id;
          check(atom_busy[cu][id], "atomic result without an atomic");
          check(!flit.hdr.err, "atomic result error");
          for (int unsigned k = 0; k < AmoSlotsPerRspBeat; k++) begin
            int unsigned slot;
            slot = 8 * flit.hdr.beat + k;
            if (slot < atom_slots[cu][id]) begin
              check(flit.data[k*64+:64] == atom_expect[cu][id][slot], $sformatf(
                    "atomic old value slot %0d line %0h got %h exp %h",
                    slot,
                    atom_line[cu][id],
                    flit.data[k*64+:64],
                    atom_expect[cu][id][slot]
                    ));
            end
          end
          if (flit.hdr.last) begin
            check(int'(flit.hdr.beat) + 1 == atom_beats[cu][id], "atomic result beat count");
            check(!readers.exists(atom_line[cu][id]) || readers[atom_line[cu][id]] == '0,
                  "atomic result before the line's readers were probed");
            atom_busy[cu][id] = 0;
            atoms_out[atom_line[cu][id]]--;
            if (count_of(sys_atoms_out, atom_line[cu][id]) != 0) begin
              check(!(line_read_out.exists(atom_line[cu][id]
                    ) && line_read_out[atom_line[cu][id]]) && !excl_armed.exists(atom_line[cu][id]),
                    "system atomic answered before its exclusive pair ended");
              sys_atoms_out[atom_line[cu][id]]--;
              sys_atoms_done++;
            end
            writes_of_ctx[flit.hdr.ctx]--;
            ops_done++;
          end
        end
        RSP_SYS_RELEASE_ACK: begin
          ctx_t ctx;
          ctx = flit.hdr.ctx;
          check(rel_busy[ctx], $sformatf("system release ack of ctx %0d without a release", ctx));
          check(flit.hdr.last, "system release ack is one beat");
          if (flit.hdr.err) release_errors++;
          for (int unsigned index = 0; index < NumLines; index++) begin
            line_addr_t line;
            line = pool_line(index);
            if (rel_mask.exists({ctx, line})) begin
              line_data_t got;
              got = memory_line(line);
              for (int unsigned b = 0; b < LineBytes; b++) begin
                if (rel_mask[{ctx, line}][b]) begin
                  release_bytes++;
                  check(got[b*8+:8] == rel_data[{ctx, line}][b*8+:8], $sformatf(
                        "memory byte %0d of line %0h at the system release ack of ctx %0d",
                        b,
                        line,
                        ctx
                        ));
                end
              end
              rel_mask.delete({ctx, line});
              rel_data.delete({ctx, line});
            end
          end
          rel_busy[ctx] = 0;
          releases_acked++;
        end
        default: check(0, "unknown response kind");
      endcase
    end
  end

  // Every group that read a line before a write to it was sent must be probed
  // before that write is acknowledged; probes seen clear the readers.
  always @(posedge clk) begin
    if (rst_n && probe_valid && probe_ready) begin
      if (readers.exists(probe.line)) readers[probe.line] &= ~probe.groups;
      for (int unsigned cu = 0; cu < NumCu; cu++) begin
        for (int unsigned id = 0; id < 32; id++) begin
          if (read_busy[cu][id] && read_line[cu][id] == probe.line) begin
            read_probed[cu][id] |= probe.groups;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Probe acceptance

  probe_id_t probe_queue[$];
  longint unsigned probe_delay[$];
  bit probes_held = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_done  <= 1'b0;
      probe_ready <= 1'b0;
      probe_queue.delete();
      probe_delay.delete();
    end else begin
      probe_done <= 1'b0;
      if (probe_valid && probe_ready) begin
        probe_queue.push_back(probe.id);
        probe_delay.push_back(cycle + longint'($urandom_range(1, 12)));
      end
      if (probe_queue.size() != 0 && probe_delay[0] <= cycle) begin
        probe_done <= 1'b1;
        probe_done_id <= probe_queue.pop_front();
        void'(probe_delay.pop_front());
      end
      probe_ready <= !probes_held && ((backpressure == 0) || $urandom_range(0, 3) > 2 * slow);
    end
  end

  // ---------------------------------------------------------------------------
  // Memory

  typedef struct {
    line_addr_t line;
    txn_id_t txn;
    longint unsigned due;
    int unsigned beat;
    bit error;
    bit excl;
  } mem_read_t;

  typedef struct {
    line_addr_t line;
    mem_tag_t tag;
    longint unsigned due;
    line_data_t data;
    logic [LineBytes-1:0] strb;
    bit excl;
  } mem_write_t;

  mem_read_t reads[$];
  mem_write_t writes[$];
  mem_write_t write_build;
  bit line_read_out[line_addr_t];
  bit line_write_out[line_addr_t];
  int unsigned error_rate = 4;

  // Exclusive monitor: armed by an exclusive read of the line, cleared by any
  // write to it; an armed exclusive write still fails one time in four
  bit excl_armed[line_addr_t];

  // Reads of these lines stay at memory until they are taken out again
  bit read_held[line_addr_t];

  always @(posedge clk) begin
    if (!rst_n) begin
      // The memory is reset with the slice: bursts in flight are dropped
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
      mem_rd_ready <= 1'b0;
      mem_wr_ready <= 1'b0;
      reads.delete();
      writes.delete();
      line_read_out.delete();
      line_write_out.delete();
      excl_armed.delete();
    end else begin
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
      if (mem_rd_valid && mem_rd_ready) begin
        mem_read_t read;
        check(!(line_write_out.exists(mem_rd.line) && line_write_out[mem_rd.line]), $sformatf(
              "read of line %0h with a write outstanding", mem_rd.line));
        read.line = mem_rd.line;
        read.txn = mem_rd.txn;
        read.due = cycle + longint'(phase_bandwidth ? 4 : $urandom_range(20, 200));
        read.beat = 0;
        read.error = ($urandom_range(0, 999) < error_rate) && count_of(atoms_out, mem_rd.line) == 0;
        read.excl = mem_rd.excl;
        if (mem_rd.excl) begin
          excl_reads++;
          check(count_of(sys_atoms_out, mem_rd.line) != 0,
                "exclusive read without a system atomic");
          check(mem_rd.txn >= txn_id_t'(48), "exclusive read on a transaction entry's number");
        end
        if (read.error) read_errors_injected++;
        line_read_out[mem_rd.line] = 1;
        reads.push_back(read);
      end
      if (mem_wr_valid && mem_wr_ready) begin
        if (mem_wr.beat == 0) begin
          check(!(line_read_out.exists(mem_wr.line) && line_read_out[mem_wr.line]), $sformatf(
                "write of line %0h with a read outstanding", mem_wr.line));
          check(!(line_write_out.exists(mem_wr.line) && line_write_out[mem_wr.line]), $sformatf(
                "two writes of line %0h", mem_wr.line));
          write_build.line = mem_wr.line;
          write_build.tag  = mem_wr.tag;
          write_build.strb = '0;
          write_build.excl = mem_wr.excl;
          if (mem_wr.excl) begin
            excl_writes++;
            check(excl_armed.exists(mem_wr.line), $sformatf(
                  "exclusive write of line %0h without an EXOKAY exclusive read", mem_wr.line));
          end
          line_write_out[mem_wr.line] = 1;
        end
        write_build.data[mem_wr.beat*AxiDataW+:AxiDataW] = mem_wr.data;
        write_build.strb[mem_wr.beat*AxiStrbW+:AxiStrbW] = mem_wr.strb;
        if (mem_wr.last) begin
          write_build.due = cycle + longint'($urandom_range(write_due_min, write_due_max));
          writes.push_back(write_build);
        end
      end
      // One read beat per cycle from any read that is due, beats of a read in order
      begin
        int pick;
        pick = -1;
        foreach (reads[i])
        if (pick < 0 && reads[i].due <= cycle && !read_held.exists(reads[i].line)
            && $urandom_range(0, 1) == 0)
          pick = i;
        if (pick < 0)
          foreach (reads[i])
          if (pick < 0 && reads[i].due <= cycle && !read_held.exists(reads[i].line)) pick = i;
        if (pick >= 0) begin
          line_data_t data;
          data = memory_line(reads[pick].line);
          mem_rd_rsp_valid <= 1'b1;
          mem_rd_rsp.txn <= reads[pick].txn;
          mem_rd_rsp.beat <= 2'(reads[pick].beat);
          mem_rd_rsp.last <= reads[pick].beat == 3;
          mem_rd_rsp.data <= data[reads[pick].beat*AxiDataW+:AxiDataW];
          mem_rd_rsp.resp  <= (reads[pick].error && reads[pick].beat == 1) ? AXI_SLVERR :
              reads[pick].excl ? AXI_EXOKAY : AXI_OKAY;
          if (reads[pick].beat == 3 && reads[pick].excl) excl_armed[reads[pick].line] = 1;
          if (reads[pick].beat == 3) begin
            if (reads[pick].error) read_errors_sent++;
            line_read_out[reads[pick].line] = 0;
            reads.delete(pick);
          end else begin
            reads[pick].beat++;
          end
        end
      end
      // Writes complete in any order
      begin
        int pick;
        pick = -1;
        foreach (writes[i]) if (pick < 0 && writes[i].due <= cycle) pick = i;
        if (pick >= 0) begin
          line_data_t data;
          bit fail;
          fail = writes[pick].excl && $urandom_range(0, 3) == 0;
          data = memory_line(writes[pick].line);
          for (int unsigned b = 0; b < LineBytes; b++) begin
            if (writes[pick].strb[b] && !fail) data[b*8+:8] = writes[pick].data[b*8+:8];
          end
          memory[writes[pick].line] = data;
          line_write_out[writes[pick].line] = 0;
          excl_armed.delete(writes[pick].line);
          mem_wr_rsp_valid <= 1'b1;
          mem_wr_rsp.tag   <= writes[pick].tag;
          if (writes[pick].excl) begin
            mem_wr_rsp.resp <= fail ? AXI_OKAY : AXI_EXOKAY;
            if (fail) excl_failed++;
          end else if ($urandom_range(
                  0, 999
              ) < error_rate && count_of(
                  sys_atoms_out, writes[pick].line
              ) == 0) begin
            // A slave may store the data and still answer SLVERR
            mem_wr_rsp.resp <= AXI_SLVERR;
            write_errors_sent++;
          end else begin
            mem_wr_rsp.resp <= AXI_OKAY;
          end
          writes.delete(pick);
        end
      end
      mem_rd_ready <= (backpressure == 0) || $urandom_range(0, 3) != 0;
      mem_wr_ready <= (backpressure == 0) || $urandom_range(0, 3) != 0;
    end
  end

  // Host invalidation acknowledgments: the line in memory must hold every byte written
  always @(posedge clk) begin
    if (!rst_n) begin
      hinv_ack_ready <= 1'b0;
    end else begin
      if (hinv_ack_valid && hinv_ack_ready) begin
        line_addr_t line;
        check(hinv_line_of.exists(hinv_ack_id), "host invalidation ack with an unknown id");
        line = hinv_line_of[hinv_ack_id];
        check(memory_line(line) == model_line(line), $sformatf(
              "memory after host invalidation of line %0h", line));
        // The host then writes some words of the line behind the caches
        if (!driver_stop) begin
          line_data_t data;
          data = memory_line(line);
          for (int unsigned word = 0; word < LineWords; word += 5) data[word*32+:32] = $urandom();
          memory[line]   = data;
          expected[line] = data;
          begin
            line_mask_t host_bytes;
            host_bytes = '0;
            for (int unsigned word = 0; word < LineWords; word += 5) host_bytes[word*4+:4] = '1;
            note_bytes(line, host_bytes, 1, '0);
          end
        end
        hinv_busy[line] = 0;
        hinv_line_of.delete(hinv_ack_id);
        hinv_out--;
      end
      hinv_ack_ready <= $urandom_range(0, 3) != 0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_ready <= 1'b0;
    end else begin
      rsp_ready <= (backpressure == 0) || $urandom_range(0, 4) > 3 * slow;
    end
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > longint'(Watchdog)) begin
      $display("watchdog: %0d ops sent, %0d done", ops_sent, ops_done);
      check(0, "watchdog");
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1);
    end
    if (rst_n && err_evt.valid) begin
      if (err_evt.kind == ERR_AXI_READ) read_error_events++;
      else if (err_evt.kind == ERR_AXI_WRITE) write_error_events++;
      else check(0, "unexpected error event kind");
    end
  end

  // ---------------------------------------------------------------------------
  // Cases the random phase must reach, counted from the slice's own events

  int unsigned seen_park = 0;
  int unsigned seen_wait = 0;
  int unsigned seen_replay = 0;
  int unsigned seen_rerun = 0;
  int unsigned seen_second_wb = 0;
  int unsigned seen_stall = 0;
  int unsigned seen_victim_wb = 0;
  int unsigned seen_back_inval = 0;
  int unsigned seen_reinstall = 0;
  int unsigned seen_divert = 0;
  int unsigned seen_wb_wait = 0;
  int unsigned seen_wb_grant = 0;
  int unsigned seen_step_wait = 0;
  int unsigned seen_step_grant = 0;
  int unsigned seen_step_kept_use = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.park_put) seen_park++;
      if (dut.alloc_valid && dut.alloc_state == 4'd1) seen_wait++;
      if (dut.input_rewind) seen_replay++;
      if (dut.s2_valid && dut.s2_op.kind == 3'd4 && dut.run_atom) seen_rerun++;
      if (dut.u_mshr.u_wb.wb_check_any && dut.u_mshr.u_wb.wb_pred_any) seen_second_wb++;
      if (ctx_stall != '0) seen_stall++;
      if (dut.wb_alloc && dut.s2_op.kind != 3'd5) seen_victim_wb++;
      if (dut.s2_valid && dut.ack_now && dut.s2_op.kind != 3'd5) seen_back_inval++;
      if (dut.wb_read) seen_reinstall++;
      if (dut.s2_valid && dut.s2_op.kind == 3'd2 && !dut.s2_op.has_txn && !dut.atom_free
          && dut.s2_op.src == 3'd0 && dut.input_wait)
        atom_buffer_waits++;
      if (dut.park_put && dut.s2_op.kind == 3'd2) atom_parked++;
      if (dut.wb_wait) seen_wb_wait++;
      if (dut.u_in.done_i && dut.u_in.done_set_wait_i) seen_set_wait++;
      if (dut.u_mshr.u_park.park_retry_i && dut.u_mshr.u_park.park_set_wait_i) seen_park_set_wait++;
      if (dut.u_mshr.u_park.park_accept && dut.u_mshr.u_park.retried_q[dut.u_mshr.u_park.park_idx])
        seen_free_retake++;
      if (dut.u_mshr.u_wb.sched_accept) seen_wb_grant++;
      if (dut.step_wb_wait) seen_step_wait++;
      if (dut.u_mshr.u_wb.sched_accept && dut.u_mshr.u_wb.sched_step) seen_step_grant++;
      if (dut.wb_alloc && dut.s2_op.kind == 3'd7 && dut.u_mshr.u_wb.step_kept_release)
        seen_step_kept_use++;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (dut.ctx_held[c] && dut.u_in.head_q[c] != dut.u_in.tail_q[c]) seen_divert++;
      end
    end
  end

  // A release-flagged write of a context that holds a reserved place fails
  // while every general place is taken, and another context takes a reserved
  // place while it waits
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (release_waiting[c]) release_waiting[c] = 0;
    end else begin
      if (dut.s2_valid && dut.s2_op.kind == tg_l2_pkg::OPK_WRITE && dut.req.rel && dut.input_wait
          && !dut.general_credit && dut.u_ack.release_held_q[dut.ctx]) begin
        seen_release_wait++;
        release_waiting[dut.ctx] = 1;
      end
      if (dut.u_ack.release_take) begin
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (ctx_t'(c) != dut.ctx && release_waiting[c] && dut.u_ack.release_held_q[c]) begin
            seen_release_pass++;
          end
        end
        release_waiting[dut.ctx] = 0;
      end
    end
  end

  // A release-flagged store's victim that takes a reserved write-back entry
  // is charged to its dirty owner's virtual time in the write scheduler. We
  // sum the cost of those charges per context since its time was last pulled
  // up, and count the grants that the scheduler gave another context while
  // this one waited, had the same time for the whole pick and would have
  // won without them.
  localparam int unsigned VtBits = 25;
  typedef logic [VtBits-1:0] vt_t;

  int unsigned seen_reserved_charge = 0;
  int unsigned seen_debt_wait = 0;
  vt_t debt_cost[NumCtx];
  logic [2:0] debt_eligible[NumCtx];
  vt_t debt_vt1[NumCtx], debt_vt2[NumCtx];

  function automatic vt_t quantum_of(int unsigned weight);
    int unsigned divisor;
    divisor = (weight == 0) ? 1 : weight;
    return vt_t'(4 * ((8192 + divisor / 2) / divisor));
  endfunction

  function automatic logic vt_before(vt_t left, vt_t right);
    vt_t diff;
    diff = left - right;
    return diff[VtBits-1];
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (debt_cost[c]) begin
        debt_cost[c] = '0;
        debt_eligible[c] = '0;
      end
    end else begin
      logic [NumCtx-1:0] eligible;
      vt_t [NumCtx-1:0] vt;
      eligible = dut.u_mshr.u_wb.sched_eligible;
      vt = dut.u_mshr.u_wb.u_write_sched.vt_q;
      if (dut.u_mshr.u_wb.sched_accept) begin
        int unsigned winner;
        winner = int'(dut.u_mshr.u_wb.sched_ctx);
        for (int unsigned c = 0; c < NumCtx; c++) begin
          if (c != winner && debt_eligible[c] == '1 && debt_vt1[c] == vt[c] && debt_vt2[c] == vt[c]
              && debt_cost[c] != '0 && vt_before(vt[winner], vt[c])
              && vt_before(vt[c] - debt_cost[c], vt[winner])) begin
            seen_debt_wait++;
          end
        end
      end
      for (int unsigned c = 0; c < NumCtx; c++) begin
        // A pull-up of an idle context wipes out its lead
        if (!eligible[c] && dut.u_mshr.u_wb.u_write_sched.vt_d[c] != vt[c]
            && !dut.u_mshr.u_wb.u_write_sched.charged[c]) begin
          debt_cost[c] = '0;
        end
        debt_eligible[c] = {debt_eligible[c][1:0], eligible[c]};
        debt_vt2[c] = debt_vt1[c];
        debt_vt1[c] = vt[c];
      end
      if (dut.s2_valid && dut.wb_alloc && dut.wb_rel_store) begin
        check(dut.u_mshr.u_wb.u_write_sched.charge_valid_i
              && dut.u_mshr.u_wb.u_write_sched.charge_ctx_i == dut.wb_owner,
              "a reserved write-back entry is charged to its dirty owner");
        check(!dut.wb_charged, "a reserved write-back entry does not ask the regulator");
        if (!dut.u_mshr.u_wb.u_write_sched.ahead_q[dut.wb_owner]) begin
          debt_cost[dut.wb_owner] += quantum_of(int'(cfg.ctx[dut.wb_owner].weight));
          seen_reserved_charge++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wake-ups of same-line waits
  //
  // An entry that waits on its line may go back to the pipeline only after a
  // line event of its set: an unlock in S2, a write response for a write-back
  // entry, or a host invalidation acknowledgment. We keep our own copy of the
  // waiting entries from the table's allocation and update inputs, mark them
  // woken on each event, and fail an entry that issues while still waiting.

  localparam int unsigned WakeSlots = L2TxnGeneral + L2TxnReserved / 2;
  localparam int unsigned WbTags = 16;

  typedef enum logic [1:0] {
    WAKE_IDLE,
    WAKE_WAITING,
    WAKE_WOKEN
  } wake_state_e;

  wake_state_e wake_state[WakeSlots] = '{default: WAKE_IDLE};
  logic [L2SetW-1:0] wake_set[WakeSlots];
  line_addr_t wake_hinv_line[hinv_id_t];
  line_addr_t wb_tag_line[WbTags];
  int unsigned line_events = 0;
  int unsigned wakes_expected = 0;
  int unsigned wakes_issued = 0;
  int unsigned wakes_spurious = 0;
  int unsigned wakes_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < WakeSlots; e++) begin
        if (wake_state[e] == WAKE_WOKEN) wakes_reset++;
        wake_state[e] = WAKE_IDLE;
      end
      wake_hinv_line.delete();
    end else begin
      logic [L2SetW-1:0] event_sets[$];
      event_sets.delete();

      if (hinv_valid && hinv_ready) wake_hinv_line[hinv.id] = hinv.line;

      // An issue of an entry that no event has woken
      if (dut.u_mshr.issue_valid_o && dut.u_mshr.issue_take_i) begin
        int unsigned e;
        e = int'(dut.u_mshr.issue_op_o.txn);
        if (wake_state[e] == WAKE_WAITING) begin
          wakes_spurious++;
          check(0, $sformatf(
                "entry %0d waiting on set %0d issued without a line event", e, wake_set[e]));
        end
        if (wake_state[e] == WAKE_WOKEN) wakes_issued++;
        wake_state[e] = WAKE_IDLE;
      end

      // Entries put to wait, or moved on, by the pipeline in S2
      if (dut.u_mshr.alloc_valid_i) begin
        int unsigned e;
        e = int'(dut.u_mshr.alloc_idx_o);
        wake_state[e] = dut.u_mshr.alloc_state_i == tg_l2_pkg::TXN_WAIT ? WAKE_WAITING : WAKE_IDLE;
        wake_set[e] = l2_set_of(dut.u_mshr.alloc_req_i.line);
      end
      if (dut.u_mshr.upd_valid_i) begin
        int unsigned e;
        e = int'(dut.u_mshr.upd_idx_i);
        wake_state[e] = dut.u_mshr.upd_state_i == tg_l2_pkg::TXN_WAIT ? WAKE_WAITING : WAKE_IDLE;
        wake_set[e] = l2_set_of(dut.req.line);
      end

      // Line events of this cycle
      if (dut.u_mshr.event_valid_i) event_sets.push_back(dut.u_mshr.event_set_i);
      if (mem_wr_rsp_valid && mem_wr_rsp.tag < mem_tag_t'(WbTags)) begin
        event_sets.push_back(l2_set_of(wb_tag_line[mem_wr_rsp.tag]));
      end
      if (hinv_ack_valid && hinv_ack_ready) begin
        check(wake_hinv_line.exists(hinv_ack_id), "host invalidation ack of a known id");
        event_sets.push_back(l2_set_of(wake_hinv_line[hinv_ack_id]));
      end
      foreach (event_sets[i]) begin
        line_events++;
        for (int unsigned e = 0; e < WakeSlots; e++) begin
          if (wake_state[e] == WAKE_WAITING && wake_set[e] == event_sets[i]) begin
            wake_state[e] = WAKE_WOKEN;
            wakes_expected++;
          end
        end
      end

      // Lines of the write-backs as they leave, by tag
      if (mem_wr_valid && mem_wr_ready && mem_wr.beat == 0 && mem_wr.tag < mem_tag_t'(WbTags)) begin
        wb_tag_line[mem_wr.tag] = mem_wr.line;
      end
    end
  end

  // A reset abandons everything in flight: the slice's lines are lost, so the
  // model falls back to what memory holds.
  int unsigned seen_resets = 0;

  task automatic forget_traffic();
    reads_out.delete();
    writes_out.delete();
    atoms_out.delete();
    sys_atoms_out.delete();
    hinv_busy.delete();
    readers.delete();
    write_acks.delete();
    hinv_line_of.delete();
    hinv_out = 0;
    rel_mask.delete();
    rel_data.delete();
    sys_busy.delete();
    byte_writer.delete();
    byte_written.delete();
    for (int unsigned c = 0; c < NumCtx; c++) begin
      rel_busy[c] = 0;
      writes_of_ctx[c] = 0;
    end
    for (int unsigned cu = 0; cu < NumCu; cu++) begin
      for (int unsigned id = 0; id < 32; id++) begin
        read_busy[cu][id] = 0;
        atom_busy[cu][id] = 0;
      end
    end
    for (int unsigned index = 0; index < NumLines; index++) begin
      expected[pool_line(index)] = memory_line(pool_line(index));
    end
    ops_sent = 0;
    ops_done = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    read_error_events = 0;
    write_error_events = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence

  initial begin
    req_flit_t message[$];
    int unsigned sent;
    longint unsigned start_cycle;
    int unsigned start_beats;
    int unsigned seed;
    seed = 32'h12c0ffee;
    void'($value$plusargs("seed=%d", seed));
    $display("tb_l2: %0d CUs, %0d slices, seed %0d", NumCu, NumSlice, seed);
    slow = $test$plusargs("slow");
    void'($urandom(seed));
    req_valid = 1'b0;
    req_flit = '0;
    hinv_valid = 1'b0;
    hinv = '0;
    cfg = '0;
    for (int c = 0; c < NumCtx; c++) begin
      cfg.ctx[c].way_mask = '1;
      cfg.ctx[c].quota = 6'd32;
      cfg.ctx[c].wb_quota = WbQuotaW'(12);
      cfg.ctx[c].weight = WeightW'(1 + c % 4);
    end
    // Small quotas and way masks make contexts park and wait for victims
    cfg.ctx[5].quota = 6'd2;
    cfg.ctx[6].quota = 6'd1;
    cfg.ctx[2].wb_quota = WbQuotaW'(1);
    cfg.ctx[3].wb_quota = WbQuotaW'(2);
    cfg.ctx[7].way_mask = 16'h0003;
    cfg.ctx[4].way_mask = 16'h00f0;
    // Enough retries that a failed pair practically never runs out
    cfg.retry_limit = RetryW'(15);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Random traffic
    sent = 0;
    while (sent < NumOps) begin
      if ($urandom_range(0, 60) == 0 && hinv_out < 6) begin
        line_addr_t line;
        line = pool_line($urandom_range(0, NumLines - 1));
        if (line_idle(line)) send_hinv(line);
      end
      if ($urandom_range(0, 40) == 0) send_release();
      if (make_op(message)) begin
        send_message(message);
        sent++;
        ops_sent++;
      end else begin
        @(posedge clk);
      end
    end
    wait (ops_done == ops_sent && hinv_out == 0 && releases_acked == releases_sent);
    $display("system releases %0d, %0d with errors, %0d bytes checked in memory", releases_acked,
             release_errors, release_bytes);
    check(releases_acked > 20 && release_bytes > 0, "system releases acknowledged and checked");
    $display("system-scope writes %0d acknowledged", sys_acked);
    check(sys_acked > 20, "system-scope writes acknowledged and checked");
    $display("system atomics %0d of %0d, exclusive reads %0d, writes %0d, %0d failed and retried",
             sys_atoms_done, sys_atoms_sent, excl_reads, excl_writes, excl_failed);
    check(sys_atoms_done == sys_atoms_sent && sys_atoms_done > 40, "system atomics answered");
    check(excl_reads == excl_writes && excl_writes == sys_atoms_done + excl_failed,
          "one exclusive pair per system atomic and per failed attempt");
    check(excl_failed > 5, "failed exclusive writes retried");
    $display("atomic messages of two beats %0d, %0d of them at system scope", wide_atoms_sent,
             wide_sys_atoms_sent);
    check(wide_atoms_sent > 20 && wide_sys_atoms_sent > 5, "atomic messages of two beats");
    $display("atomic tries that found no staging buffer %0d, atomics parked without one %0d",
             atom_buffer_waits, atom_parked);
    check(atom_buffer_waits > 0, "atomics wait in their places for a staging buffer");

    // Reset in mid-traffic, then a read in the first cycle out of reset
    for (int unsigned round = 0; round < 2; round++) begin
      sent = 0;
      while (sent < 300) begin
        if (make_op(message)) begin
          send_message(message);
          sent++;
        end else begin
          @(posedge clk);
        end
      end
      repeat ($urandom_range(0, 40)) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      forget_traffic();
      rst_n = 1'b1;
      begin
        req_flit_t flit;
        flit = '0;
        flit.hdr = base_hdr(REQ_READ, 1, 1, pool_line(round));
        flit.hdr.id = 0;
        read_busy[1][0] = 1;
        read_probed[1][0] = '0;
        read_expect[1][0] = model_line(pool_line(round));
        read_line[1][0] = pool_line(round);
        reads_out[pool_line(round)] = 1;
        ops_sent++;
        req_valid = 1'b1;
        req_flit  = flit;
        check(!flit_taken_now(), "no request is taken in the first cycle out of reset");
        @(negedge clk);
        while (!flit_taken_now()) @(negedge clk);
        @(negedge clk);
        req_valid = 1'b0;
      end
      // The second round runs with the response and probe channels mostly stalled
      if (round == 1) slow = 1;
      sent = 0;
      while (sent < 500) begin
        if (make_op(message)) begin
          send_message(message);
          sent++;
          ops_sent++;
        end else begin
          @(posedge clk);
        end
      end
      wait (ops_done == ops_sent);
      slow = $test$plusargs("slow");
      seen_resets++;
    end

    for (int unsigned round = 0; round < 8; round++) order_check(round);

    release_place_check();
    locked_set_check();
    reserved_charge_check();
    $display(
        "second releases of a context that waited for its reserved place %0d, reserved places taken by another context meanwhile %0d",
        seen_release_wait, seen_release_pass);
    check(seen_release_wait > 0 && seen_release_pass > 0,
          "a context's second release waited while another context took a reserved place");

    // Every line goes out through a host invalidation and is checked in memory
    driver_stop = 1;
    for (int unsigned index = 0; index < NumLines; index++) begin
      send_hinv(pool_line(index));
    end
    wait (hinv_out == 0);
    check(seen_resets == 2, "both resets in mid-traffic ran");
    $display("error events since the last reset: read %0d of %0d, write %0d of %0d",
             read_error_events, read_errors_sent, write_error_events, write_errors_sent);
    check(read_error_events == read_errors_sent && write_error_events == write_errors_sent,
          "one error event per failed burst");
    $display("random phase done at cycle %0d, %0d read errors injected", cycle,
             read_errors_injected);
    $display("parks %0d, waits %0d, replays %0d, atomic reruns %0d, second write-backs %0d",
             seen_park, seen_wait, seen_replay, seen_rerun, seen_second_wb);
    $display("stall cycles %0d, victim write-backs %0d, back-invalidations %0d, reinstalls %0d",
             seen_stall, seen_victim_wb, seen_back_inval, seen_reinstall);
    $display("cycles with messages waiting in the places of a held context %0d", seen_divert);
    $display(
        "stores waiting for a write-back entry %0d, entries granted by the write scheduler %0d",
        seen_wb_wait, seen_wb_grant);
    check(seen_wb_wait > 0 && seen_wb_grant > 0,
          "stores waited for a write-back entry and the write scheduler granted entries");
    $display("walk and range steps waiting for a write-back entry %0d, granted %0d, kept entries taken %0d",
             seen_step_wait, seen_step_grant, seen_step_kept_use);
    check(seen_step_wait > 0 && seen_step_grant > 0 && seen_step_kept_use > 0,
          "steps waited at the write scheduler and took the entries kept for them");
    $display("reserved write-back entries charged %0d, grants passing a context in debt for them %0d",
             seen_reserved_charge, seen_debt_wait);
    check(seen_reserved_charge > 0 && seen_debt_wait > 0,
          "reserved write-backs were charged and the debt made a later store of the context wait");
    $display("misses waiting for their set without an entry: %0d at the input, %0d back in the park, %0d uncharged grants",
             seen_set_wait, seen_park_set_wait, seen_free_retake);
    begin
      int unsigned still_waiting;
      still_waiting = 0;
      for (int unsigned e = 0; e < WakeSlots; e++) begin
        if (wake_state[e] != WAKE_IDLE) still_waiting++;
      end
      $display(
          "line events %0d, wake-ups expected %0d, issued %0d, dropped by reset %0d, spurious %0d",
          line_events, wakes_expected, wakes_issued, wakes_reset, wakes_spurious);
      check(
          wakes_issued > 20 && wakes_spurious == 0 && still_waiting == 0
            && wakes_issued + wakes_reset == wakes_expected,
          "every waiting entry issued once per wake-up by a line event of its set");
    end
    check(seen_reinstall > 0, "reads reinstalled from the write-back buffer");
    check(seen_divert > 0, "messages of held contexts wait in their own places");
    $display("regulator asks %0d, refused %0d", reg_asks, reg_refusals);
    check(reg_refusals > 0 && reg_asks > reg_refusals, "regulator asks granted and refused");
    // The stalled-channel option changes the timing enough to miss some of them
    if (!$test$plusargs("slow")) begin
      check(seen_park > 0 && seen_wait > 0 && seen_replay > 0 && seen_second_wb > 0,
            "rare cases reached");
    end
    check(seen_stall > 0 && seen_victim_wb > 0 && seen_back_inval > 0 && read_errors_injected > 0,
          "eviction cases reached");

    // Bandwidth: reads of lines that hit, no backpressure
    backpressure = 0;
    error_rate = 0;
    phase_bandwidth = 1;
    for (int unsigned index = 0; index < 16; index++) begin
      req_flit_t flit;
      flit = '0;
      flit.hdr = base_hdr(REQ_READ, 0, 0, pool_line(index));
      flit.hdr.id = l1_id_t'(index);
      read_busy[0][index] = 1;
      read_probed[0][index] = 0;
      read_expect[0][index] = model_line(pool_line(index));
      read_line[0][index] = pool_line(index);
      reads_out[pool_line(index)] = count_of(reads_out, pool_line(index)) + 1;
      ops_sent++;
      send_message('{flit});
    end
    wait (ops_done == ops_sent);
    repeat (20) @(posedge clk);
    start_cycle = cycle;
    start_beats = rsp_beats;
    for (int unsigned n = 0; n < BwReads; n++) begin
      req_flit_t flit;
      cu_id_t cu;
      int id;
      cu = cu_id_t'(n % NumCu);
      id = -1;
      while (id < 0) begin
        for (int i = 0; i < 32; i++) if (!read_busy[cu][i]) id = i;
        if (id < 0) @(posedge clk);
      end
      flit = '0;
      flit.hdr = base_hdr(REQ_READ, cu, ctx_t'(n % 8), pool_line(n % 16));
      flit.hdr.id = l1_id_t'(id);
      read_busy[cu][id] = 1;
      read_probed[cu][id] = 0;
      read_expect[cu][id] = model_line(pool_line(n % 16));
      read_line[cu][id] = pool_line(n % 16);
      reads_out[pool_line(n%16)] = count_of(reads_out, pool_line(n % 16)) + 1;
      ops_sent++;
      @(negedge clk);
      req_valid = 1'b1;
      req_flit  = flit;
      while (!flit_taken_now()) @(negedge clk);
    end
    @(negedge clk);
    req_valid = 1'b0;
    wait (ops_done == ops_sent);
    begin
      real efficiency;
      efficiency = real'(rsp_beats - start_beats) / real'(cycle - start_cycle);
      $display("read bandwidth: %0d beats in %0d cycles, %.3f of 64 bytes per cycle",
               rsp_beats - start_beats, cycle - start_cycle, efficiency);
      check(efficiency >= 0.85, "read bandwidth at least 85% of 64 bytes per cycle");
    end

    repeat (20) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
