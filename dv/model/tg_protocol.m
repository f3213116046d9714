-- L1, L2 and host message protocol at two CUs, two slices and two lines.
-- Left out to stay within five minutes: atomics and LR/SC, system scope,
-- range operations, one wavefront per context (one epoch counter), one word
-- per line (no byte masks), one sharer group, one stored value per run, one
-- eviction per run (A only before the host release), no read-cache
-- evictions, one place per queue, one invalidation-queue place per slice.
--
-- Line A lives in slice 0 and line B in slice 1. The host writes A in memory,
-- invalidates it and then lets the GPU start. CU0 context 0 stores A and
-- store-releases B, then loads A; CU0 context 1 loads A while A is being
-- written through; CU1 context 0 loads A early, fences after the host
-- release, load-acquires B and loads A. The host then invalidates B and reads
-- it from memory. Loads are checked against the oldest value they may return.

const
  NumCu: 2;
  NumLine: 2;
  NumCtx: 2;
  MaxValue: 2;
  HostValue: 1;
  FirstValue: 2;
  ReqDepth: 1;
  RspDepth: 1;
  InvPlaces: 1;
  MissEntries: 2;
  AckPlaces: 3;
  HostInvals: 1;
  EvictBudget: 1;
  LineA: 0;
  LineB: 1;

type
  CuId: 0..NumCu-1;
  LineId: 0..NumLine-1;
  CtxId: 0..NumCtx-1;
  Value: 0..MaxValue;
  EntryId: 0..MissEntries-1;
  ReqIdx: 0..ReqDepth-1;
  RspIdx: 0..RspDepth-1;
  InvIdx: 0..NumLine*InvPlaces-1;
  AckIdx: 0..AckPlaces-1;

  ReqKind: enum { REQ_READ, REQ_WRITE };
  ReqMsg: record
    kind: ReqKind;
    entry: EntryId;
    value: Value;
  end;
  ReqQueue: record
    count: 0..ReqDepth;
    msg: array [ReqIdx] of ReqMsg;
  end;

  RspKind: enum { RSP_DATA, RSP_ACK };
  RspMsg: record
    kind: RspKind;
    entry: EntryId;
    value: Value;
    ctx: CtxId;
  end;
  RspQueue: record
    count: 0..RspDepth;
    msg: array [RspIdx] of RspMsg;
  end;

  -- L1 of one CU
  ReadLine: record
    valid: boolean;
    value: Value;
  end;
  MissEntry: record
    busy: boolean;
    line: LineId;
    open: boolean;
    install: boolean;
    ctx: CtxId;
  end;
  InvQueue: record
    count: 0..NumLine*InvPlaces;
    line: array [InvIdx] of LineId;
  end;
  L1: record
    rc: array [LineId] of ReadLine;
    miss: array [EntryId] of MissEntry;
    wst: array [LineId] of 0..2;
    invq: InvQueue;
    credit: array [LineId] of 0..InvPlaces;
  end;

  -- One load, acquire or fence of a context
  LoadState: enum { LD_IDLE, LD_WAIT_DATA, LD_WAIT_DRAIN };
  Context: record
    state: LoadState;
    line: LineId;
    acquire: boolean;
    fence: boolean;
    drain: 0..NumLine*InvPlaces;
    value: Value;
    floor: array [LineId] of Value;
  end;

  ProducerStep: enum { P_STORE_A, P_RELEASE, P_WAIT_A, P_WAIT_B, P_LOAD, P_DONE };
  ReaderStep: enum { R_LOAD, R_DONE };
  ConsumerStep: enum { C_EARLY, C_FENCE, C_ACQUIRE, C_LOAD, C_DONE };

  -- Slice (one line each)
  AckKind: enum { ACK_WRITE, ACK_HINV, ACK_BACKINV };
  AckEntry: record
    kind: AckKind;
    cu: CuId;
    ctx: CtxId;
    target: array [CuId] of boolean;
    wait_wb: boolean;
  end;
  Slice: record
    valid: boolean;
    dirty: boolean;
    value: Value;
    sharers: boolean;
    fill_busy: boolean;
    fill_wait: array [CuId] of array [EntryId] of boolean;
    wb_busy: boolean;
    wb_value: Value;
    ack_count: 0..AckPlaces;
    ack: array [AckIdx] of AckEntry;
    hinv_req: boolean;
    hinv_done: boolean;
  end;

  HostStep: enum { H_WRITE, H_INV_A, H_WAIT_A, H_RUN, H_WAIT_INV };

var
  req: array [CuId] of array [CtxId] of array [LineId] of ReqQueue;
  rsp: array [LineId] of array [CuId] of RspQueue;
  l1: array [CuId] of L1;
  ctx: array [CuId] of array [CtxId] of Context;
  slice: array [LineId] of Slice;
  mem: array [LineId] of Value;
  mem_rd: array [LineId] of boolean;

  pstep: ProducerStep;
  rstep: ReaderStep;
  cstep: ConsumerStep;
  pvalue: Value;
  wc_dirty: boolean;
  wc_value: Value;
  outstanding: 0..2;
  acked: array [LineId] of Value;
  evictions: 0..EvictBudget;

  started: boolean;
  hstep: HostStep;
  hline: LineId;
  hexpect: Value;
  hleft: 0..HostInvals;

-- Helpers

function max(a: Value; b: Value): Value;
begin
  if a > b then return a; else return b; endif;
end;

procedure ReqPush(var q: ReqQueue; m: ReqMsg);
begin
  assert q.count < ReqDepth "request queue overflow";
  q.msg[q.count] := m;
  q.count := q.count + 1;
end;

procedure ReqPop(var q: ReqQueue);
begin
  for i: ReqIdx do
    if i < q.count - 1 then q.msg[i] := q.msg[i + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.msg[q.count];
end;

procedure RspPush(var q: RspQueue; m: RspMsg);
begin
  assert q.count < RspDepth "response queue overflow";
  q.msg[q.count] := m;
  q.count := q.count + 1;
end;

procedure RspPop(var q: RspQueue);
begin
  for i: RspIdx do
    if i < q.count - 1 then q.msg[i] := q.msg[i + 1]; endif;
  endfor;
  q.count := q.count - 1;
  undefine q.msg[q.count];
end;

-- A load returns value v to context x of CU c. Only floors that a later load
-- of the same program reads are kept, so that dead history does not split
-- states: the producer checks its own A, the consumer checks A after its
-- early load, its fence and its acquire of B.
procedure Observe(c: CuId; x: CtxId; l: LineId; v: Value; acquire: boolean);
begin
  if l = LineA & x = 0 & (c = 0 | cstep = C_DONE) then
    if v < ctx[c][x].floor[LineA] then
      error "load returned a value older than one it must see";
    endif;
    undefine ctx[c][x].floor[LineA];
  elsif l = LineA & c = 1 & x = 0 then
    ctx[c][x].floor[LineA] := max(ctx[c][x].floor[LineA], v);
  endif;
  -- A := v is released before B := v, so an acquire that sees B sees A too.
  if acquire & l = LineB then
    ctx[c][x].floor[LineA] := max(ctx[c][x].floor[LineA], v);
  endif;
end;

-- Probes accepted from now on no longer hold up a finished drain
procedure ApplyProbe(c: CuId);
var l: LineId;
begin
  l := l1[c].invq.line[0];
  l1[c].rc[l].valid := false;
  undefine l1[c].rc[l].value;
  for e: EntryId do
    if l1[c].miss[e].busy & l1[c].miss[e].line = l then
      l1[c].miss[e].open := false;
      l1[c].miss[e].install := false;
    endif;
  endfor;
  for i: InvIdx do
    if i < l1[c].invq.count - 1 then l1[c].invq.line[i] := l1[c].invq.line[i + 1]; endif;
  endfor;
  l1[c].invq.count := l1[c].invq.count - 1;
  undefine l1[c].invq.line[l1[c].invq.count];
  l1[c].credit[l] := l1[c].credit[l] + 1;
  for x: CtxId do
    if ctx[c][x].state = LD_WAIT_DRAIN & ctx[c][x].drain > 0 then
      ctx[c][x].drain := ctx[c][x].drain - 1;
    endif;
  endfor;
end;

-- Write-through of line l by CU0 context 0
procedure WriteThrough(l: LineId; v: Value);
var m: ReqMsg;
begin
  m.kind := REQ_WRITE;
  m.value := v;
  ReqPush(req[0][0][l], m);
  l1[0].rc[l].valid := false;
  undefine l1[0].rc[l].value;
  for e: EntryId do
    if l1[0].miss[e].busy & l1[0].miss[e].line = l then
      l1[0].miss[e].open := false;
      l1[0].miss[e].install := false;
    endif;
  endfor;
  assert l1[0].wst[l] < 2 "write-status count overflow";
  l1[0].wst[l] := l1[0].wst[l] + 1;
  outstanding := outstanding + 1;
end;

function FreeEntry(c: CuId): boolean;
begin
  return exists e: EntryId do !l1[c].miss[e].busy endexists;
end;

-- A load can issue when its context is idle and it hits, or a miss entry
-- and a request-queue place are free. An acquire always goes to the L2.
function CanLoad(c: CuId; x: CtxId; l: LineId; acquire: boolean): boolean;
begin
  if ctx[c][x].state != LD_IDLE then return false; endif;
  if !acquire & ((c = 0 & x = 0 & l = LineA & wc_dirty) | l1[c].rc[l].valid) then
    return true;
  endif;
  return FreeEntry(c) & req[c][x][l].count < ReqDepth;
end;

procedure IssueLoad(c: CuId; x: CtxId; l: LineId; acquire: boolean);
var e: EntryId;
var m: ReqMsg;
var found: boolean;
begin
  if !acquire & c = 0 & x = 0 & l = LineA & wc_dirty then
    Observe(c, x, l, wc_value, false);
  elsif !acquire & l1[c].rc[l].valid then
    Observe(c, x, l, l1[c].rc[l].value, false);
  else
    found := false;
    for i: EntryId do
      if !found & !l1[c].miss[i].busy then e := i; found := true; endif;
    endfor;
    l1[c].miss[e].busy := true;
    l1[c].miss[e].line := l;
    l1[c].miss[e].open := true;
    -- A read may pass this CU's own unacknowledged write on another context's queue.
    l1[c].miss[e].install := l1[c].wst[l] = 0;
    l1[c].miss[e].ctx := x;
    m.kind := REQ_READ;
    m.entry := e;
    ReqPush(req[c][x][l], m);
    ctx[c][x].state := LD_WAIT_DATA;
    ctx[c][x].line := l;
    ctx[c][x].acquire := acquire;
  endif;
end;

procedure AckPush(s: LineId; k: AckKind; c: CuId; x: CtxId; probe: boolean; skip: boolean;
                  wait_wb: boolean);
var a: AckEntry;
begin
  assert slice[s].ack_count < AckPlaces "ack table overflow";
  a.kind := k;
  if k = ACK_WRITE then
    a.cu := c;
    a.ctx := x;
  endif;
  for t: CuId do
    a.target[t] := probe & !(skip & t = c);
  endfor;
  a.wait_wb := wait_wb;
  slice[s].ack[slice[s].ack_count] := a;
  slice[s].ack_count := slice[s].ack_count + 1;
  slice[s].sharers := false;
end;

function NoTargets(s: LineId; i: AckIdx): boolean;
begin
  return forall t: CuId do !slice[s].ack[i].target[t] endforall;
end;

-- The newest copy of a line in the slice or behind it
function Current(s: LineId): Value;
begin
  if slice[s].valid then return slice[s].value;
  elsif slice[s].wb_busy then return slice[s].wb_value;
  else return mem[s];
  endif;
end;

function Waiters(s: LineId): boolean;
begin
  return exists c: CuId do exists e: EntryId do slice[s].fill_wait[c][e] endexists endexists;
end;

function Quiet(): boolean;
begin
  return pstep = P_DONE & rstep = R_DONE & cstep = C_DONE & hstep = H_RUN & hleft = 0
    & (forall c: CuId do
         (forall x: CtxId do ctx[c][x].state = LD_IDLE endforall)
         & l1[c].invq.count = 0
         & (forall e: EntryId do !l1[c].miss[e].busy endforall)
         & (forall x: CtxId do forall l: LineId do req[c][x][l].count = 0 endforall endforall)
       endforall)
    & (forall s: LineId do
         slice[s].ack_count = 0 & !slice[s].fill_busy & !slice[s].wb_busy & !mem_rd[s]
         & (forall c: CuId do rsp[s][c].count = 0 endforall)
       endforall);
end;

startstate
begin
  for c: CuId do
    for x: CtxId do
      for l: LineId do
        req[c][x][l].count := 0;
      endfor;
      ctx[c][x].state := LD_IDLE;
      ctx[c][x].acquire := false;
      ctx[c][x].fence := false;
      undefine ctx[c][x].floor;
    endfor;
    for l: LineId do
      l1[c].rc[l].valid := false;
      l1[c].wst[l] := 0;
      l1[c].credit[l] := InvPlaces;
    endfor;
    for e: EntryId do
      l1[c].miss[e].busy := false;
    endfor;
    l1[c].invq.count := 0;
  endfor;
  for s: LineId do
    for c: CuId do
      rsp[s][c].count := 0;
      for e: EntryId do
        slice[s].fill_wait[c][e] := false;
      endfor;
    endfor;
    slice[s].valid := false;
    slice[s].dirty := false;
    slice[s].sharers := false;
    slice[s].fill_busy := false;
    slice[s].wb_busy := false;
    slice[s].ack_count := 0;
    slice[s].hinv_req := false;
    slice[s].hinv_done := false;
    mem[s] := 0;
    mem_rd[s] := false;
    acked[s] := 0;
  endfor;
  evictions := EvictBudget;
  ctx[1][0].floor[LineA] := 0;
  pstep := P_STORE_A;
  rstep := R_LOAD;
  cstep := C_EARLY;
  pvalue := FirstValue;
  wc_dirty := false;
  outstanding := 0;
  started := false;
  hstep := H_WRITE;
  hleft := HostInvals;
end;

-- Host

rule "host writes A in memory"
  hstep = H_WRITE
==>
begin
  mem[LineA] := HostValue;
  hstep := H_INV_A;
end;

rule "host invalidates A"
  hstep = H_INV_A
==>
begin
  slice[LineA].hinv_req := true;
  hstep := H_WAIT_A;
end;

rule "host releases to the GPU"
  hstep = H_WAIT_A & slice[LineA].hinv_done
==>
begin
  slice[LineA].hinv_done := false;
  started := true;
  hstep := H_RUN;
end;

alias l: LineB do
  rule "host invalidates B to read it"
    hstep = H_RUN & hleft > 0
  ==>
  begin
    hline := l;
    hexpect := acked[l];
    slice[l].hinv_req := true;
    hstep := H_WAIT_INV;
    hleft := hleft - 1;
  end;
endalias;

rule "host reads memory after the acknowledgment"
  hstep = H_WAIT_INV & slice[hline].hinv_done
==>
begin
  slice[hline].hinv_done := false;
  if mem[hline] < hexpect then
    error "host read memory without an acknowledged GPU write";
  endif;
  undefine hline;
  undefine hexpect;
  hstep := H_RUN;
end;

-- Producer, CU0 context 0

rule "store A into the write cache"
  started & pstep = P_STORE_A
==>
begin
  wc_dirty := true;
  wc_value := pvalue;
  ctx[0][0].floor[LineA] := pvalue;
  pstep := P_RELEASE;
end;

rule "write cache evicts A before the release"
  pstep = P_RELEASE & wc_dirty & req[0][0][LineA].count < ReqDepth
==>
begin
  WriteThrough(LineA, wc_value);
  wc_dirty := false;
  undefine wc_value;
end;

rule "release writes A through and waits"
  pstep = P_RELEASE & (!wc_dirty | req[0][0][LineA].count < ReqDepth)
==>
begin
  if wc_dirty then
    WriteThrough(LineA, wc_value);
    wc_dirty := false;
    undefine wc_value;
  endif;
  pstep := P_WAIT_A;
end;

rule "release done, store B through"
  pstep = P_WAIT_A & outstanding = 0 & req[0][0][LineB].count < ReqDepth
==>
begin
  WriteThrough(LineB, pvalue);
  pstep := P_WAIT_B;
end;

rule "store-release of B acknowledged"
  pstep = P_WAIT_B & outstanding = 0
==>
begin
  if pvalue = MaxValue then
    pstep := P_LOAD;
  else
    pvalue := pvalue + 1;
    pstep := P_STORE_A;
  endif;
end;

rule "producer loads its own A"
  pstep = P_LOAD & CanLoad(0, 0, LineA, false)
==>
begin
  pstep := P_DONE;
  IssueLoad(0, 0, LineA, false);
end;

-- Reader on the producer's CU, CU0 context 1

-- The reader loads A around the producer's write-through of A, the window
-- in which its read can pass the write.
rule "reader loads A"
  rstep = R_LOAD & (pstep = P_RELEASE | pstep = P_WAIT_A) & CanLoad(0, 1, LineA, false)
==>
begin
  rstep := R_DONE;
  IssueLoad(0, 1, LineA, false);
end;

rule "reader missed its window"
  rstep = R_LOAD & pstep != P_STORE_A & pstep != P_RELEASE & pstep != P_WAIT_A
==>
begin
  rstep := R_DONE;
end;

-- Consumer, CU1 context 0

-- The early load runs before the host release, so A may be cached stale.
rule "consumer loads A early"
  cstep = C_EARLY & !started & CanLoad(1, 0, LineA, false)
==>
begin
  cstep := C_FENCE;
  IssueLoad(1, 0, LineA, false);
end;

rule "consumer missed the early load"
  cstep = C_EARLY & started
==>
begin
  cstep := C_FENCE;
end;

rule "consumer fences after the host release"
  cstep = C_FENCE & started & ctx[1][0].state = LD_IDLE
==>
begin
  ctx[1][0].state := LD_WAIT_DRAIN;
  ctx[1][0].fence := true;
  ctx[1][0].drain := l1[1].invq.count;
  cstep := C_ACQUIRE;
end;

rule "consumer load-acquires B"
  cstep = C_ACQUIRE & CanLoad(1, 0, LineB, true)
==>
begin
  cstep := C_LOAD;
  IssueLoad(1, 0, LineB, true);
end;

rule "consumer loads A"
  cstep = C_LOAD & CanLoad(1, 0, LineA, false)
==>
begin
  cstep := C_DONE;
  IssueLoad(1, 0, LineA, false);
end;

rule "acquire or fence drained"
  exists c: CuId do exists x: CtxId do
    ctx[c][x].state = LD_WAIT_DRAIN & ctx[c][x].drain = 0 endexists endexists
==>
begin
  for c: CuId do
    for x: CtxId do
      if ctx[c][x].state = LD_WAIT_DRAIN & ctx[c][x].drain = 0 then
        if ctx[c][x].fence then
          ctx[c][x].floor[LineA] := max(ctx[c][x].floor[LineA], HostValue);
        else
          Observe(c, x, ctx[c][x].line, ctx[c][x].value, true);
        endif;
        ctx[c][x].state := LD_IDLE;
        ctx[c][x].fence := false;
        ctx[c][x].acquire := false;
        undefine ctx[c][x].line;
        undefine ctx[c][x].drain;
        undefine ctx[c][x].value;
      endif;
    endfor;
  endfor;
end;

-- L1 housekeeping


ruleset c: CuId do
  rule "invalidation queue applies its head"
    l1[c].invq.count > 0
  ==>
  begin
    ApplyProbe(c);
  end;
endruleset;

-- Responses at the L1

ruleset s: LineId; c: CuId do
  rule "L1 takes a response"
    rsp[s][c].count > 0
  ==>
  var m: RspMsg;
  var e: EntryId;
  var x: CtxId;
  begin
    m := rsp[s][c].msg[0];
    RspPop(rsp[s][c]);
    if m.kind = RSP_DATA then
      e := m.entry;
      if !l1[c].miss[e].busy | l1[c].miss[e].line != s then
        error "read data for a miss entry that is not waiting for it";
      endif;
      x := l1[c].miss[e].ctx;
      if ctx[c][x].state != LD_WAIT_DATA | ctx[c][x].line != s then
        error "read data for a context that is not waiting";
      endif;
      if ctx[c][x].acquire then
        -- Probes already queued were accepted before this data returned.
        ctx[c][x].state := LD_WAIT_DRAIN;
        ctx[c][x].drain := l1[c].invq.count;
        ctx[c][x].value := m.value;
      else
        Observe(c, x, s, m.value, false);
        ctx[c][x].state := LD_IDLE;
        undefine ctx[c][x].line;
      endif;
      if l1[c].miss[e].install then
        l1[c].rc[s].valid := true;
        l1[c].rc[s].value := m.value;
      endif;
      l1[c].miss[e].busy := false;
      undefine l1[c].miss[e].line;
      undefine l1[c].miss[e].open;
      undefine l1[c].miss[e].install;
      undefine l1[c].miss[e].ctx;
    else
      if c != 0 | m.ctx != 0 | outstanding = 0 | l1[c].wst[s] = 0 then
        error "write acknowledgment with no write outstanding";
      endif;
      outstanding := outstanding - 1;
      l1[c].wst[s] := l1[c].wst[s] - 1;
      acked[s] := pvalue;
    endif;
  end;
endruleset;

-- Slice request processing

ruleset c: CuId; x: CtxId; s: LineId do
  rule "slice takes a request"
    req[c][x][s].count > 0
    & (req[c][x][s].msg[0].kind = REQ_WRITE -> slice[s].ack_count < AckPlaces)
    & (req[c][x][s].msg[0].kind = REQ_READ & (slice[s].valid | slice[s].wb_busy)
       -> rsp[s][c].count < RspDepth)
  ==>
  var m: ReqMsg;
  var r: RspMsg;
  begin
    m := req[c][x][s].msg[0];
    ReqPop(req[c][x][s]);
    if m.kind = REQ_READ then
      if !slice[s].valid & slice[s].wb_busy then
        -- Reinstall from the write-back buffer instead of reading memory.
        slice[s].valid := true;
        slice[s].dirty := false;
        slice[s].value := slice[s].wb_value;
      endif;
      if slice[s].valid then
        r.kind := RSP_DATA;
        r.entry := m.entry;
        r.value := slice[s].value;
        RspPush(rsp[s][c], r);
        slice[s].sharers := true;
      else
        slice[s].fill_wait[c][m.entry] := true;
        if !slice[s].fill_busy then
          if slice[s].wb_busy then error "line read while its write-back is outstanding"; endif;
          slice[s].fill_busy := true;
          mem_rd[s] := true;
        endif;
      endif;
    else
      -- A write merges at once, also under a fill or write-back of its line.
      slice[s].valid := true;
      slice[s].dirty := true;
      slice[s].value := m.value;
      AckPush(s, ACK_WRITE, c, x, slice[s].sharers, true, false);
    endif;
  end;
endruleset;

ruleset s: LineId; c: CuId; e: EntryId do
  rule "slice serves a read that waited for the fill"
    slice[s].fill_wait[c][e] & !slice[s].fill_busy & rsp[s][c].count < RspDepth
  ==>
  var r: RspMsg;
  begin
    if !slice[s].valid then error "fill done but line not valid"; endif;
    r.kind := RSP_DATA;
    r.entry := e;
    r.value := slice[s].value;
    RspPush(rsp[s][c], r);
    slice[s].sharers := true;
    slice[s].fill_wait[c][e] := false;
  end;
endruleset;

ruleset s: LineId do
  rule "memory returns a fill"
    mem_rd[s]
  ==>
  begin
    mem_rd[s] := false;
    slice[s].fill_busy := false;
    -- The fill writes only sectors that are still invalid.
    if !slice[s].valid then
      slice[s].valid := true;
      slice[s].dirty := false;
      slice[s].value := mem[s];
    endif;
  end;

  rule "memory completes a write-back"
    slice[s].wb_busy
  ==>
  begin
    if mem_rd[s] then error "line written while a read is outstanding"; endif;
    mem[s] := slice[s].wb_value;
    slice[s].wb_busy := false;
    undefine slice[s].wb_value;
    for i: AckIdx do
      if i < slice[s].ack_count then slice[s].ack[i].wait_wb := false; endif;
    endfor;
  end;

  -- A is evicted only before the host release, where a back-invalidation can
  -- race the host invalidation; B at any time.
  rule "slice evicts its line"
    evictions > 0 & (s = LineB | !started) & slice[s].valid & !slice[s].fill_busy & !Waiters(s) & !(slice[s].dirty & slice[s].wb_busy)
    & (slice[s].sharers -> slice[s].ack_count < AckPlaces)
  ==>
  begin
    evictions := evictions - 1;
    if slice[s].dirty then
      slice[s].wb_busy := true;
      slice[s].wb_value := slice[s].value;
    endif;
    if slice[s].sharers then
      AckPush(s, ACK_BACKINV, 0, 0, true, false, false);
    endif;
    slice[s].valid := false;
    slice[s].dirty := false;
    undefine slice[s].value;
  end;

  rule "slice starts a host invalidation"
    slice[s].hinv_req & !slice[s].fill_busy & !Waiters(s) & !(slice[s].dirty & slice[s].wb_busy)
    & slice[s].ack_count < AckPlaces
  ==>
  var wrote: boolean;
  begin
    wrote := slice[s].valid & slice[s].dirty;
    if wrote then
      slice[s].wb_busy := true;
      slice[s].wb_value := slice[s].value;
    endif;
    -- A write-back already under way must also land before the acknowledgment.
    AckPush(s, ACK_HINV, 0, 0, slice[s].sharers, false, slice[s].wb_busy);
    slice[s].valid := false;
    slice[s].dirty := false;
    undefine slice[s].value;
    slice[s].hinv_req := false;
  end;
endruleset;

-- Probes and acknowledgments

ruleset s: LineId; i: AckIdx; c: CuId do
  rule "probe accepted by an invalidation queue"
    i < slice[s].ack_count & slice[s].ack[i].target[c] & l1[c].credit[s] > 0
  ==>
  begin
    l1[c].credit[s] := l1[c].credit[s] - 1;
    l1[c].invq.line[l1[c].invq.count] := s;
    l1[c].invq.count := l1[c].invq.count + 1;
    slice[s].ack[i].target[c] := false;
  end;
endruleset;

ruleset s: LineId; i: AckIdx do
  rule "acknowledgment leaves the table"
    i < slice[s].ack_count & NoTargets(s, i) & !slice[s].ack[i].wait_wb
    & (forall j: AckIdx do j < i -> NoTargets(s, j) endforall)
    & (slice[s].ack[i].kind = ACK_WRITE -> rsp[s][slice[s].ack[i].cu].count < RspDepth)
  ==>
  var r: RspMsg;
  begin
    if slice[s].ack[i].kind = ACK_WRITE then
      r.kind := RSP_ACK;
      r.ctx := slice[s].ack[i].ctx;
      RspPush(rsp[s][slice[s].ack[i].cu], r);
    elsif slice[s].ack[i].kind = ACK_HINV then
      if slice[s].hinv_done then error "second host invalidation acknowledgment"; endif;
      slice[s].hinv_done := true;
    endif;
    for j: AckIdx do
      if j >= i & j < slice[s].ack_count - 1 then slice[s].ack[j] := slice[s].ack[j + 1]; endif;
    endfor;
    slice[s].ack_count := slice[s].ack_count - 1;
    undefine slice[s].ack[slice[s].ack_count];
  end;
endruleset;

-- Properties

invariant "credits match the invalidation queue"
  forall c: CuId do
    l1[c].invq.count + l1[c].credit[LineA] + l1[c].credit[LineB] = NumLine * InvPlaces
  endforall;

invariant "no acknowledged write lost"
  forall s: LineId do
    Current(s) >= acked[s]
  endforall;

invariant "a clean L2 line matches what is behind it"
  forall s: LineId do
    (slice[s].valid & !slice[s].dirty & !(s = LineA & !started))
    -> slice[s].value = (slice[s].wb_busy ? slice[s].wb_value : mem[s])
  endforall;

-- The programs are finite, so a state other than the end in which nothing
-- can fire is a deadlock. The end itself stutters here.
rule "everything finished"
  Quiet()
==>
begin
end;
