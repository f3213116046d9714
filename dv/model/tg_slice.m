-- Slice pipeline, cycle by cycle, for one line of two sectors.
-- Left out: the tag compare across ways (one line, always the same way),
-- other sets, probes and acknowledgments (see tg_protocol.m), atomics, walks,
-- quotas and regulators, the second data beat, and AXI latency beyond one
-- cycle per step. Requests are a fixed list of writes plus a bounded number
-- of reads and two evictions, offered in any order and at any cycle.
--
-- Each cycle a request enters the tag stage (a returning fill goes first),
-- the tag stage reads the line state, and the update stage merges, fills,
-- reads or evicts with the state read a cycle earlier. The update stage writes
-- the line at the end of the cycle, so the tag stage forwards from it when both
-- hold the line.

const
  NumSector: 2;
  MaxValue: 2;
  NumWrites: 3;
  NumReads: 3;
  NumEvicts: 2;
  Forward: true;

type
  SectorId: 0..NumSector-1;
  Value: 0..MaxValue;
  WriteIdx: 0..NumWrites;
  OpKind: enum { OP_WRITE, OP_READ, OP_EVICT, OP_FILL };
  LineState: record
    valid: array [SectorId] of boolean;
    dirty: array [SectorId] of boolean;
    data: array [SectorId] of Value;
  end;
  Stage: record
    busy: boolean;
    kind: OpKind;
    sector: SectorId;
    value: Value;
    snap: LineState;
  end;
  Input: enum { IN_NONE, IN_WRITE, IN_READ, IN_EVICT };
  MemEvent: enum { MEM_NONE, MEM_READ_DONE, MEM_WRITE_DONE };

var
  line: LineState;
  tag: Stage;
  upd: Stage;
  fill_busy: boolean;
  fill_ready: boolean;
  fill_data: array [SectorId] of Value;
  mem_rd: boolean;
  wb_busy: boolean;
  wb: LineState;
  mem: array [SectorId] of Value;
  next_write: WriteIdx;
  reads_left: 0..NumReads;
  evicts_left: 0..NumEvicts;
  written: array [SectorId] of Value;
  read_waiting: boolean;

function WriteSector(i: WriteIdx): SectorId;
begin
  if i = 1 then return 1; else return 0; endif;
end;

function WriteValue(i: WriteIdx): Value;
begin
  if i = 2 then return 2; else return 1; endif;
end;

-- The newest copy of sector s
function Current(s: SectorId): Value;
begin
  if line.valid[s] then return line.data[s];
  elsif wb_busy & wb.valid[s] then return wb.data[s];
  else return mem[s];
  endif;
end;

function AllValid(l: LineState): boolean;
begin
  return forall s: SectorId do l.valid[s] endforall;
end;

procedure ClearLine(var l: LineState);
begin
  for s: SectorId do
    l.valid[s] := false;
    l.dirty[s] := false;
    undefine l.data[s];
  endfor;
end;

function Idle(): boolean;
begin
  return !tag.busy & !upd.busy & !fill_busy & !wb_busy & !mem_rd & !read_waiting
    & next_write = NumWrites & reads_left = 0;
end;

startstate
begin
  ClearLine(line);
  ClearLine(wb);
  tag.busy := false;
  upd.busy := false;
  fill_busy := false;
  fill_ready := false;
  mem_rd := false;
  wb_busy := false;
  read_waiting := false;
  for s: SectorId do
    mem[s] := 0;
    written[s] := 0;
  endfor;
  next_write := 0;
  reads_left := NumReads;
  evicts_left := NumEvicts;
end;

ruleset inp: Input; ev: MemEvent do
  rule "cycle"
    (inp = IN_WRITE -> next_write < NumWrites)
    & (inp = IN_READ -> reads_left > 0)
    & (inp = IN_EVICT -> evicts_left > 0)
    & (ev = MEM_READ_DONE -> mem_rd)
    & (ev = MEM_WRITE_DONE -> wb_busy)
    & !(inp != IN_NONE & fill_ready)
  ==>
  var next_line: LineState;
  var enter: Stage;
  var skip_evict: boolean;
  begin
    skip_evict := false;
    next_line := line;
    enter.busy := false;

    -- Update stage, on the state its request read a cycle ago
    if upd.busy then
      switch upd.kind
      case OP_WRITE:
        -- A write merges at once, even under a fill or write-back.
        next_line := upd.snap;
        next_line.valid[upd.sector] := true;
        next_line.dirty[upd.sector] := true;
        next_line.data[upd.sector] := upd.value;
        written[upd.sector] := upd.value;
      case OP_FILL:
        -- The fill writes only the sectors that are still invalid.
        next_line := upd.snap;
        for s: SectorId do
          if !next_line.valid[s] then
            next_line.valid[s] := true;
            next_line.dirty[s] := false;
            next_line.data[s] := fill_data[s];
          endif;
        endfor;
        fill_busy := false;
        undefine fill_data;
      case OP_READ:
        if AllValid(upd.snap) then
          for s: SectorId do
            if upd.snap.data[s] < written[s] then
              error "read returned a sector older than an accepted write";
            endif;
          endfor;
        elsif !upd.snap.valid[0] & !upd.snap.valid[1] & wb_busy & AllValid(wb) then
          -- Reinstall from the write-back buffer.
          next_line := wb;
          for s: SectorId do
            next_line.dirty[s] := false;
            if wb.data[s] < written[s] then error "reinstalled an old sector"; endif;
          endfor;
        elsif wb_busy then
          -- Partial copy in the write-back buffer: wait for its write response.
          read_waiting := true;
        elsif fill_busy then
          read_waiting := true;
        else
          fill_busy := true;
          mem_rd := true;
          read_waiting := true;
        endif;
      case OP_EVICT:
        -- The victim choice passes over a line with a fill in flight, or its
        -- write-back would meet the fill's read at AXI.
        if (upd.snap.valid[0] | upd.snap.valid[1]) & !fill_busy then
          if wb_busy & (upd.snap.dirty[0] | upd.snap.dirty[1]) then
            -- The same-line check against the write-back buffer makes the
            -- victim choice pass over a dirty line whose last write-back is
            -- still outstanding.
            skip_evict := true;
          elsif upd.snap.dirty[0] | upd.snap.dirty[1] then
            wb_busy := true;
            wb := upd.snap;
            for s: SectorId do
              if !wb.dirty[s] then
                wb.valid[s] := false;
                undefine wb.data[s];
              endif;
            endfor;
          endif;
          if !skip_evict then ClearLine(next_line); endif;
        endif;
      endswitch;
    endif;

    -- Memory side
    if ev = MEM_READ_DONE then
      if wb_busy then error "line read while its write-back is outstanding"; endif;
      mem_rd := false;
      fill_ready := true;
      for s: SectorId do fill_data[s] := mem[s]; endfor;
    elsif ev = MEM_WRITE_DONE then
      for s: SectorId do
        if wb.valid[s] then mem[s] := wb.data[s]; endif;
      endfor;
      wb_busy := false;
      ClearLine(wb);
    endif;

    -- Tag stage moves on, reading the line now, or the update result when
    -- the update stage holds the same line.
    upd := tag;
    if tag.busy then
      if Forward then
        upd.snap := next_line;
      else
        upd.snap := line;
      endif;
    endif;

    -- Arbitration: a returned fill first, then a waiting read, then new work
    if fill_ready then
      enter.busy := true;
      enter.kind := OP_FILL;
      fill_ready := false;
    elsif read_waiting & !fill_busy & !wb_busy & !(tag.busy & tag.kind = OP_FILL) then
      enter.busy := true;
      enter.kind := OP_READ;
      read_waiting := false;
    elsif inp = IN_WRITE then
      enter.busy := true;
      enter.kind := OP_WRITE;
      enter.sector := WriteSector(next_write);
      enter.value := WriteValue(next_write);
      next_write := next_write + 1;
    elsif inp = IN_READ & !read_waiting & !(tag.busy & tag.kind = OP_READ)
          & !(upd.busy & upd.kind = OP_READ) then
      enter.busy := true;
      enter.kind := OP_READ;
      reads_left := reads_left - 1;
    elsif inp = IN_EVICT then
      enter.busy := true;
      enter.kind := OP_EVICT;
      evicts_left := evicts_left - 1;
    endif;
    line := next_line;
    tag := enter;
    if !tag.busy then undefine tag; tag.busy := false; endif;
    if !upd.busy then undefine upd; upd.busy := false; endif;
  end;
endruleset;

-- The idle cycle is always enabled, so progress is checked as reachability
-- of the end from every state.
liveness "every request finishes" Idle();

invariant "no accepted write lost"
  forall s: SectorId do Current(s) >= written[s] endforall;
