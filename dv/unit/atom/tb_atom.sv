// Unit testbench for tg_atom against a slot-by-slot reference model
module tb_atom;
  import tg_pkg::*;

  localparam int unsigned NumCycles = 200000;
  localparam int unsigned NumRequests = 6000;
  localparam int unsigned NumTestLines = 3;

  logic clk_i;
  logic rst_ni;
  initial begin
    clk_i = 1'b0;
    forever #5 clk_i = ~clk_i;
  end

  logic start_valid, start_ready, done_valid, done_ready;
  atom_req_t start_req;
  line_data_t start_line;
  atom_rsp_t done_rsp;
  logic snoop_valid;
  line_addr_t snoop_line;
  logic excl_valid;
  line_addr_t excl_line;
  logic range_valid;
  line_addr_t range_base, range_limit;
  logic sc_write_valid;
  line_addr_t sc_write_line;

  tg_atom dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .start_valid_i     (start_valid),
      .start_ready_o     (start_ready),
      .start_i           (start_req),
      .line_i            (start_line),
      .done_valid_o      (done_valid),
      .done_ready_i      (done_ready),
      .done_o            (done_rsp),
      .wr_snoop_valid_i   (snoop_valid),
      .wr_snoop_line_i    (snoop_line),
      .range_clear_valid_i(range_valid),
      .range_base_i       (range_base),
      .range_limit_i      (range_limit),
      .excl_snoop_valid_i (excl_valid),
      .excl_snoop_line_i  (excl_line),
      .sc_write_valid_i   (sc_write_valid),
      .sc_write_line_i    (sc_write_line)
  );

  `include "tb_checks.svh"

  // Reference model of one request
  typedef struct {
    txn_id_t txn;
    line_data_t line;
    sector_mask_t written;
    logic [NumLane-1:0] valid;
    logic [NumLane-1:0][63:0] old_value;
    bit sc_fail;
  } expect_t;

  function automatic logic [63:0] read_value(line_data_t line, int word, size_e size);
    logic [63:0] value;
    value = {32'd0, line[word*32+:32]};
    if (size == SIZE_8B) value[63:32] = line[(word+1)*32+:32];
    return value;
  endfunction

  function automatic bit amo_writes(amo_e amo, size_e size, logic [63:0] old_value,
                                    logic [63:0] data, logic [63:0] cmp);
    longint signed old_signed, data_signed;
    if (size == SIZE_8B) begin
      old_signed  = old_value;
      data_signed = data;
    end else begin
      old_signed = longint'($signed(old_value[31:0]));
      data_signed = longint'($signed(data[31:0]));
      old_value[63:32] = 0;
      data[63:32] = 0;
      cmp[63:32] = 0;
    end
    case (amo)
      AMO_SMIN: return data_signed < old_signed;
      AMO_SMAX: return data_signed > old_signed;
      AMO_UMIN: return data < old_value;
      AMO_UMAX: return data > old_value;
      AMO_CAS:  return cmp == old_value;
      default:  return 1;
    endcase
  endfunction

  function automatic logic [63:0] amo_value(amo_e amo, logic [63:0] old_value, logic [63:0] data);
    case (amo)
      AMO_ADD: return old_value + data;
      AMO_AND: return old_value & data;
      AMO_OR:  return old_value | data;
      AMO_XOR: return old_value ^ data;
      default: return data;
    endcase
  endfunction

  // Reservations, oldest first
  typedef struct {
    cu_id_t cu;
    ctx_t ctx;
    wave_t wave;
    line_addr_t line;
    int word;
    bit system;
    bit kept_by_system_sc;
  } reservation_t;
  reservation_t reservations[$];

  int unsigned cover_excl_other_line, cover_sc_excl_fail, cover_sc_scope_fail, cover_sc_system_pass;
  int unsigned cover_range_drop, cover_range_drop_multi, cover_sc_range_fail;
  int unsigned cover_sc_write_drop, cover_system_sc_keeps, cover_sc_after_system_sc;
  bit dropped_by_excl[int];
  bit dropped_by_range[int];

  function automatic int wave_key(cu_id_t cu, ctx_t ctx, wave_t wave);
    return (int'(cu) << 16) | (int'(ctx) << 8) | int'(wave);
  endfunction

  // The exclusive AXI ID of a line: its 4-bit nibbles XORed together
  function automatic logic [3:0] id_of(line_addr_t line);
    logic [3:0] folded = '0;
    for (int shift = 0; shift < LineAddrW; shift += 4) folded ^= 4'(line >> shift);
    return folded;
  endfunction

  // An exclusive access drops the system-scope reservations that share its ID
  function automatic void drop_id(line_addr_t line);
    for (int index = reservations.size() - 1; index >= 0; index--) begin
      if (reservations[index].system && id_of(reservations[index].line) == id_of(line)) begin
        if (reservations[index].line != line) cover_excl_other_line++;
        dropped_by_excl[wave_key(reservations[index].cu, reservations[index].ctx,
                                 reservations[index].wave)] = 1;
        reservations.delete(index);
      end
    end
  endfunction

  function automatic void drop_line(line_addr_t line);
    for (int index = reservations.size() - 1; index >= 0; index--) begin
      if (reservations[index].line == line) reservations.delete(index);
    end
  endfunction

  // A system-scope SC whose pair ended without failing drops its line
  function automatic void drop_sc_write(line_addr_t line);
    for (int index = reservations.size() - 1; index >= 0; index--) begin
      if (reservations[index].line == line) begin
        reservations.delete(index);
        cover_sc_write_drop++;
      end
    end
  endfunction

  // Lines of system-scope SCs that passed here and wait for their pair
  line_addr_t sc_pending[$];

  function automatic bit in_range(line_addr_t line, line_addr_t base, line_addr_t limit);
    return line >= base && line <= limit;
  endfunction

  // A finished range invalidation drops every reservation inside its bounds
  function automatic void drop_range(line_addr_t base, line_addr_t limit);
    int dropped = 0;
    for (int index = reservations.size() - 1; index >= 0; index--) begin
      if (in_range(reservations[index].line, base, limit)) begin
        dropped_by_range[wave_key(reservations[index].cu, reservations[index].ctx,
                                  reservations[index].wave)] = 1;
        reservations.delete(index);
        dropped++;
      end
    end
    cover_range_drop += dropped;
    if (dropped > 1) cover_range_drop_multi++;
  endfunction

  function automatic int find_wave(cu_id_t cu, ctx_t ctx, wave_t wave);
    foreach (reservations[index]) begin
      if (reservations[index].cu == cu && reservations[index].ctx == ctx
          && reservations[index].wave == wave)
        return index;
    end
    return -1;
  endfunction

  // Coverage of the random run
  int unsigned cover_op_size[2] [10];
  int unsigned cover_chain  [2];
  int unsigned cover_sc_pass, cover_sc_fail, cover_sc_snoop_fail, cover_lr_evict;
  int unsigned cover_cas_hit, cover_cas_miss;

  expect_t   expected[$];
  atom_req_t dbg_req;

  // Apply one request to the model at the cycle it is accepted
  function automatic void model_start(atom_req_t request, line_data_t line, bit snoop_now,
                                      line_addr_t snoop_addr, bit excl_now, line_addr_t excl_addr,
                                      bit range_now, line_addr_t base, line_addr_t limit,
                                      bit sc_write_now, line_addr_t sc_write_addr);
    expect_t result;
    bit sc_ok;
    bit cleared_now;
    int found;
    int lane_word;
    int last_word;
    result.txn = request.txn;
    result.written = '0;
    result.old_value = '0;
    result.valid = '0;
    result.sc_fail = 0;

    // LR and SC have one valid slot, whose word is the reserved address
    lane_word = -1;
    for (int slot = 0; slot < NumLane; slot++) begin
      if (request.slot[slot].valid && lane_word < 0) lane_word = int'(request.slot[slot].word);
    end
    found = find_wave(request.cu, request.ctx, request.wave);
    if (request.op == OP_SC && found >= 0 && reservations[found].line == request.line
        && reservations[found].word == lane_word && snoop_now
        && snoop_addr == request.line) begin
      cover_sc_snoop_fail++;
    end
    if (snoop_now) drop_line(snoop_addr);
    if (range_now) drop_range(base, limit);
    if (sc_write_now) drop_sc_write(sc_write_addr);
    cleared_now = (snoop_now && snoop_addr == request.line)
        || (range_now && in_range(request.line, base, limit))
        || (sc_write_now && sc_write_addr == request.line);
    sc_ok = 0;
    found = find_wave(request.cu, request.ctx, request.wave);
    if (request.op == OP_SC) begin
      // An exclusive access in the same cycle clears reservations after the SC saw them
      sc_ok = (found >= 0) && reservations[found].line == request.line
          && reservations[found].word == lane_word
          && reservations[found].system == (request.scope == SCOPE_SYSTEM)
          && !cleared_now;
      if (found >= 0 && reservations[found].line == request.line && reservations[found].word == lane_word
          && reservations[found].system != (request.scope == SCOPE_SYSTEM))
        cover_sc_scope_fail++;
      if (sc_ok && request.scope == SCOPE_SYSTEM) cover_sc_system_pass++;
      if (sc_ok && reservations[found].kept_by_system_sc) cover_sc_after_system_sc++;
      if (found >= 0) reservations.delete(found);

      // A system-scope SC can still fail at memory, so the line's other
      // reservations stay until the pair reports its write
      if (sc_ok && request.scope == SCOPE_SYSTEM) begin
        sc_pending.push_back(request.line);
        foreach (reservations[index]) begin
          if (reservations[index].line == request.line) begin
            reservations[index].kept_by_system_sc = 1;
            cover_system_sc_keeps++;
          end
        end
      end else if (sc_ok) begin
        drop_line(request.line);
      end
      if (excl_now) drop_id(excl_addr);
      result.sc_fail = !sc_ok;
      if (sc_ok) cover_sc_pass++;
      else cover_sc_fail++;
    end else if (request.op == OP_LR) begin
      if (excl_now) drop_id(excl_addr);
      if (found >= 0) reservations.delete(found);
      if (!cleared_now) begin
        if (reservations.size() == LrReservations) begin
          void'(reservations.pop_front());
          cover_lr_evict++;
        end
        reservations.push_back('{cu: request.cu, ctx: request.ctx, wave: request.wave,
                               line: request.line, word: lane_word,
                               system: request.scope == SCOPE_SYSTEM, kept_by_system_sc: 0});
      end
    end else begin
      if (excl_now) drop_id(excl_addr);
      drop_line(request.line);
    end

    last_word = -1;
    for (int slot = 0; slot < NumLane; slot++) begin
      int word;
      logic [63:0] old_value, new_value;
      bit write;
      if (!request.slot[slot].valid) continue;
      word = int'(request.slot[slot].word);
      old_value = read_value(line, word, request.size);
      result.valid[slot] = 1;
      result.old_value[slot] = old_value;
      if (request.op == OP_LR) write = 0;
      else if (request.op == OP_SC) write = sc_ok;
      else
        write = amo_writes(
            request.amo, request.size, old_value, request.slot[slot].data, request.slot[slot].cmp
        );
      new_value = (request.op == OP_ATOMIC) ?
          amo_value(request.amo, old_value, request.slot[slot].data) : request.slot[slot].data;
      if (request.op == OP_ATOMIC && request.amo == AMO_CAS) begin
        if (write) cover_cas_hit++;
        else cover_cas_miss++;
      end
      if (write) begin
        line[word*32+:32] = new_value[31:0];
        result.written[word] = 1;
        if (request.size == SIZE_8B) begin
          line[(word+1)*32+:32]  = new_value[63:32];
          result.written[word+1] = 1;
        end
      end
      if (word == last_word) cover_chain[request.size]++;
      last_word = word;
    end
    result.line = line;
    if (request.op == OP_ATOMIC) cover_op_size[request.size][request.amo]++;
    expected.push_back(result);
  endfunction

  // Stimulus
  line_addr_t test_lines[NumTestLines];

  function automatic logic [63:0] random_value();
    case ($urandom_range(
        0, 7
    ))
      0: return 64'd0;
      1: return '1;
      2: return 64'h8000_0000_0000_0000;
      3: return 64'h7fff_ffff_ffff_ffff;
      4: return {$urandom_range(0, 3) == 0 ? 32'hffff_ffff : 32'h0, 32'hffff_ffff};
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  bit last_lr_valid[2][8];
  line_addr_t last_lr_line[2][8];
  int last_lr_word[2][8];
  // Every other block of requests is LR and SC only, with few snoops, so
  // reservations pile up and the oldest gets replaced.
  bit reservation_phase;

  function automatic atom_req_t random_request(int number, line_data_t line);
    atom_req_t request;
    int words_used;
    int base;
    request = '0;
    request.txn = txn_id_t'(number);
    request.size = size_e'($urandom_range(0, 1));
    request.cu = cu_id_t'($urandom_range(0, 1));
    request.wave = wave_t'($urandom_range(0, reservation_phase ? 7 : 4));
    request.line = test_lines[$urandom_range(0, NumTestLines-1)];
    // An SC mostly follows its own wavefront's LR
    if ($urandom_range(0, 1) != 0 && last_lr_valid[request.cu][request.wave]) begin
      request.line = last_lr_line[request.cu][request.wave];
    end
    case (reservation_phase ? $urandom_range(
        0, 3
    ) : $urandom_range(
        0, 9
    ))
      0, 1: begin
        request.op = OP_LR;
        last_lr_valid[request.cu][request.wave] = 1;
        last_lr_line[request.cu][request.wave] = request.line;
      end
      2, 3: request.op = OP_SC;
      default: request.op = OP_ATOMIC;
    endcase
    request.amo   = amo_e'($urandom_range(0, 9));
    // LR and SC pairs mostly agree on the scope
    request.scope = (request.cu == 1) ? SCOPE_SYSTEM : SCOPE_DEVICE;
    if ($urandom_range(0, 3) == 0)
      request.scope = ($urandom_range(0, 1) != 0) ? SCOPE_SYSTEM : SCOPE_DEVICE;
    // Two contexts share each wavefront number, so SC also meets another context's reservation
    request.ctx = ctx_t'({$urandom_range(0, 1), 3'(request.wave)});
    words_used = $urandom_range(1, 4);
    base = $urandom_range(0, 31);
    if (request.op != OP_ATOMIC) begin
      int slot = $urandom_range(0, NumLane - 1);
      request.slot[slot].valid = 1;
      request.slot[slot].word  = WordIdxW'((base + 2 * $urandom_range(0, 3)) % 32);
      // An SC mostly goes to its LR's word, sometimes to another word of the line
      if (request.op == OP_SC && $urandom_range(0, 3) != 0) begin
        request.slot[slot].word = WordIdxW'(last_lr_word[request.cu][request.wave]);
      end
    end else begin
      int fill = $urandom_range(0, 3);
      for (int slot = 0; slot < NumLane; slot++) begin
        request.slot[slot].valid = (fill == 0) ? 1'b1 : ($urandom_range(0, fill) == 0);
        request.slot[slot].word  = WordIdxW'((base + 2 * $urandom_range(0, words_used - 1)) % 32);
      end
    end
    for (int slot = 0; slot < NumLane; slot++) begin
      if (request.size == SIZE_8B) request.slot[slot].word[0] = 1'b0;
      request.slot[slot].data = random_value();
      request.slot[slot].cmp  = random_value();
      if (request.op == OP_LR && request.slot[slot].valid) begin
        last_lr_word[request.cu][request.wave] = int'(request.slot[slot].word);
      end
    end
    // A compare value equal to the word's running value makes CAS succeed.
    if (request.op == OP_ATOMIC && request.amo == AMO_CAS) begin
      line_data_t running = line;
      for (int slot = 0; slot < NumLane; slot++) begin
        logic [63:0] current;
        if (!request.slot[slot].valid) continue;
        current = read_value(running, int'(request.slot[slot].word), request.size);
        if ($urandom_range(0, 1) != 0) request.slot[slot].cmp = current;
        if (amo_writes(
                AMO_CAS, request.size, current, request.slot[slot].data, request.slot[slot].cmp
            )) begin
          running[request.slot[slot].word*32+:32] = request.slot[slot].data[31:0];
          if (request.size == SIZE_8B)
            running[(request.slot[slot].word+1)*32+:32] = request.slot[slot].data[63:32];
        end
      end
    end
    return request;
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int word = 0; word < LineWords; word++) begin
      line[word*32+:32] = ($urandom_range(0, 3) == 0) ? 32'hffff_fff0 + $urandom_range(0, 31) :
          $urandom();
    end
    return line;
  endfunction

  int sent;
  int received;
  int cycle;

  // Model update and checks at the clock edge
  always @(posedge clk_i) begin
    if (rst_ni) begin
      cycle++;
      if (start_valid && start_ready) begin
        if (start_req.op == OP_SC && find_wave(
                start_req.cu, start_req.ctx, start_req.wave
            ) < 0 && dropped_by_excl.exists(
                wave_key(start_req.cu, start_req.ctx, start_req.wave)
            ))
          cover_sc_excl_fail++;
        if (start_req.op == OP_SC && find_wave(
                start_req.cu, start_req.ctx, start_req.wave
            ) < 0 && dropped_by_range.exists(
                wave_key(start_req.cu, start_req.ctx, start_req.wave)
            ))
          cover_sc_range_fail++;
        if (start_req.op inside {OP_LR, OP_SC}) begin
          dropped_by_excl.delete(wave_key(start_req.cu, start_req.ctx, start_req.wave));
          dropped_by_range.delete(wave_key(start_req.cu, start_req.ctx, start_req.wave));
        end
        model_start(start_req, start_line, snoop_valid, snoop_line, excl_valid, excl_line,
                    range_valid, range_base, range_limit, sc_write_valid, sc_write_line);
        dbg_req = start_req;
      end else begin
        if (snoop_valid) drop_line(snoop_line);
        if (excl_valid) drop_id(excl_line);
        if (range_valid) drop_range(range_base, range_limit);
        if (sc_write_valid) drop_sc_write(sc_write_line);
      end

      if (done_valid && done_ready) begin
        expect_t result;
        received++;
        if (expected.size() == 0) begin
          check(0, "result with no request");
        end else begin
          result = expected.pop_front();
          check(done_rsp.txn == result.txn, $sformatf(
                "txn %0d, expected %0d", done_rsp.txn, result.txn));
          check(done_rsp.line_data == result.line, $sformatf("line data of txn %0d", result.txn));
          if (done_rsp.line_data != result.line) begin
            for (int word = 0; word < LineWords; word++)
            if (done_rsp.line_data[word*32+:32] != result.line[word*32+:32])
              $display(
                  "  word %0d got %h expected %h",
                  word,
                  done_rsp.line_data[word*32+:32],
                  result.line[word*32+:32]
              );
            $display("  op %0d amo %0d size %0d", dbg_req.op, dbg_req.amo, dbg_req.size);
            for (int slot = 0; slot < NumLane; slot++)
            if (dbg_req.slot[slot].valid)
              $display(
                  "  slot %0d word %0d data %h cmp %h",
                  slot,
                  dbg_req.slot[slot].word,
                  dbg_req.slot[slot].data,
                  dbg_req.slot[slot].cmp
              );
          end
          check(done_rsp.written == result.written, $sformatf(
                "written %h, expected %h (txn %0d)", done_rsp.written, result.written, result.txn));
          check(done_rsp.sc_fail == result.sc_fail, $sformatf("sc_fail of txn %0d", result.txn));
          for (int slot = 0; slot < NumLane; slot++) begin
            if (result.valid[slot]) begin
              check(done_rsp.old_value[slot] == result.old_value[slot], $sformatf(
                    "old value of slot %0d: %h, expected %h (txn %0d)",
                    slot,
                    done_rsp.old_value[slot],
                    result.old_value[slot],
                    result.txn
                    ));
            end
          end
        end
      end
      if (cycle > NumCycles) begin
        check(0, "watchdog: run did not finish");
        finish_run();
      end
    end
  end

  task automatic finish_run();
    // Coverage of every operation at both sizes and of the reservation cases
    for (int size = 0; size < 2; size++) begin
      for (int amo = 0; amo < 10; amo++) begin
        check(cover_op_size[size][amo] > 20, $sformatf("coverage: amo %0d size %0d", amo, size));
      end
      check(cover_chain[size] > 100, $sformatf("coverage: same-word chains at size %0d", size));
    end
    check(cover_sc_pass > 20 && cover_sc_fail > 20, "coverage: SC pass and fail");
    check(cover_sc_snoop_fail > 0, "coverage: SC failed by a same-cycle snoop");
    check(cover_lr_evict > 0, "coverage: LR evicting the oldest reservation");
    check(cover_cas_hit > 50 && cover_cas_miss > 50, "coverage: CAS hit and miss");
    check(cover_excl_other_line > 10, "coverage: exclusive access dropping another line of its ID");
    check(cover_sc_scope_fail > 10, "coverage: SC failed on a reservation of the other scope");
    check(cover_sc_system_pass > 20, "coverage: system-scope SC passed");
    check(cover_sc_excl_fail > 0, "coverage: SC failed after an exclusive access");
    check(cover_range_drop > 20, "coverage: reservations dropped by a range invalidation");
    check(cover_range_drop_multi > 0, "coverage: one range invalidation dropping several reservations");
    check(cover_sc_range_fail > 5, "coverage: SC failed after a range invalidation");
    check(cover_sc_write_drop > 10, "coverage: reservations dropped by a system-scope SC write");
    check(cover_system_sc_keeps > 10, "coverage: reservations kept past a system-scope SC");
    check(cover_sc_after_system_sc > 3,
          "coverage: SC passed on a reservation kept past a system-scope SC");
    check(expected.size() == 0, "results outstanding at the end");
    $display("sc pass %0d fail %0d (snoop %0d), lr evictions %0d, cas hit %0d miss %0d",
             cover_sc_pass, cover_sc_fail, cover_sc_snoop_fail, cover_lr_evict, cover_cas_hit,
             cover_cas_miss);
    $display("system sc pass %0d, scope mismatch %0d, exclusive drops of other lines %0d",
             cover_sc_system_pass, cover_sc_scope_fail, cover_excl_other_line);
    $display("range drops %0d (several at once %0d), sc failed after a range %0d", cover_range_drop,
             cover_range_drop_multi, cover_sc_range_fail);
    $display("system sc kept %0d, later sc passed on them %0d, dropped by sc writes %0d",
             cover_system_sc_keeps, cover_sc_after_system_sc, cover_sc_write_drop);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_atom failed");
    $finish;
  endtask

  // Drive inputs away from the clock edge
  initial begin
    void'($urandom(32'h5eed_a70b));
    for (int index = 0; index < NumTestLines; index++) begin
      test_lines[index] = line_addr_t'({$urandom(), $urandom()});
    end
    rst_ni = 0;
    sent = 0;
    received = 0;
    cycle = 0;
    start_valid = 0;
    reservation_phase = 0;
    start_req = '0;
    start_line = '0;
    done_ready = 0;
    snoop_valid = 0;
    snoop_line = '0;
    excl_valid = 0;
    excl_line = '0;
    repeat (3) @(negedge clk_i);
    // Nothing may be accepted in reset
    if (start_ready) check(0, "start ready in reset");
    rst_ni = 1;
    while (sent < NumRequests) begin
      @(negedge clk_i);
      // Snoops mostly land on a reserved line, sometimes together with the start.
      reservation_phase = ((sent / 400) % 2) == 1;
      snoop_valid = ($urandom_range(0, reservation_phase ? 199 : 19) == 0);
      snoop_line = test_lines[$urandom_range(0, NumTestLines-1)];
      // Exclusive accesses on a test line or on another line of its ID
      excl_valid = ($urandom_range(0, reservation_phase ? 99 : 29) == 0);
      excl_line = test_lines[$urandom_range(0, NumTestLines-1)];
      if ($urandom_range(0, 1) != 0) excl_line = excl_line ^ line_addr_t'(41'h11);
      done_ready = ($urandom_range(0, 3) != 0);
      if (start_valid && start_ready_seen) begin
        start_valid = 0;
        sent++;
      end
      if (!start_valid && $urandom_range(0, 2) != 0 && sent < NumRequests) begin
        start_line  = random_line();
        start_req   = random_request(sent, start_line);
        start_valid = 1;
      end
      // Sometimes snoop the request's own line in the cycle it is taken
      if (start_valid && start_ready && $urandom_range(0, 7) == 0) begin
        snoop_valid = 1;
        snoop_line  = start_req.line;
      end
    end
    start_valid = 0;
    done_ready  = 1;
    snoop_valid = 0;
    excl_valid  = 0;
    while (received < sent) @(negedge clk_i);
    repeat (5) @(negedge clk_i);
    sc_pending.delete();

    // Directed rounds: wave 2 reserves at system scope, wave 1 below it, and
    // wave 2's SC passes here. In odd rounds its pair reports the write, in
    // even rounds memory fails it and wave 1's SC must still pass.
    for (int round = 0; round < 8; round++) begin
      send_one(OP_LR, SCOPE_SYSTEM, 2, WordIdxW'(round));
      send_one(OP_LR, (round % 4 < 2) ? SCOPE_DEVICE : SCOPE_WORKGROUP, 1, WordIdxW'(round));
      send_one(OP_SC, SCOPE_SYSTEM, 2, WordIdxW'(round));
      repeat (2) @(negedge clk_i);
      if (round % 2 == 1) begin
        sc_write_valid = 1;
        sc_write_line  = test_lines[0];
        @(negedge clk_i);
        sc_write_valid = 0;
      end
      sc_pending.delete();
      send_one(OP_SC, (round % 4 < 2) ? SCOPE_DEVICE : SCOPE_WORKGROUP, 1, WordIdxW'(round));
    end
    repeat (5) @(negedge clk_i);
    finish_run();
  end

  // One LR or SC of context 3 on CU 0, waited for to its result
  task automatic send_one(op_e op, scope_e scope, int wave, logic [WordIdxW-1:0] word);
    atom_req_t request;
    int slot;
    request = '0;
    request.txn = txn_id_t'(sent);
    request.op = op;
    request.amo = AMO_SWAP;
    request.size = SIZE_4B;
    request.scope = scope;
    request.cu = '0;
    request.ctx = ctx_t'(3);
    request.wave = wave_t'(wave);
    request.line = test_lines[0];
    slot = $urandom_range(0, NumLane - 1);
    request.slot[slot].valid = 1;
    request.slot[slot].word = word;
    request.slot[slot].data = random_value();
    start_line = random_line();
    start_req = request;
    start_valid = 1;
    do @(negedge clk_i); while (!start_ready_seen);
    start_valid = 0;
    sent++;
    while (received < sent) @(negedge clk_i);
  endtask

  // Range invalidations around one test line, over every line, or empty. They
  // draw from a seed of their own, so the requests stay those of the run
  // without them.
  int range_seed = 32'h0a95_5eed;

  function automatic int draw(ref int seed, input int unsigned span);
    return int'($unsigned($random(seed)) % span);
  endfunction

  initial begin
    range_valid = 0;
    range_base  = '0;
    range_limit = '0;
    @(posedge rst_ni);
    while (sent < NumRequests) begin
      @(negedge clk_i);
      range_valid = draw(range_seed, reservation_phase ? 500 : 150) == 0;
      range_base  = test_lines[draw(range_seed, NumTestLines)] - line_addr_t'(draw(range_seed, 3));
      range_limit = range_base + line_addr_t'(draw(range_seed, 5));
      case (draw(range_seed, 16))
        0: begin
          range_base  = '0;
          range_limit = '1;
        end
        1: range_limit = range_base - 1'b1;
        default: ;
      endcase
    end
    range_valid = 0;
  end

  // Ends of system-scope SC pairs, a while after the SC passed here. Half of
  // them fail at memory and report nothing. They draw from a seed of their
  // own, like the range invalidations.
  int sc_write_seed = 32'h5c0a_77e5;

  initial begin
    sc_write_valid = 0;
    sc_write_line  = '0;
    @(posedge rst_ni);
    while (sent < NumRequests) begin
      @(negedge clk_i);
      sc_write_valid = 0;
      if (sc_pending.size() != 0 && draw(sc_write_seed, 12) == 0) begin
        sc_write_line  = sc_pending.pop_front();
        sc_write_valid = draw(sc_write_seed, 2) == 0;
      end
    end
    @(negedge clk_i);
    sc_write_valid = 0;
  end

  // Remember the handshake of the last edge for the driver
  bit start_ready_seen;
  always @(posedge clk_i) start_ready_seen <= start_valid && start_ready;

endmodule
