Verification
============

The block is checked at three levels. Unit benches in ``dv/unit`` drive the
units that carry most of the state, the top-level testbench in ``dv/tb``
runs the compute-unit, memory and host models against the reference model,
and ``make formal`` proves shared blocks, the write-tracking FIFO and the
memory ID table at small sizes with SymbiYosys. This page lists the proofs
and the tests of the downstream shares, of slice isolation and of one
wavefront's synchronization and coherence. The other
tests are listed in ``dv/tests`` and described in the README.

Formal proofs
-------------

Each proof runs on a harness in ``formal/`` that instantiates the unit and
states its properties as one-expression assertions, which is what the Yosys
front end accepts. The same properties are also written as concurrent
assertions in the unit or its bench, so Verilator checks them in every
simulation. ``formal/proofs.txt`` lists the tasks, and a task that fails, times
out or ends undecided fails the target, and each task has four minutes. The
whole target takes two to three minutes with two jobs.

Most harnesses follow one pattern. The environment is reset in the first cycle
only, a reference count follows the handshakes, and one entry picked by a free
input (``mark_i``) is tracked with the number of entries ahead of it. When that
number reaches zero the entry must be the one that leaves, with its payload.
Because the marked entry can be any entry, this proves order, loss and
duplication for all of them. Where a unit bench checks the same properties, it
takes the reference state from the same module in ``formal/`` as the harness
(``tg_xbar_req_track``, ``tg_l2_excl_reads`` and ``tg_l1wr_track_markers``).
In the crossbar bench a pushed flit is marked with a chance of one in eight
whenever no flit is marked.

.. list-table::
   :header-rows: 1
   :widths: 14 16 40 12 18

   * - unit
     - sizes
     - properties
     - method
     - concurrent form
   * - ``tg_fifo``, register build
     - depth 5 and 4, 4-bit payload
     - A marked entry leaves in order with its data and is still inside until
       then. Ready, valid and count are exact.
     - unbounded (PDR)
     - ``FifoHeadInOrder``, ``FifoFullExact``, ``FifoEmptyExact`` and
       ``FifoCountExact`` in ``tb_fifo``
   * - ``tg_fifo``, RAM build
     - depth 16, payload of 257 bits checked on 4
     - The same, except that the output valid may lag an entry by one cycle.
     - unbounded (4-induction)
     - ``RamFifoHeadInOrder``, ``RamFifoFullExact``, ``RamFifoCountExact`` and
       ``RamFifoEmptyLag`` in ``tb_fifo_ram``
   * - ``tg_rr_arb``
     - 4 and 5 requesters
     - The grant is one-hot and requested, valid and index match it, and a
       steady requester waits at most ``N - 1`` takes.
     - unbounded (PDR)
     - ``RrGrantOneHot``, ``RrGrantSubsetOfReq``, ``RrValidExact``,
       ``RrIndexMatches`` and ``RrWaitBound`` in the unit
   * - ``tg_wrr_arb``
     - 3 and 4 requesters, weights of 2 bits
     - The grant is one-hot and requested, and valid and index match it.
     - unbounded (PDR)
     - ``WrrGrantOneHot``, ``WrrGrantSubsetOfReq``, ``WrrValidExact`` and
       ``WrrIndexMatches`` in the unit
   * - ``tg_wrr_arb``, wait bound
     - 3 requesters, weights of 2 bits
     - A steady requester waits at most ``(N - 1) * (2^W - 1)`` takes, 6 here.
     - unbounded (PDR)
     - ``WrrWaitBound`` in the unit
   * - ``tg_mem_idpool``
     - 4 and 8 IDs
     - An offered ID is not held, the busy map equals the held IDs, and the
       free flag is exact from the second cycle after reset.
     - unbounded (PDR)
     - ``IdPoolOfferFree``, ``IdPoolAllocMarksBusy``, ``IdPoolFreeClearsBusy``
       and ``IdPoolAvailExact`` in the unit
   * - ``tg_l1wr_track``
     - 2 contexts, 16 places each, 4 write-cache lines, 1 generation bit
     - A marked record leaves its context's FIFO in order with its contents
       and is still inside until then. The count is exact and never passes
       16. A popped live line is handed out with its index, and nothing else
       is. A marker is placed alone, only when requested and once per
       release, and leaves only while placed. Lines done is raised exactly when
       every line of the context that was pending as the marker left has gone.
       A releasing context with records pops at least every ``NumCtx`` cycles.
       Every walker result is the context's head record.
     - unbounded (5-induction)
     - ``TrackTwin*`` in ``tb_l1wr_track``, at 16 contexts, 64 places and 32
       lines
   * - ``tg_l1wr_track``, cover
     - as above
     - A marked line is handed out, a record of a line gone is dropped, a
       release finishes, and a FIFO fills.
     - cover, depth 19
     - coverage counts checked at the end of ``tb_l1wr_track``
   * - ``tg_mem_ids``
     - 4 pool IDs, 2 slices, 1 hash bit, so 4 exclusive IDs
     - An issued AXI ID is not held by any burst in flight and has the right
       form. A response gives the pool ID and owner of the burst that holds
       its ID and is routed to that burst's slice a cycle later. Completions
       are reported only for finished bursts, with their context, line and
       error, and one is offered whenever a burst has finished. An exclusive
       slot is busy from its pick until a cycle after its burst completes.
     - unbounded (PDR)
     - ``IdsExclIdUnique``, ``IdsRspEntryMatchesId``, ``IdsRouteToIssuer``,
       ``RspOfBusyId`` and ``DoneOfBusyId`` in the unit, run by ``tb_tg_mem``
   * - ``tg_wfq``
     - 4 contexts, weights of 2 bits, 9-bit times, 4 per beat at weight 1,
       ahead limit 32
     - A grant goes to an eligible context, is one-hot and matches its index,
       and a granted pick still holds its context's time.
     - unbounded (PDR)
     - ``WfqGrantEligible``, ``WfqGrantOneHot``, ``WfqGrantIndex`` and
       ``WfqGrantFresh`` in the unit
   * - ``tg_wfq``, span
     - as above
     - Every time stays within the span around the scheduler's time, which
       never moves back. A context that is not eligible is at most one
       quantum behind it. The pick is the lowest time among the contexts
       eligible at its sample, the lowest index on a tie.
     - bounded, 20 cycles from reset
     - ``WfqSpanLow``, ``WfqSpanHigh``, ``WfqNowMonotonic`` and
       ``WfqIdleFloor`` in the unit, and the minimum in ``tb_wfq``
   * - ``tg_xbar_queue``
     - 2 lists, 3 places, 1-bit payload and route
     - A marked flit leaves its list in order with its payload and is still
       inside until then. Its route and last flag are shown at the head when
       it is the head, and its route is the next route when one flit is ahead
       of it. Counts, message readiness and next readiness are exact.
     - unbounded (PDR)
     - ``XbarMarkedInOrder`` in ``tg_xbar_req_check``, and
       ``QueueTotalMatchesLists`` and ``QueueNoFlitLost`` in the unit
   * - ``tg_xbar_req``, allocator
     - 2 L1s, 2 slices, 2 contexts, each list held by a four-flit stand-in
     - Every pop reaches the output FIFO of its head's slice in the next
       cycle with the head's flit, and every FIFO push comes from such a pop,
       one per slice. The FIFO has room for it, only whole messages are
       popped, and the beats of a message enter the FIFO with nothing between
       them.
     - unbounded (3-induction)
     - ``XbarPopReachesSlice`` and ``XbarPushFromPop`` in
       ``tg_xbar_req_check``, ``ReqOutFifoRoom`` and ``ReqBeatsBackToBack``
       in the unit, and ``QueuePopWholeMessage`` in ``tg_xbar_queue``
   * - ``tg_xbar_req``, cover
     - as above
     - Both inputs pop in one cycle, a two-beat message enters one FIFO while
       the other slice takes a flit, a FIFO is full, and a list holds four
       flits.
     - cover, depth 16
     - the count of marked flits that ``tg_xbar_req_check`` prints, which
       must not be zero
   * - ``tg_xbar_req``, output FIFO
     - ``tg_fifo`` register build, depth 3, 4-bit payload
     - As for ``tg_fifo`` above, at the depth of the slice outputs.
     - unbounded (PDR)
     - as for ``tg_fifo``
   * - ``tg_xbar_req``, whole path
     - 2 L1s, 2 slices, 2 contexts, the unit's 64-flit queues, 1-bit lines
       and payload
     - A marked flit of one L1, context and slice leaves at its slice in
       order with its whole flit and is still inside until then. No flit
       leaves that was not sent, every flit leaves at its own slice, and the
       second beat of a message follows the first at once.
     - bounded, 10 cycles from reset
     - ``XbarMarkedInOrder``, ``XbarMarkedInside`` and ``XbarFlitWasSent`` in
       ``tg_xbar_req_check``, and ``ReqFlitToOwnSlice`` and
       ``ReqBeatsBackToBack`` in the unit
   * - ``tg_xbar_req``, wait bound
     - allocator instance, slices that take every flit and stall nothing
     - A ready head is popped within 24 cycles. This fails (see below).
     - bounded, 32 cycles from reset
     - ``XbarReadyHeadPops`` in ``tg_xbar_req_check``, with a bound for the
       full size
   * - ``tg_l2_excl``
     - 2 staging buffers, as built
     - Two buffers whose lines share an exclusive ID are never in their
       pairs at once. The exclusive write of an atomic starts only after its
       exclusive read came back EXOKAY in every beat of the same attempt, an
       ``LR`` never writes, a read or write at the port belongs to a buffer
       in that step, and a write burst keeps the port to its last beat.
     - unbounded (4-induction)
     - ``L2ExclOneIdAtATime``, ``L2ExclWriteAfterExokay`` and
       ``L2ExclWriteBurstOwner`` in the unit, and ``ExclWriteAfterExokay``,
       ``ExclWriteOfBusy`` and ``ExclReadOfBusy`` in ``tg_l2_excl_check``
   * - ``tg_l2_excl``, cover
     - as above
     - A buffer waits while another holds its exclusive ID, two buffers with
       different IDs overlap, and a write follows an EXOKAY read.
     - cover, depth 16
     - the count of checked write cycles that ``tg_l2_excl_check`` prints

Notes on the harnesses
~~~~~~~~~~~~~~~~~~~~~~

The two arbiter harnesses share ``tg_arb_wait_formal``, which holds the
reset assumption and counts the takes a steady requester loses. The
weighted one saturates its counters one past the bound.

The RAM build of ``tg_fifo``, the tracking FIFO and the ID table read the
unit's own state through hierarchical names. For the induction proofs these
reads are lemmas that start the proof only from reachable states. In the RAM
build of ``tg_fifo``, the RAM, the read in flight and the output queue add up
to the count, the pointers agree with their counts, and the marked entry's
payload sits where its position says. In the tracking FIFO, the record in the
register file at the marked position is the marked record, exactly one
marker is inside while the context's marker is queued, the read pointer is
at the head or one past it with the head's read in flight, and the harness's
marker states match the unit's.

The tracking FIFO and the ID table take their sizes from the packages, so
their proofs read small packages of their own (``tg_track_pkg_formal.sv``,
``tg_ids_pkg_formal.sv`` and ``tg_ids_mem_pkg_formal.sv``) in place of
``tg_pkg`` and ``tg_mem_pkg``. These hold only the constants, types and
functions that the unit uses, with the same definitions and smaller values.
The tracking FIFO needs at least 16 places per context, because eight
records share a register-file word.

The environment of each proof is stated as assumptions in its harness. The
tracking FIFO gets no push into a context with 15 or more records, because
the write cache keeps a place for the marker. The ID table gets an exclusive
pick only on a free slot, an exclusive issue only after its pick, and
responses only for bursts in flight, with IDs of the form it issued.

The request crossbar keeps 64 places per input in a constant, which the
solvers cannot unroll far, so we prove its order in three parts. The queue
proof shows that each list gives out its flits in order with the right route
and last flag. The allocator proof replaces each list with a stand-in
(``tg_xbar_queue_model_formal.sv``) that has the outputs the queue proof
shows, and proves that each pop lands, one cycle later, in the output FIFO of
its head's slice with that flit. The FIFO proof at depth 3 keeps that order up
to the slice. Because an input pops one flit per cycle and always its list's
head, the flits of one L1, context and slice reach the slice in the order
they were sent. The bounded run of the whole unit, with its own queues,
checks the same chain end to end for 10 cycles. Its package
(``tg_xbar_pkg_formal.sv``) narrows the flit to source, context, line, beat,
last flag and one data bit.

The stand-in holds four flits per list, and a push beyond that is assumed
away. On the L1 side, a message has one or two beats on one line, the second
beat comes in the cycle after the first is taken, the source field is the
L1's number and the weights hold still. The allocator's induction reads the
unit's locks, the stand-in lists and the FIFO counts through hierarchical
names, and its lemmas tie the input and output locks together, keep the
second beat of a started message at the head of its list, and give every list
the shape those L1 rules leave in it.

The wait bound fails. The run finds a ready head that is not popped for 24
cycles while both slices take every flit. With the bound raised to 31 and to
40 (depths 44 and 52) it still fails, each time near the end of the run, so
the wait seems to grow with the run rather than stop at a bound. In the
31-cycle counterexample the weights are 3 for context 0 and
1 for context 1, both L1s send one- and two-beat messages of both contexts,
and the head of context 1 at L1 0 is bound for slice 1. Slice 1 picks that
head only in cycles in which L1 0 is locked on, or is starting, a two-beat
message of context 0 to slice 0, so each of those proposals is dropped and
the turn of context 1 is spent. In the other turns of context 1 the input
pointer, which all contexts share, points at L1 1. At full size
``XbarReadyHeadPops`` uses the bound of a fair allocator, about 29,000
cycles, so simulation does not catch the case.

The exclusive pair proof runs on the unit as built, because it has only two
staging buffers. The slice arms only an idle buffer, and memory answers only
a read or write burst that the port has taken, which the harness tracks per
buffer. Everything else, the line data and the other memory traffic among
it, is left free. The lemmas place every buffer in its read or write step
at exactly one point of the port (waiting, taken, or its last beat in the
response register) and tie the harness's record of EXOKAY beats to the
unit's error flags.

The span of ``tg_wfq`` is only bounded. PDR ran for 10 minutes at 9 bits and
for 20 minutes at 8 bits without an answer, probably because the span holds
only together with the pick's minimum and the two grants in flight. Every comparison and update in
the unit works on differences, so its behaviour does not depend on where
the times start, and the times already wrap below zero in the first cycles
(a context pulled up to one quantum behind a time of zero). A bounded run
from reset therefore covers the wrapped cases. ``tb_wfq`` checks the same
assertions at full size over 1.5 million cycles and 24 wraps of the 25-bit
times. The ``grant_late`` and ``span_late`` tasks repeat both proofs with the
accept and charge ports registered, as the slices use the unit.

The walker bound of ``NumCtx`` cycles is proven only at two contexts, where
it is exact (2 cycles). At 16 contexts the bench checks the same bound and
has seen at most 13 cycles.

Downstream shares and slice isolation
-------------------------------------

These tests look only at the CU, AXI and APB ports, apart from the slice
input places that ``iso_wide_cas_release_pools`` counts inside each slice,
because no port shows them. Each context works in
its own address range, so every AXI burst is charged to a context by its
address, a read through the AR that asked for it and a write through the AW
order of its port. Every test counts the case it is about (saturation, a held
context, full pools) and fails if the case did not happen.

The share tests run sixteen contexts at weights 1 to 4 (``ctx % 4 + 1``)
with ``MISS_CAP`` at its reset value. Every context offers the same stream,
so only the block can make the shares differ. A reader loads new lines, one
lane per load, and a writer stores new lines in streaming mode. The tests bin
the beats of each context into 1,000-cycle bins over a span of 40,000 cycles
and judge every 20,000-cycle window that starts at a bin, 21 windows in all.
A context passes a window when its bytes are within 5% of its weight's part
of the bytes of its channel, the read bytes for readers and the written
bytes for writers. Per context they print the mean and worst share over the
windows, the line requests in flight at the CU ports, the reads in flight at
AXI, the mean round trip of a line at the CU port (from the transfer of
its line request to its response beat) and of an instruction from its first
transfer, the longest time from an AR to the response of its load, the part of the span in which the context had a
request waiting (an instruction held back at a CU, or a load without its
AR, or a store without its acknowledgment), and the ``STALL`` counter over
the span, and every context's share in every window. Note that the CU model offers a context whose ready bit is low
only when no other context on that CU can go, so ``STALL`` stays far below
the waiting figure. Memory answers in exactly 200 cycles with no
backpressure. Every test also fails when a context that should saturate had
a request waiting in less than 90% of the span, or when a load took more
than ``2L + 96`` cycles from its AR to its response.

The contexts are placed on the CUs in one of three layouts:

============ ======================================================================= ================================
layout       CU k runs                                                               loads in flight per context, CU
============ ======================================================================= ================================
mixed        contexts ``4 * (k % 4)`` to ``4 * (k % 4) + 3``, one of each weight      16
all          all sixteen contexts                                                    8
one weight   the four contexts of weight ``k % 4 + 1``                               16
============ ======================================================================= ================================

In the first two every context runs on four or sixteen CUs and every CU
carries a sixteenth of the memory bandwidth, 8 bytes per cycle, which is
within what its miss entries can carry. In the third a CU of weight-4
contexts would have to carry 12.8 bytes per cycle. A CU carries at most its
usable miss entries times 128 bytes over the miss round trip, and with four
active contexts it may use 20 entries (32, less one held in reserve for each
of the twelve idle contexts), so at the 270 cycles of these tests that is
about 9.5 bytes per cycle. That layout is held to the same 5% as the other
two, and it is a known failure (see "Known issues in detail").

.. list-table::
   :header-rows: 1
   :widths: 24 7 43 26

   * - test
     - size
     - traffic
     - passes when
   * - ``target_bandwidth_share_mixed``
     - full
     - Sixteen readers in the mixed layout.
     - Every context is within 5% in every window.
   * - ``target_bandwidth_share_all``
     - full
     - Sixteen readers in the all layout.
     - Every context is within 5% in every window.
   * - ``target_bandwidth_share_write``
     - full
     - The all layout. Contexts 0 to 7 read in L2 ways 0 to 7. Contexts 8 to
       15 write, each into an L2 way of its own, so that once its way is
       full every store evicts one of the writer's own dirty lines. The
       writers start alone, so that the readers do not slow the fill. The
       readers start once every writer has stored 256 lines more than its
       way holds (at most 12,000 cycles), and the span starts 2,000 cycles
       later. Context 12 stores one word to
       each of 32 lines, so each of its write-backs has one word strobed in
       four beats.
     - Every reader is within 5% of its share of the R bytes and every
       writer, context 12 included, of the W bytes, 32 per beat whatever the
       strobes, in every window.
   * - ``target_bandwidth_share_one_weight_per_cu``
     - full
     - Sixteen readers in the one-weight layout.
     - Every context is within 5% in every window.
   * - ``target_bandwidth_share_evict``
     - full, mid
     - The all layout, with at most six instructions in flight per
       wavefront. Contexts 0 to 7 keep the reset ``WAY_MASK`` and load the
       32 words of one new line per instruction. Contexts 8 to 15 store
       whole new lines in write-through mode, each into the L2 way of its
       own number (``WAY_MASK`` of ``1 << c``). Bits 13:7 of a context's
       line n are the low seven bits of n and bits 16:14 are zero, so every
       context's lines fall in sixteen set indexes of each slice. The
       writers' ways fill at once, and the readers' misses evict the
       writers' dirty lines, each victim needing a general write-back
       entry. Readers and writers start together, and the span starts
       1,000 cycles later.
     - Every reader is within 5% of its share of the R bytes and every
       writer of the W bytes, in every window. The mid row runs the same
       test on 4 CUs and 2 slices as a quicker check.
   * - ``target_bandwidth_share_evict_gather``
     - full, mid
     - The layout of ``target_bandwidth_share_evict``, but every reader
       load is a gather whose lane k reads one word of the context's line
       n + k. Line n of context c has the line number (byte address >> 7)
       ``0x300_0000 | c << 20 | (n >> 7) << 10 | (n & 15) << 3 | (n >> 4) & 7``,
       so the set index is n & 15 and each group of 128 lines covers those
       sixteen sets in every slice. A write-back of a writer's line is
       counted as a reader's dirty victim when every other line that writer
       stored to the same slice and set has been written back already,
       because only the writer and the readers allocate in its way, and a
       store of the writer can reach the slice after a later one of another
       CU.
     - Every reader is within 5% of its share of the R bytes and every
       writer of the W bytes, in every window, and in every window the
       counted dirty victims are at least 1% of the lines the readers
       read. The mid row is a quicker check on 4 CUs and 2 slices.
   * - ``target_share_wide_cas_release``
     - full
     - The all layout without context 0 (weight 1), which instead runs up
       to eight compare-and-swaps with ``rel`` at device scope on CU 0, one
       at a time and 500 to 1,500 cycles apart. Each covers the 32 words of
       a new line, so it needs four miss entries at once and leaves as four
       chunks.
     - Every compare-and-swap completes within its synchronization bound,
       and at least four of them had every other context waiting in at
       least 90% of their cycles. With all sixteen contexts in flight
       ``R`` is 40, and ``N + K + a`` is 4.
   * - ``target_share_release_every_line``
     - full
     - The layout of ``target_bandwidth_share_write``, with two changes.
       Context 8 (weight 1) runs two wavefronts per CU and, once its way is
       full, stores every second line with a store-release at device scope,
       so each release waits for the line stored before it. Context 12
       stores whole lines. Context 1 does not read on CU 8, where it
       instead stores 8 new lines and releases them with a device-scope
       fence, again and again over the span.
     - Context 8 is within 5% of its share of the W bytes in every window,
       and every release of context 1 that falls in the span completes
       within 150 cycles, at least three of them.
   * - ``iso_quota_held_mixed``
     - mid
     - Contexts 0 to 14 each run one wavefront that loads four new lines,
       stores twice, releases a flag at device scope with a store-release
       and every eighth round releases at system scope. After a 30,000-cycle
       span, context 15 starts with ``QUOTA`` of one transaction and one
       write-back entry, gathers 32 new lines at a time on every CU and
       issues system-scope store-releases from two more wavefronts per CU,
       and a second span of 30,000 cycles follows.
     - Each of contexts 0 to 14 moves within 5% of its AXI bytes of the
       first span in the second, and every instruction keeps its bound.
       Context 15 had a read in flight at every slice in at least 80% of
       the second span, never more than one at a slice, and at least once
       had two store-releases at a slice where it held its entry. The
       slices reported a backlog at its quota for context 15 and for no
       other context.
   * - ``iso_wide_cas_release_pools``
     - mid
     - All sixteen contexts run on CU 0 against 1,000-cycle memory, so
       that a gather's miss entry spends nearly all its time with its read
       at memory, where the test can count it. Contexts 0 to 7 gather 32
       new lines at a time in L2 ways 0 to 7. Contexts 8 to 14 write 32
       lines through at a time, each in an L2 way of its own and with one
       general write-back entry per slice, so every write evicts a dirty
       line of its own context and waits for its entry in the context's
       places. Context 15 then runs twelve compare-and-swaps with ``rel``
       at device scope, each over the 32 words of one line, so each leaves
       as four two-beat chunks.
     - Every instruction keeps its bound, and at least six of the
       compare-and-swaps spent half their time or more with at least
       twelve other contexts refused at CU 0, all 16 shared miss entries of
       CU 0 taken and all 16 shared places of their slice's input taken.
       The miss entries are counted from the gathers' reads at memory,
       beyond the one entry each gathering context keeps, plus the three
       that the compare-and-swap takes beside its own once its line is
       read. The places are counted per context beyond its reserved one.
   * - ``walk_other_context_waits``
     - small, full
     - Context 10 runs in write-through mode, and memory answers a read 40
       cycles after its address and a write 200 cycles after its last beat.
       Context 8 stores one word to each of 16 new lines in each of L2 sets
       100 to 109 of slice 1 and context 10 in sets 110 to 114, and each
       releases them at device scope. Context 3 then stores one word to
       each of 384 new lines of slice 1, four in each of sets 0 to 95,
       releases them at device scope and then at system scope, three times
       over. At 50, 1,550, 3,050 and 4,550 cycles into the first walk
       context 8 does a device-scope load-acquire of a new line in sets 101
       to 104, each from a wavefront of its own. Into the second it does
       device-scope store-releases in sets 106 to 109, and into the third
       context 10 stores in sets 111 to 114 and releases each store with a
       device-scope fence. Each kind also runs once before the walks.
     - Every instruction keeps its bound. Counted at the AW channel, every
       walk writes back all 384 lines and takes over 3,000 cycles, every
       load, store-release and store of contexts 8 and 10 is issued while
       the walk still has a write-back to send, and each of them evicts
       a dirty line of its own context from a set that had not lost one
       before.

Share measurements
~~~~~~~~~~~~~~~~~~

At full size, seed 1, with the virtual-time grant, ``.ci/run`` at d222b0a
gave the figures below (eight cores, each test in one job of the pool). The
one-weight row comes from one run of ``make
build/tb/results/NAME.full.1.result`` on the same RTL, and the evict row from
one such run on f4e7390, which keeps one instruction per context in the L1
input queue, beside other jobs. The evict-gather row comes from one such run
on b4eb678 on a loaded machine.

=============================================== ========= ==========================================================================================
test                                            run time  result
=============================================== ========= ==========================================================================================
``target_bandwidth_share_mixed``                415 s     1.7% off at worst over 21 windows (passes)
``target_bandwidth_share_all``                  544 s     8.7% off, the weight-1 contexts up to 108.7% of their shares (known)
``target_bandwidth_share_write``                619 s     2.9% off at worst over the read and the written bytes (passes)
``target_bandwidth_share_one_weight_per_cu``    154 s     136.5% off, the weight-1 contexts up to 236.5% of their shares and the weight-4 ones down to 63.2% (known)
``target_bandwidth_share_evict``                260 s     5.3% off at worst, writer context 12 at 105.3% of its share of the written bytes (known)
``target_bandwidth_share_evict_gather``         737 s     5.3% off at worst, writer context 15 at 94.7% of its share of the written bytes (known)
``target_share_wide_cas_release``               521 s     1,518 cycles at most over 8 compare-and-swaps of 32 lanes with ``rel`` (passes)
``target_share_release_every_line``             658 s     the releasing writer within 4.3% of its share of the written bytes, but the other context's device releases of 8 dirty lines take 288.4 cycles on average and 3,602 at worst over 75 releases, against 150 (known)
=============================================== ========= ==========================================================================================

On the tree with the lone-context floor rule of the miss-entry grant and the
per-context places of the system-scope store lines (d86f687), each test was
run once at full size, seed 1, on the coverage build of ``.ci/run``: the
all, one-weight and wide compare-and-swap rows inside that run, the others by
hand beside each other. ``target_bandwidth_share_all`` is 7.3% off (weight-1 context 4 up
to 107.3%, weight-4 contexts down to 95.7%, 19 of 21 windows over 5%),
``target_bandwidth_share_one_weight_per_cu`` 135.1% off (weight 1 up to
235.1%, weight 4 down to 62.8%), ``target_bandwidth_share_mixed`` 1.7% and
``target_bandwidth_share_write`` 3.4%. ``target_bandwidth_share_evict`` passes
at 3.8% at full size (writer context 15 at 96.2% in its worst window) and is
7.1% off at mid size (reader context 0 up to 107.1%, 18 of 21 windows over
5%). ``target_bandwidth_share_evict_gather`` passes at 2.7%, with 2.9% of the
readers' lines counted evicting a writer's dirty line. We did not find which
of the two changes moved the evict figures. ``target_share_wide_cas_release``
passes, and ``target_share_release_every_line`` gives the figures below.

A read miss whose dirty victim finds no general write-back entry now waits
in its park place, and the write scheduler grants it an entry by weight
among the reads and the stores that wait, as the interface specification
states ("Downstream shares"). An earlier version let the read scheduler keep
the entry instead. There a waiting read was eligible only after an entry had
been free for three cycles, and the stores' grants took every freed entry
first: in ``wbwait_gather`` (small 1) each slice's write scheduler reserved
587 and 588 entries for stores against 6 and 4 for reads over 16,000 cycles,
the readers got no line from cycle 5,141 on, and
``target_share_release_every_line`` (full 1) hit the cycle watchdog. With
the current design, run once each at full size, seed 1, by hand beside other
jobs, ``target_bandwidth_share_evict`` gives 3.8% (7.1% at mid size),
``target_bandwidth_share_evict_gather`` 2.7% (2.8% at mid size),
``target_bandwidth_share_all`` 7.3%, ``target_bandwidth_share_write`` 3.4%
and ``target_bandwidth_share_mixed`` 1.7%, each as before, and
``target_share_release_every_line`` runs to its end with 51 of 68 device
releases over 150 cycles (371.1 on average, 2,882 at worst). The evict
figures are the same to the byte as without the waits, because that layout
never makes a read wait for a write-back entry: the queue probe shows the
readers refused by their L1 miss entries in 97.9% of the cycles (context 0),
and the slice's write-back entries are never all busy.

``wbwait_gather`` (``dv/tests/tests_wbwait.txt``, small 1 and mid 1) builds
the wait on purpose. Readers 0 to 7 gather 32 new lines per load and may
allocate only in ways 8 to 15, writers 8 to 15 store whole lines each into a
way of its own, writer 8 releases every fourth line at device scope and
every sixteenth at system scope, memory answers in 200 cycles and every line
falls in the same 16 sets. The test checks every load against the model and
every instruction against its bound, the readers' read bytes against their
weighted shares over 20,000-cycle windows, and one completed line per
context in every 4,000 cycles. It counts a writer's write-back forced by a
reader's miss while 12 or more writes of its slice are in flight at the
port, and needs 10 of them in every 4,000 cycles. Before the waits, small 1
was 62.3% off (weight-1 readers up to 162.3%) and mid 1 153.6% off. With
the waits alone, small 1 passed at 4.3% (255 of 740 forced write-backs found
the entries busy), and mid 1 was 25.5% off, with only the weight-1 readers 0
and 4 above their share (118% to 125.5%) and weights 2 to 4 at 95.3% to
100.2%. Tying either scheduler's waiting input low on a scratch build left
that figure at 124.1% and 25.5%, so neither waiting rule is the cause. On the
tree that also has the L1's timing changes (the registered system release
messages, the output queue's claim ahead of the message, the atomic counted
from the send register), ``.ci/run`` gives 5.6% at small size (reader
context 4 at 105.6%, 269 of 730 forced write-backs with the entries busy)
and 31.1% at mid size (reader context 0 at 131.1%, 213 of 660), so both rows
are known. The standing queue behind it has not been found.

The full-size share tests need about 3 to 6 GB of memory each, which grows
with the span, so a machine with 24 GB can run about four of them side by
side. ``dv/dv.mk`` gives them a limit of 1,500 seconds, because on a loaded
machine they need more than the 600 seconds of the other tests.

The share tests carry a probe of the queues inside the block
(``dv/tb/tb_queue_probe.svh``), which only counts when the run is given
``+queue_probe`` (for example ``make DV_RUN_ARGS=+queue_probe
build/tb/results/target_bandwidth_share_all.full.1.result``). Over the span
it prints, per context, the mean occupancy of every stage summed over the
block (L1 miss entries held and unsent, L1 output queue, write cache and
tracking FIFO, crossbar lists, slice input places, transaction and
write-back entries, memory queues, AXI IDs), how often each stage refused
the context, how often each shared pool was used up, and for the device
releases of ``target_share_release_every_line`` the mean cycles per step
(held for older stores, marker, lines written through, epoch close, epoch
drain) with the context's lines at each stage meanwhile.

We ran it on ``target_bandwidth_share_all`` at full size, seed 1, on the RTL
of 96b0ad4 with the probe of be75a6a (the run by hand of
``build/tb/full/Vtb_top +test=target_bandwidth_share_all +seed=1
+queue_probe``). The table gives the mean over the 40,000-cycle span, summed
over the block, for one context of each weight (the other three of each
weight are within a few entries of these).

======= ====== ========== ============== =========== ========== ============ ============ ==========================
context weight L1 entries L1 entry       slice input slice      AXI reads    share, mean  share, worst window
                          refused        places      entries
======= ====== ========== ============== =========== ========== ============ ============ ==========================
4       1      22.9       96.3%          9.5         6.65       6.4          106.5%       108.7%
5       2      25.4       92.5%          6.4         12.80      12.3         101.9%       103.4%
6       3      38.1       87.6%          10.3        19.03      18.3         101.0%       101.9%
7       4      41.7       85.2%          8.1         24.37      23.5         97.2%        96.7%
======= ====== ========== ============== =========== ========== ============ ============ ==========================

The standing queues are at two places. Every CU has all its miss entries
busy in 52.2% of its cycles and refuses each context's next line in 85% to
96% of them, and every slice has all its transaction entries busy in 45.8%
of its cycles. Between the two, almost nothing waits: the output queues, the
crossbar and the memory queues hold a fraction of a message per context, the
slice's shared input places are all taken in 1.7% of the cycles, AXI read IDs
run out in 0.5% of a port's cycles, and no token-bucket ask is refused. The
slice entries, and with them the AXI reads, follow the weights to within a
few percent (6.1 entries per weight-1 context would be exact against the
24.3 of weight 4), so the share is set by the slice's scheduler. The
weight-1 contexts hold 6.3 to 6.65 slice entries, 4% to 9% over their part,
which is the excess that the test reports. They are the contexts that the
L1 refuses most, and we think their places at a slice run empty and fill
again more often, so they rejoin ``tg_wfq`` at the floor of virtual time
more often (the README's scheduler item). How often a context rejoins was
not counted, and ``tg_wfq`` was not changed for it.
The figures below come from a mid build, on the first grant design, which granted by part, (4 CUs, 2 slices, one port) with the tests' size check
lifted, seed 1. At mid size each CU and each slice carries the load it
carries in the full block, but a context runs on a quarter as many CUs and
a writer's way holds 256 lines instead of 1,024. The round trip is per
line, from the transfer of the line request at the CU port to its response
beat.

================================================ ============ ======================================================================================
test                                             worst window what we saw
================================================ ============ ======================================================================================
``target_bandwidth_share_mixed``                 7.2% off     context 8 (weight 1) at 107.2%, every context within 5% on average, the contexts held 2.1, 4.2, 6.2 and 8.3 lines at a round trip of about 310 to 325 cycles
``target_bandwidth_share_all``                   16.0% off    context 12 (weight 1) at 84.0%, weights 2 to 4 within 4.4%, weight-1 loads handed back (``STALL`` 10 to 23%)
``target_bandwidth_share_write``                 29.6% off    reader context 0 (weight 1) at 129.6%, writers within 12.8%, W carried 12.9 of 32 bytes per cycle, and three writers had not filled their ways after 12,000 cycles
``target_bandwidth_share_one_weight_per_cu``     passes       then judged against its CUs' ceiling, every context at least 103.2% of its floor, 5.2 lines per context at 304 to 352 cycles, weight-1 contexts up to 247.6% of their share and weight-4 ones from 61.2%
``target_share_wide_cas_release``                passes       eight compare-and-swaps of 648 to 971 cycles against a bound of 8,548, with every other context waiting in all of their cycles
``target_share_release_every_line``              19.1% off    context 8 at 119.1% of its share of the W bytes, context 1's releases 182.2 cycles on average and 662 at worst over 97, and four writers had not filled their ways after 12,000 cycles
================================================ ============ ======================================================================================

Wavefront synchronization and coherence
---------------------------------------

The wait-count contract gives each wavefront one synchronizing instruction in
flight, with nothing of that wavefront after it, while the other wavefronts,
those of the same context included, carry on. The tests below check this at
the CU ports and check that two loads of one wavefront to a word never go
back in coherence order. They are listed in ``dv/tests/tests_wave.txt``.
The reference model checks every load and the testbench checks every
instruction against the completion bound. Each test also counts from the
ports how often its case happened and fails below the minimum in the table.

For m of the bound the testbench takes the lowest ``MISS_CAP`` that it wrote
for the context while the instruction was in flight, and keeps an old value
for 16 cycles after a write because the L1s take the new one a few cycles
later. It cannot see a backlog, so it takes m as 4 whenever more of the
context's line requests than ``QUOTA.TXN`` were in flight to one slice at
once, which every backlog needs. This can only raise the bound. Every test
notes at its end for how many instructions each case applied.

.. list-table::
   :header-rows: 1
   :widths: 16 10 34 26 14

   * - test
     - runs
     - traffic
     - passes when
     - result on the current design
   * - ``sync_wave_release_stream``
     - mid, seed 1
     - Eight wavefronts of context 3 on CU 0. Wave 0 makes two or three
       stores and then a device-scope store-release or release fence, again
       and again. Waves 1 to 7 stream loads and stores to lines of their own
       and to four shared lines. A wavefront of the context on CU 1 acquires
       the flag and reads the data. Memory answers in 60 to 120 cycles and
       the CUs take every response beat.
     - The other wavefronts' transfers per cycle, over the cycles with a
       release in flight, are within 10% of the mean rate of two 6,000-cycle
       phases without releases. At least 20 releases are made, and another
       wavefront transfers during at least one of them, later than the cycle
       after the release.
     - known failure, 0.313 instructions per cycle against 0.382 and 0.368
       (0.835), with a transfer inside each of 27 releases
   * - ``sync_wave_atomics_rel``
     - small, seed 1, and mid, seed 2
     - Eight wavefronts of context 5 on each of two CUs. In each of eight
       rounds a wavefront stores two data words, sends two to four plain adds
       to its counter line without waiting, and then a device-scope add with
       ``rel`` to its flag. Once that add has answered, a wavefront on the
       other CU acquires the flag and must read the round's data. The CUs take
       a response beat in 10% of the cycles, so that answered adds stay in
       flight.
     - At least six adds with ``rel`` of the context are in flight together
       on one CU, at least 20 of them are sent while two or more plain
       atomics of their own wavefront are in flight, and ``RELEASES`` grows
       by the number of adds with ``rel``.
     - passes, 8 in flight on both sizes (127 and 128 behind plain atomics)
   * - ``sync_wave_system_releases``
     - small, seed 1, and mid, seed 2
     - Five wavefronts of context 6 on CU 0 each store two data words and
       then make a system-scope release fence or store-release, six times
       over. Three other wavefronts of the context load and store their own
       lines meanwhile.
     - At least three system-scope releases of the context are in flight
       together on the CU, and a streaming wavefront transfers during at
       least 15 of them, later than the cycle after the release. The model
       checks memory at every system-scope release.
     - passes, 5 in flight together on both sizes, and a transfer inside
       each of the 30 releases
   * - ``coh_read_read_wave``
     - mid, seeds 1 and 2
     - Four wavefronts of context 0 on CU 0 load four target words in bursts
       of one to four loads, 30% of the bursts after a device-scope acquire
       load of the word. CUs 1 and 2 write the target words with device-scope
       store-releases, CU 3 stores to the other words of the target lines,
       and contexts 6 and 7 on CU 0 keep loading the lines. The race runs
       for 75,000 cycles.
     - At least 25 loads of a wavefront follow one of its loads that returned
       a store before that store answered, and are issued before it answered
       or within 32 cycles after, while the store's probe may still be
       unapplied. At least 5 of these follow an acquire, and at least 8 have
       a load of another context on CU 0 return an older value in between.
     - known failure on both seeds, 0, 0 and 0 (seed 1) and 5, 0 and 0
       (seed 2). The race was reached only while the fill engine took the
       lowest filled entry first and left higher entries filled for
       thousands of cycles. Two other stimuli with the round-robin pick
       reached 0, 0 and 0 on both seeds. The first put an acquire before
       every burst, had contexts 6 and 7 load the reader's current line every
       zero to three cycles and kept CU 0's response port ready. The second
       added a context on CU 0 that gathers 32 lines at a time from 1,024
       others, so that the fill engine has a backlog
   * - ``coh_read_read_wave_sweep``
     - mid, seeds 1 and 2
     - The same race for 30,000 cycles, while context 5 on CU 0 reloads 128
       other lines, which range invalidations drop again and again, so the
       probes of the target stores wait behind those of the range.
     - As for ``coh_read_read_wave``.
     - known failure on both seeds, 0, 0 and 0 on each, and the first of
       the other two stimuli reached 0, 0 and 0 on both seeds too. Context 5's 32-lane reloads meet their completion
       bounds (one took 17,811 cycles against 6,524 on seed 1 while the fill
       engine took the lowest filled entry first)
   * - ``coh_read_read_partial``
     - small, seed 1, and mid, seed 2
     - Four wavefronts of context 0 on CU 0, each on four lines of its own,
       store word 7 of a line and then issue an 8-byte load of words 6 and 7
       and a 4-byte load of word 7 back to back. CU 1 writes word 7 of every
       line with device-scope store-releases. The race runs for 30,000
       cycles.
     - At least 10 first loads return another CU's store on word 7 while the
       second load is in flight, at least 20 write-cache lookups find their
       line hidden for a partly covered miss, and at least 5 loads drop a
       write-cache answer behind one.
     - passes on seed 1 (15, 250 and 183)

A store-release answers only after its probes have been accepted, so a load
that returned its value before it answered is the case where the line can
still sit in the read cache with the older value. The model needs nothing new
for read-read coherence. It checks loads in transfer order, and a store that
a wavefront's load read is added to the stores that its later loads of the
word must not be older than. It learns this only from values that match one
store, so every test here writes unique values.

``random_device``, ``random_system`` and ``random_device_modes`` were also run
on the small build with seeds 200 to 219. Of these 60 runs, only
``random_device_modes`` seed 208 failed, with a word going back in coherence
order for one wavefront, and it is listed as known.

A later round ran the random and mixed tests, and tests of the other families
that draw random traffic, on seeds outside the lists, with the arguments that
the list runner passes.

============================================================================================== ===== ======= ==== ======
tests                                                                                          build seeds   runs failed
============================================================================================== ===== ======= ==== ======
``random_device``, ``random_system``, ``random_device_modes``                                  small 100-160 183  2
``random_device``, ``random_system``, ``random_device_modes``                                  mid   100-115 48   2
``reset_mid_traffic``, ``l1_reset_first_sync``, ``host_invalidate``                            small 100-120 63   0
``reset_mid_traffic``                                                                          mid   100-107 8    0
the eight ``hunt_*`` tests before ``hunt_mix``, ``_serial`` included                           small 100-107 64   1
``hunt_mix``                                                                                   small 100-105 6    0
20 ``sysatomic_*``, ``atomlanes_*``, ``atomic_*``, ``model_*`` and ``regulator_*`` tests       small 100-101 40   0
11 ``atomlanes_*``, ``atomic_*``, ``model_*``, ``iso_*``, ``sysatomic_*`` and ``hunt_*`` tests mid   100     11   0
============================================================================================== ===== ======= ==== ======

``random_device`` and ``random_system`` failed on small seed 148 and mid
seed 100, each pair on one load, because both tests send the same traffic. In
both a wavefront's later load of a word returned an older value in coherence
order than its earlier load, and both seeds are listed as known. The other
failure is ``hunt_config_churn_serial`` small 105, whose traffic met no read
or atomic held at a slice behind an earlier one of its L1 and context, while
every other check passed. With its atomics waited for one at a time the
variant meets that case only two to six times on the other seeds.

The miss entries count an atomic in its epoch a cycle after they pick it, so
an atomic picked in the cycle that a release closes the open epoch goes into
the next epoch. ``l1_atomic_pick_at_close`` (``tests_fix_l1.txt``, small
seeds 1 and 2) makes this happen. Wavefronts 0 to 3 of context 6 on CU 0
each send 96 one-lane device-scope adds without waiting, while wavefronts 4
to 7 make device-scope release fences until the adds are done. The testbench
counts the atomic picks in a cycle with a close of their context's epoch
and needs at least 4 of them. The reference model checks every add's
result, and the assertions of ``tg_sync_epoch`` and ``tg_l1mshr_send`` check
that each atomic joins the open epoch and that its flits carry it. Seeds 1
and 2 reach the case 24 and 26 times.

Handed-back lanes
-----------------

When the L1 hands lanes back, the CU model puts the instruction back into
its wavefront's queue, ahead of that wavefront's later instructions and
behind any of its older hand-backs. It issues it again once the context's
ready bit allows, with the same ``(wave, tag)`` and fields and the beat's
``lane_retry`` as lane mask. When the pick chooses a wavefront of a context with
handed-back instructions, the model offers the one of them whose retry beat
came first, so none of them is left behind. The instruction stays outstanding throughout,
so ``exec`` and ``wait_done`` in directed tests return only after its last
beat. For example, a 32-lane load of eight lines that gets three of them
back is issued again with the lanes of those three lines, and completes when
the eight ``lane_done`` beats of both issues cover its 32 lanes.

The model calls the reference model once at the first transfer and once at
the last beat, so a load may return any store that overlaps that whole time,
and an acquire takes effect with its last part. The completion bound still
runs from the first transfer, but leaves out the cycles in which the
instruction waited in the CU model with its retry beat taken and its
context's ready bit high.

The CU model checks the following on every beat. Each fails with a message
that names the instruction.

* Every lane of an issue is answered exactly once, by ``lane_done`` or by
  ``lane_retry``, and ``lane_retry`` is zero on a beat without ``retry``.
* A retry beat has ``lane_done``, ``lane_err``, ``sc_fail`` and ``data``
  zero, holds lanes of the latest issue only, is the only retry beat of that
  issue, and returns whole lines (apart from atomics, whose chunks can
  split a line).
* The retry beats of a context come in the order in which their issues
  transferred.
* When the CU takes a retry beat of context c, every instruction of c that
  transferred after the handed-back issue must come back whole. A beat
  with done lanes for one of them, or a part hand-back, fails, and so does
  one that has already completed.
* A ``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` that is not marked
  ``released`` is handed back only before any of its lanes is done, and then
  with every lane of its issue, because none of its lanes is performed before
  its release step. An issue marked ``released`` goes back like any other.
* A context's ready bit is low from the second cycle in which its retry
  beat waits on the response port. A request counts as transferred only
  when the ready bit of its context is high, so a response to a request
  that was offered while the bit was low shows up as a response to no
  outstanding instruction.

The unit bench ``tb_cu_handback`` (``dv/unit/cu``) runs the CU model against
a stand-in L1 that performs line groups on a flat memory and hands back the
rest of an instruction, with every later instruction of its context, in about
one group of eight. The stand-in checks that each wavefront issues its
handed-back instructions again first, in the order of their first transfers
and unchanged apart from the lane mask, and the reference model checks every
load. Six more stand-ins each break one rule (retry beats out of order, a
later instruction performed behind a hand-back, a release handed back after a
line of it was performed, data on a retry beat, ready high while a retry beat
waits, a done lane handed back again), and the bench passes only if the CU
model reports an error for each of them.

``iso_handback`` (``tests_isolation.txt``, small seed 1 and mid seed 2)
drives context 2 on CU 0 out of its own resources. It has a ``MISS_CAP`` of
4, one transaction and one write-back entry per slice, write-through mode and
memory that answers in 300 to 375 cycles. One wavefront gathers 32 new lines
at a time, one stores to 32 lines at a time, one loads four lines and at once
stores to the last of them, and one stores, releases and loads. Context 3
streams loads and stores of eight lines on the same CU, first on its own for
4,000 cycles and then beside context 2, and the test prints its transfers per
1,000 cycles in both phases.

============================================= =======
count at CU 0 for context 2                   minimum
============================================= =======
retry beats                                   40
retry beats of loads                          10
retry beats of stores                         10
instructions handed back whole                10
lanes issued again                            200
============================================= =======

On small seed 1 the L1 sent 959 retry beats for context 2 (760 of loads and
194 of stores), 581 instructions went back whole and 15,949 lanes were issued
again, while context 3 issued 229.8 instructions per 1,000 cycles on its own
and 221.4 beside the hand-backs.

``random_device`` and ``random_system`` seed 148 (small) returned an older
value to one wavefront. In both, an 8-byte load of the wavefront missed with
only its upper word dirty in the write cache and read the L2 behind the
write-through, which had meanwhile taken another CU's store, while the next
load of the upper word was answered from the write cache. Both seeds pass
now and are in ``tests_model.txt``, and ``coh_read_read_partial`` builds the
same interleaving on purpose.

System places and the full input queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Before 2d3a776 a context's ready bit dropped while its own system place was
taken and the other contexts held every shared place, so it could not even
send a load. The coalescer now accepts such a release without a place and
hands it back whole, and the context waits for a place as for any other
missing resource. In the first build of the change ``CoalWholeWhileBack``
failed in ``l1_ready_other_system_fences`` (small seed 1), where context 3
keeps 24 wavefronts in system-scope fences, because a release without a
place is whole in the grouping stage one cycle before its context's
hand-back flag is set. The assertion now allows that case, and the failure
shows that the test reaches it. ``sysplace_release_retry`` counts those
hand-backs.

The same change lets the input queue see whether the entry behind its head
is a fence or release step, and adds ``CoalFullQueueBound`` for the wait of
a full queue. No run has a cover point that shows a full queue with a load,
store or atomic at its head, so the assertion may not have been exercised.

The rows below ran at 2bf5578 with ``DV_JOBS=2`` and ``DV_TIMEOUT=1800``,
because the machine ran at a load of about 30 on eight cores and tests took
two to four times their usual time. An earlier start of the whole small and
mid suite was stopped for the same reason after ``iso_wide_cas_release_pools``
(mid 1) ran past the 600 s limit with an empty log.

================================= ==================================================
test                              configuration and seed, result pass unless noted
================================= ==================================================
``coh_read_read_partial``         mid 2, small 1 (known)
``coh_read_read_wave_sweep``      mid 1 (known), mid 2 (known)
``iso_handback``                  mid 2, small 1
``iso_probe_bound``               mid 2
``iso_writethrough_pass``         mid 1
``l1_ready_other_handback``       mid 1, small 1, small 2
``l1_ready_other_system_fences``  mid 1, small 1, small 2
``l1_rel_lat_refused_fence``      mid 1, small 1
``l1_rel_lat_refused_load``       mid 1, small 1
``l1_rel_lat_refused_store``      mid 1, small 1
``l1_reset_first_sync``           small 1, small 2
``l1_stall_initialization``       mid 1, small 1
``l1_wide_atomic_backlog``        mid 1, small 1, small 2
``random_device_modes``           small 208
``reset_reissue_pending``         mid 2, small 1
``review_wr5_mode_after_release`` mid 2, small 1
``sync_wave_atomics_rel``         mid 2, small 1
``sync_wave_empty_releases``      small 1
``sync_wave_release_stream``      mid 1 (known)
``sync_wave_system_releases``     mid 2, small 1
================================= ==================================================

After the merge of ``tests_places.txt`` its three small rows still fail with
their known messages. In ``sysplace_loads_ready`` 108 loads of context 3
transferred with no place free (40 needed), but its ready bit was still low
in 15 of the 535 cycles in which it offered only loads. The cause of those
15 cycles was not found. ``sysplace_release_retry`` saw one extra release
handed back for want of a place, where it needs two, and
``ready_idle_streams`` had one low cycle without two other contexts in
flight.

The 15 cycles came from the miss-entry grant. In each of them context 3 was
the only context of CU 0 in the floor's set (``want_q`` was 0x0008) and held
two to five entries against its cap of 17, and one of its line groups had
been handed back a few cycles before because ``can_reserve`` was low. The
floor lags by two registered stages, so after two quick reservations the lone
context found itself 8192 ahead of its own floor (at cycle 2203 ``vt_q[3]``
was 114688 and ``floor_q`` 106496). Its ready bit then stayed low until the
CU took the retry beat, in cycles 2206 to 2210, 11857 to 11861 and 11995 to
11999, and the test counts only the first transfer of a load as the
context's own. ``MISS_CAP`` played no part. Since ff0ebf1 the grant treats
the only context in the floor's set as never ahead, because the
specification makes a lone context the floor itself, and
``sysplace_loads_ready`` passes.

The other two need a change of the test. In ``ready_idle_streams`` every
ready bit of CU 0 is low in cycles 21 and 22 and all rise in cycle 23, as
the reset rule allows, and the streamers count a load as in flight before it
transfers. In ``sysplace_release_retry`` a holder's fence had its beat
before the extra release transferred, in round 0 and, on the mended grant,
in round 1 too, so the release took the free place as specified.

Known rows failed with their own messages. ``iso_quota_held_mixed`` (mid 1)
passed in the stopped suite run. Not run at this commit: ``iso_divergent_hold``
(mid 1), ``iso_unsent_store`` (mid 1), ``iso_wide_cas_release_pools`` (mid
1), ``coh_read_read_wave`` (mid 1 and 2), ``review_wr1_load_behind_store``
(small 1, mid 2), ``sync_wave_empty_releases`` (mid 2), the ``tb_l1`` unit
bench and the whole small and mid suite, all for lack of time on the loaded
machine.

Layout
------

``make pnr PNR_UNIT=name`` takes one unit through the OpenROAD flow on ASAP7,
from ``syn/config.mk`` and ``syn/constraint.sdc``, to a routed and filled
layout at 384 MHz (2,604 ps). Setup is timed at the slow corner (WC) and hold
at both, and the flow repairs hold after the clock tree and again after global
routing. ``make pnr-report PNR_UNIT=name`` then reads the run's logs and
reports and prints the worst setup and hold slack of each corner, the cell
area and utilization, the DRC and antenna counts of detailed routing and the
time and peak memory of every stage. It fails on a missing report or a line
it cannot parse, and it also fails unless every slack is non-negative and both
counts are zero, which is what a release asks of the layout. The corner
figures come from ``syn/corners.tcl``, which the flow runs after its final
report.

Port constraints
~~~~~~~~~~~~~~~~

A unit's ports face flops of the same clock tree in the block around it, so
every port delay of ``syn/constraint.sdc`` is given relative to the clock at
one of the unit's own flops (the first by name, through ``-reference_pin``).
STA then times each corner at that flop's own insertion delay, and a port has
the same budget as in the block. Before the clock tree is built the clock is
ideal with no latency, so the reference edge is the source edge.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - constraint
     - value
     - reason
   * - input maximum
     - 781 ps
     - 30% of the period, spent by the sending unit after its flop
   * - output maximum
     - 781 ps
     - 30% of the period, spent by the receiving unit before its flop
   * - input minimum
     - -80 ps
     - a sender's clock-to-output of 20 ps at the fast corner, one tree skew (100 ps) early
   * - output minimum
     - -130 ps
     - a receiver's hold of 30 ps, one tree skew late
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
     - the flow's own driver and hold buffer cell
   * - output load
     - none
     - see below
   * - setup uncertainty
     - 50 ps
     - cycle-to-cycle jitter of the clock source, about 2% of the period
   * - hold uncertainty
     - 10 ps
     - variation between the launch and capture branches of the tree, which one corner does not show

The tree skew of 100 ps is the hold skew that clock tree synthesis gave
``tg_mem``. For example, the reference flop of ``tg_l1wr_track`` gets its
clock about 179 ps after the source edge at the slow corner, so an output of
that unit must be valid 1,952 ps after the source edge (179 + 2,604 - 781 -
50). The flow repairs hold with 20 ps to spare (``HOLD_SLACK_MARGIN`` in
``syn/config.mk``) on top of the hold uncertainty, because its repair works
on estimated wires and ``tg_l1wr_track`` lost up to 13 ps of hold once its
routed wires were extracted.

A path straight from an input to an output (``marker_req_i`` to
``marker_placed_o`` in ``tg_l1wr_track``) counts the skew twice, so it gets
more hold buffers than it needs.

An output of a unit drives a long wire to another unit, and the intended load
is a ``BUFx2_ASAP7_75t_R`` input (0.51 fF) at the end of 150 µm of signal wire
at the platform's 0.173 fF/µm, 26.5 fF in all. With that load on the outputs,
the hold repair after the clock tree of ``tg_l1wr_track`` stalls at -60.6 ps
on ``marker_placed_o`` and stops at the flow's buffer limit (1,755 buffers).
The same stage run by hand on the placed unit stalls with 10 fF (-81.1 ps)
and with the load given for setup only (-94.9 ps), and repairs to +15.0 ps
with 336 buffers without a load. The outputs therefore carry no load, and the
setup figures below leave out the wire that an output drives in the block.

Results
~~~~~~~

``tg_l1wr_track`` (7,495 cells and one ``fakeregfile_128x64`` after
synthesis) was laid out with ``make pnr PNR_UNIT=tg_l1wr_track NUM_CORES=2``
at c6e9163 under the constraints above, beside other jobs on an eight-core
machine. The clock tree stage inserted 359 hold buffers (+16.2% of cell area)
and left +14.3 ps of setup and +15.0 ps of hold, with 76 ps of clock skew for
setup and 42 ps for hold. The timing repair of global routing found one
setup violation, on the path from ``marker_req_i`` straight to
``marker_placed_o``, which has 30% of the period taken at each end and
carries the hold buffers that the doubled skew asks for. It resized two cells
and left +22.0 ps of setup and +15.7 ps of hold, 1,540.6 µm² of cells at
49.1% utilization. ``make pnr-report PNR_UNIT=tg_l1wr_track`` fails on the
extracted layout, by 0.2 ps of hold at the fast corner:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - check
     - slack
     - worst endpoint
   * - setup, WC
     - +41.0 ps
     - ``marker_placed_o[1]``
   * - hold, BC
     - -0.2 ps
     - ``waddr_in[5]`` of the register file
   * - hold, WC
     - +72.3 ps
     - ``u_walk_arb.mask_q[8]``
   * - setup, BC
     - +552.3 ps
     - ``marker_placed_o[1]``

The layout has 1,540.6 µm² of cells at 49.1% utilization and no routing DRC
or antenna violation. The run took 37.8 minutes, 23.3 of them in detailed
routing at 3.5 GB at most. The hold miss is at a write address pin of the
register file, fed from the push inputs, which lost more than the 15 ps
margin once the routed wires were extracted.

With 20 ps of margin, ``make pnr PNR_UNIT=tg_l1wr_track NUM_CORES=2`` on the
unit's RTL of 5b78d26 (unchanged since c6e9163) inserted 387 hold buffers
after the clock tree, and the extracted layout passes ``make pnr-report
PNR_UNIT=tg_l1wr_track``. The first try of this run was stopped by the
machine's memory limit in detailed routing, beside seven simulation and
synthesis jobs, and the flow was started again from global routing.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - check
     - slack
     - worst endpoint
   * - setup, WC
     - +23.7 ps
     - ``pend_valid_o``
   * - hold, BC
     - +12.4 ps
     - ``lines_done_o[5]``
   * - hold, WC
     - +71.9 ps
     - ``u_walk_arb.mask_q[8]``
   * - setup, BC
     - +550.1 ps
     - ``pend_valid_o``

It has 1,556.8 µm² of cells at 49.6% utilization and no routing DRC or
antenna violation. The flow took 64.2 minutes, 45.5 of them in detailed
routing at 3.8 GB at most, beside a CI run. Icarus 13 stopped on the named assignment
pattern of ``CtxCfgReset`` in ``rtl/pkg/tg_pkg.sv``, so the routed netlist of
this run was not simulated. The reset constants are now concatenations in
field order, which Icarus reads and which a Verilator comparison finds equal
to the named patterns. A second run of the flow at 577eb50 took 107.4
minutes beside synthesis and simulation jobs (73.8 of them in detailed
routing at 3.7 GB at most) and gave the same slacks, area and violation
counts.

Earlier layouts of this unit (at c322204 and 22b7090) timed the maximum port
delays against a virtual clock 550 ps late and had no driving cell or clock
uncertainty, so their figures no longer apply.

``make pnr-reset-l1wr-track`` simulates the routed netlist in Icarus with the
platform's cell models and the macro models of ``syn/asap7_macros.sv``. Every
flop starts unknown, the inputs are held at zero, reset is asserted for four
cycles, and the bench fails if any output other than ``pend_idx_o`` is unknown
in the eight cycles after it, or if ``pend_valid_o`` is set. The routed
netlist of the second run passes. The top-level test on a synthesized netlist
has not been run.

``make pnr PNR_UNIT=tg_hinv NUM_CORES=1`` at f3c8af5 (4,522 cells after
synthesis, no macro) inserted 72 hold buffers after the clock tree and passes
``make pnr-report PNR_UNIT=tg_hinv`` in 45.6 minutes, 36.2 of them in
detailed routing at 3.7 GB at most, beside a whole-L1 synthesis and
simulation jobs. It has +31.8 ps of setup at the slow corner
(``sl_hinv_ack_ready_o[0]``), +9.3 ps of hold at the fast corner
(``sl_hinv_o[116]``), +73.8 ps of hold at the slow one, 1,069.7 µm² of
cells at 65.0% utilization and no routing DRC or antenna violation. Its
routed netlist has not been simulated.

``make pnr PNR_UNIT=tg_wfq NUM_CORES=1`` at f3c8af5 (16,578 cells, no macro)
inserted 12 hold buffers after the clock tree and routes with no DRC or
antenna violation and 2,189.9 µm² of cells at 45.4% utilization, with +7.6 ps
of hold at the fast corner, but fails ``make pnr-report PNR_UNIT=tg_wfq`` by
14.6 ps of setup at the slow corner into the virtual times (``vt_q``). The
detailed routing took 53.7 minutes at 5.2 GB at most.

Whole units and the block
~~~~~~~~~~~~~~~~~~~~~~~~~

On this machine about 30,000 cells route in an hour and 60,000 cells take
18 GB. ``tg_mem`` (about 106,000 cells and 10 macros) has not been routed with
the constraints above, because it would take about three and a half hours and
more than those 18 GB beside the other jobs of the machine. The whole block is
about 20 million cells at full size, which would scale to about 670 hours and
6 TB, so it cannot be laid out whole on a 24 GB machine and is laid out unit by
unit.
Releases handed back
--------------------

A reissue beat puts its instruction back into the wavefront's queue in the
same way as a retry beat, with every lane of the instruction, and the CU
model issues it again with ``released`` set. The mark stays on any later
issue of its lanes after a retry beat. The model fails a reissue beat that
completes or hands back lanes or carries data, one for anything other than a
``STORE``, ``ATOMIC`` or ``SC`` with ``rel`` and active lanes, a second one,
one for an issue that a retry beat has already handed back, and one for an
instruction that had to come back whole behind a hand-back of its context.
A release without active lanes must get exactly its one empty beat, and
lanes of a release done before its reissue beat fail. A test can have the
CU hold an instruction for a number of cycles after its reissue beat
(``reissue_hold_min`` and ``reissue_hold_max``). The held instruction is
never offered meanwhile, and the completion bound leaves those cycles out as
it does after a retry beat.

The stand-in L1 of ``tb_cu_handback`` runs a release step of 1 to 30 cycles
for every release store and atomic with lanes and then sends its reissue
beat, and it checks that the next issue of that instruction is marked
``released`` and otherwise unchanged. Its fault list now has a release
performed before its reissue beat (in place of a release handed back after
one of its lines), lanes completed by a reissue beat and a reissue beat for a
release without lanes.

Four tests in ``tests_wave.txt`` (small seed 1 and mid seed 2) count their
cases from the ports.

================================= ==================================================================================================== ==========
test                              count                                                                                                minimum
================================= ==================================================================================================== ==========
``review_wr1_load_behind_store``  loads of four lines whose last line came back while the wavefront's next store had transferred       10
\                                 of them, loads that had other lines taken first                                                      10
\                                 stores handed back with the wavefront's store-release of a flag already behind them                  3
``review_wr5_mode_after_release`` system-scope store-releases of context 9 that got a reissue beat                                     6
\                                 ``MODE`` writes refused while the store was back at the CU                                           12
\                                 ``MODE`` writes accepted, each after the store's last beat                                           6
``sync_wave_empty_releases``      releases without lanes answered with one empty beat (three on each of the 64 wavefronts of every CU) 192 per CU
\                                 system-scope store-releases after them, on every wavefront, that complete within 40,000 cycles       64 per CU
``reset_reissue_pending``         reissues pending at the three block resets, in all                                                   3
\                                 store-releases offered in the first cycle after a reset                                              3 per CU
\                                 of them, on a wavefront that had a reissue pending at the reset                                      3
================================= ==================================================================================================== ==========

In ``review_wr1_load_behind_store`` context 7 is capped at four miss entries,
which three other wavefronts keep busy with loads of new lines against
300-cycle memory. Each round the load is followed at once by the store and
a store-release of a flag. The load must not return the value of the store,
and another CU acquires the flag and must read the store. A context keeps at
most one instruction in the coalescer's input queue, so the release can no
longer wait there behind the store. After 80 rounds the holders stop, the
cap goes back to 17 and 20 more rounds load only the store's line. The
store then follows that load into the grouping stage, waits for its unsent
read and goes back with the release already behind it.
``review_wr5_mode_after_release`` holds each reissue for 30 to 80 cycles and
writes ``MODE`` from the store-release's transfer until a write is accepted.
In ``reset_reissue_pending`` the CUs hold reissues for 50 to 300
cycles, and after each reset every CU offers a store-release on the
wavefront that had a reissue pending, which must transfer in the first cycle
its ready bit is up and complete. The store-release runs another context on
that wavefront, because the reset dropped the old context's stores, which a
system-scope release of the old context would otherwise have to write back.

System places and ready bits
----------------------------

``sysplace_loads_ready`` (``tests_places.txt``, small seed 1) fills every system place that context 3 can use on CU 0 and then lets
context 3 load. Context 3 stores to eight lines and issues a system-scope
fence, which takes its own place. Contexts 4 to 7 then issue five
system-scope fences each, every one on its own wavefront after two stores,
so the twenty fences take the four own places and the sixteen shared ones.
Memory answers in 3,000 to 3,200 cycles, and each fence stays in flight for
about that long. We wait 300 cycles, so that the fences have left the input
queue, and four wavefronts of context 3 then load eight lanes over two lines
the context loaded before (one load in ten adds a lane on a new line). The
reference model checks every load. The test runs two rounds on new lines.

The case is seen from the ports alone. A fence holds its place from its
transfer to its beat, and the case is open while context 3 has its fence in
flight and contexts 4 to 7 have sixteen fences in flight beyond the first
of each. In a cycle of the case in which context 3 offers only loads, its
ready bit must be high. A low bit is excused only within 16 cycles of a
transfer of context 3 on the request port, an issue again after a retry
beat included, because the input queue may still hold that instruction
(see "Isolation" in the interface specification), and the excused cycles
are printed. A cycle in which context 3 has lanes handed back that the CU
has not yet issued again is not one in which it offers only loads.

``sysplace_release_retry`` builds the same case with 300 cycles of loads,
and then context 3 issues a system-scope store-release on wavefront 5 at
once, without waiting for its loads. A load on a new line can wait for
memory until the holders' fences are done, and a release issued after it
would find a free place. The release must come back in a retry beat while
the case is open, transfer again once a place is free, get its reissue beat
and complete.

``ready_idle_streams`` (small seed 1) has contexts 5 and 6 of
CU 0 run two wavefronts each for 20,000 cycles, every load with 32 lanes on
32 lines, while context 3 offers nothing. The ready bit of context 3 may go
low only while the input queue holds an instruction of each of the other
two, so a low cycle in which fewer than two other contexts have an
instruction transferred and not yet answered or handed back fails. The
count starts in the first cycle in which a ready bit of CU 0 is high,
because until then the block is still clearing its caches after reset and
every ready output is low ("Reset" in the interface specification). The
test prints the share of low cycles and the longest low run.

``queue_full_bound`` (small and mid seed 1) measures the wait behind a full
input queue. Contexts 5 and 6 of CU 0 are set to weight 15, first load their
own 32 lines once, each context on its own 32 L1 sets, and then run two
wavefronts each for 20,000 cycles, every load with 32 lanes on those 32
lines. Context 3 offers nothing and the CU takes every response beat at
once. Each low run of the ready bit of context 3 is then a wait behind a
full queue with a load at its head, and the interface specification bounds
it by 64 cycles plus the cycles in which the request pipeline holds the
coalescer's line request. No run may be longer than 64 cycles, and a low
cycle without instructions of both other contexts in flight fails as in
``ready_idle_streams``. A run of 24 cycles or more shows that the grouping
stage was working through a load of many lines while the queue was full.

The weight matters because every line group of a load reserves a miss
entry, hits included, and each reservation moves the context's virtual time.
At weight 1 a context may run only two lines ahead of the other, so most
lines of every load would be handed back. At weight 15 about 30 lines fit
the window. Each run at small and
mid seed 1 then has 625 low runs of context 3, all of them 24 cycles or
longer and none longer than 31, with no retry beat and no AXI read while
the contexts stream. The waits reach only the one-cycle groups of loads,
about half the bound, and never the second cycle of a store group.

========================== ========================================================================= =======
test                       count                                                                     minimum
========================== ========================================================================= =======
``sysplace_loads_ready``   cycles of the case with loads of context 3 under way                      500
\                          loads of context 3 that transferred in the case                           40
\                          cycles of the case with only loads offered and ready low, not excused     none
``sysplace_release_retry`` cycles of the case with loads of context 3 under way                      500
\                          retry beats of the extra store-release while the case was open            2
``ready_idle_streams``     cycles with loads of both streaming contexts under way                    10,000
\                          low cycles of context 3 without instructions of two others in flight      none
``queue_full_bound``       low runs of context 3 behind a full queue                                 20
\                          such runs of 24 cycles or more                                            10
\                          such runs longer than 64 cycles                                           none
========================== ========================================================================= =======

Reservations and system-scope atomics
-------------------------------------

The tests of ``tests_reserve.txt`` (small seed 1) run eight rounds each, on 4-byte words in
even rounds and 8-byte words in odd ones. A wavefront of CU 0 loads word X
reserved, a system-scope atomic on X completes, and the same wavefront then
issues an ``SC`` of X at the scope of its ``LR``. The atomic writes the line,
so the reservation is lost ("Atomics and reservations" in the interface
specification) and the ``SC`` must fail. A device-scope ``OR`` of zero then
reads X and must return the atomic's result. A round counts when an
exclusive write was answered EXOKAY during the atomic and the atomic
transferred after the ``LR`` completed, and every test needs eight.

========================= =========== ============================================================
test                      LR and SC   atomic between them
========================= =========== ============================================================
``lrsc_sysadd_device``    device      ``ADD`` on X from CU 1
``lrsc_sysadd_workgroup`` workgroup   ``ADD`` on X from CU 1
``lrsc_sysadd_neighbour`` device      ``ADD`` from CU 1 on the word 64 bytes away in the same line
``lrsc_sysswap_same_cu``  device      ``SWAP`` on X from another context of CU 0
========================= =========== ============================================================

``lrsc_sysadd_race`` (16 rounds) issues the ``ADD`` of CU 1 and the ``SC``
together, each after 0 to 40 cycles. Both orders are allowed, but the values
must show one of them. When the ``SC`` succeeds it came first, so the
``ADD`` must return the value the ``SC`` wrote, and when it fails the ``ADD``
must return the value the ``LR`` read. The read back checks the final value
in both cases. The test needs the two in flight together in half of its
rounds.

Results on small seed 1, from the logs of single runs of the small build:

========================== ============================================================================================================ ==================================================================
test                       on the current RTL                                                                                           on the RTL before 2d3a776 (system places in the ready bits)
========================== ============================================================================================================ ==================================================================
``sysplace_loads_ready``   pass: ready not low beyond the allowance in any of 535 load-only cycles (413 excused), 108 loads in the case fails: ready low in 5,825 of 5,827 such cycles, 1 load in the case
``sysplace_release_retry`` pass: one retry beat in the case in each of the two rounds                                                   fails: no retry beat (0 against 2)
``ready_idle_streams``     pass: 343 low cycles (0.017), longest run 4 cycles, 1 cycle of initialization left out                       not run
``queue_full_bound``       pass (contexts 5 and 6 at weight 15): 625 waits behind a full queue, all of 24 to 31 cycles                  not run
========================== ============================================================================================================ ==================================================================

In ``sysplace_loads_ready`` every low cycle of context 3 in the case came
within 16 cycles of a transfer of the context, 15 of them only because an
issue again of a handed-back load counts. At weight 1 the loads of contexts 5 and
6 in ``queue_full_bound`` came back in retry beats after one or two of their
32 lines on every issue (5,540 retry beats and no AXI read while they
streamed), so the grouping stage never worked through a long load while the
queue was full and the longest wait was 31 cycles with one of 24 or more.

Every reservation test passes on the current RTL. The ``SC`` failed in all
eight rounds of each test after the atomic, and in the race the ``SC``
failed in 10 of 16 rounds and the atomic and the ``SC`` were in flight
together in all 16.

Synthesis history
-----------------

The timing table of the README gives the current figure of every unit. This section keeps the earlier attempts and what each changed, with the make target and commit of each.

The read cache failed by 479 ps at ab8b4a6 (``make synth-unit UNIT=tg_l1rd``,
57,513 cells), from the install line input through the install way choice into
the write data of both tag copies, where one buffer drove 79 macro pins. The
copies now take an install one cycle late, from registers. The tag is repeated
over the row, the write mask has one flop per bit, kept apart in synthesis
because a macro pin loads a net like ten gates, and a lookup corrects the row
it read for the install of the cycle before. A first try that decoded the mask
from the registered way failed by 975 ps, because that decode then drove the
mask pins and the probe clear of the valid bits together. The miss entries
failed by 169 ps at ab8b4a6 in ``tg_l1mshr_send``, from the output queue's
group room through the sender's pick into its lock register. The sender now
forms each context's head state (atomic, group continuing, next entry) before
the pick and selects it with the one-hot grant, so the room no longer passes
the grant's index and two 32-way selects. Both changes keep the units
cycle-identical, and assertions compare the new selects with the old ones in
simulation.

The crossbar failed by 189 ps from a slice's stall input, measured before the
claim path of the slice places per context was added (the ``tg_xbar`` row).
Each input now takes one of the proposals offered to it in an order that every
output works out from flops (the input's round-robin state and the proposals'
inputs), so a stall reaches the accept, the claim output and the input's pop
through one AND and an OR of eight, not through an arbiter and its index. A
round-robin arbiter beside it checks in simulation that the choice is the one
it made before, and ``tb_xbar`` gives the same rates as before (0.789 and
0.796 of the port limit). The request network is synthesized on its own,
because it holds the stall inputs and the claim outputs. Flattened (``make
synth-unit UNIT=tg_xbar_req`` at add038c) it was stopped twice in ABC's
technology mapping, whose input netlist was 48 MB: the first time after 15
minutes, 7 of them in ABC, when the machine's available memory fell under 3 GB
beside other jobs (the run held 2.1 GB), and the second time at the time limit
after 70 minutes, 61 of them in ABC. With ``SYNTH_HIERARCHICAL=1``, ABC maps
the sixteen input queues, the eight pickers and the output FIFOs one module at
a time, about 40 seconds a queue, and the rest of the network is an input of
16.8 MB that maps in 12 minutes. A run then takes 34 minutes of Yosys with 1.4
GB at most, and the timing report about 4 minutes. At abadb18 the network
failed by 150 ps, with 164 ns of total negative slack, from a slice's stall
input through the proposal's live check, the input's accept and its pop into a
queue's second-entry registers; register to register it met the clock by 343
ps on the same path from another input's list count. A queue now places a push
as head or second entry from its count before the cycle, so the pop reaches
those registers through one gate and not through the count update, and
assertions compare the two forms in simulation. At 04a3d36 the second-entry
registers meet the clock and the total negative slack is 4.3 ns, but the worst
path, at -154 ps, now ends at the popped slot's free flag, where one inverter
inside the queue drives 14 pins in 379 ps. A kept module is mapped without the
loads outside it, and ABC leaves such drivers small (in the first run an
inverter at the queue's pop input drove 18 pins in 397 ps), so resizing after
placement will probably recover most of the failure. ``tb_xbar`` gives the
same rates as before (0.789 and 0.796 of the port limit).

The ``tg_l2`` figures come from the slice with its fill buffer split into one
RAM per beat, its tag state into one register file per way, its data RAM row
gated per bank and the exclusive pair's read beats registered, measured
flattened with ``make synth-unit UNIT=tg_l2``, before its side queue grew to
sixteen places and before the in-order wait of reads and atomics at
allocation; those two changes have not been synthesized. The whole ``tg_l1``
was measured with ``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` on the
L1 before its coalescer, P1 skid and reservation changes, and the
``tg_l1_pipe`` and ``tg_l1wr`` rows with ``make synth-unit UNIT=<module>``
after them (``tg_l1wr`` before); the output register's give-way came later and
is not timed. A ``tg_coal`` synthesis was stopped after an hour in technology
mapping, and ``make synth SYNTH_HIERARCHICAL=1`` of the full ``tg_top`` was
stopped after 90 minutes in Yosys's coarse check pass, with three unit
syntheses beside it.

A first layout was run on the write-tracking FIFO with ``make pnr
PNR_UNIT=tg_l1wr_track`` on an earlier build (7,495 cells and one
``fakeregfile_128x64``), the smallest unit with a RAM macro that we expected
to route within two hours. The synthesized ``tg_l1rd`` (57,513 cells) and
``tg_mem_wr`` (50,838 cells) were too large for that. The run was stopped in
detailed routing at its time limit, so there is no routed figure yet:

.. list-table::
   :header-rows: 1

   * - stage
     - worst setup slack, slow corner
     - worst hold slack, fast corner
     - area
     - state
   * - after global routing
     - +177 ps (+1,052 ps register to register)
     - +7.8 ps (+39.4 ps register to register)
     - 1,431 µm² of cells at 46% utilization
     - 38.5 minutes of flow stages up to here
   * - detailed routing
     - 
     - 
     - 
     - stopped after 19 minutes with 620 violations at 30% of the first pass


The flow reports setup only at the slow corner and hold only at the fast
corner before detailed routing. The run was stopped twice when the machine's
available memory fell under 4 GB, and it resumed each time from its last
finished stage.

The first layout of a whole unit with macros was run on the memory port with
``make pnr PNR_UNIT=tg_mem`` at ab8b4a6, the smallest unit in which every
storage array is in place (106,155 cells and 10 ``fakeregfile_64x64`` after
synthesis, a core of 42,251 µm² at 40% utilization, two threads). It was
stopped at the time limit in the clock tree stage's hold repair, after 131.5
minutes, so there is no routed figure yet:

.. list-table::
   :header-rows: 1

   * - stage
     - worst setup slack, slow corner
     - worst hold slack, both corners
     - area
     - time
   * - synthesis
     - +511 ps (+1,124 ps register to register)
     - 
     - 16,877 µm² of cells
     - 8.3 minutes
   * - global placement and resizing, placement parasitics, ideal clock
     - +251 ps, a configuration input into the regulator levels
     - -12.5 ps, before the clock tree stage repairs hold
     - 16,892 µm² of cells at 40% utilization, 107,826 instances
     - 99.6 minutes up to here (floorplan 6.8, macro placement 26.3, global placement 31.5, resizing 22.4)
   * - detailed placement, as the flow reports it
     - +246.5 ps
     - -11.5 ps at the fast corner, 543 violations before the clock tree stage repairs hold (the worst from a write-request input into a write-buffer macro, whose hold is 50 ps against the input's 20 ps)
     - 16,892 µm² of cells at 40% utilization
     - 19.5 minutes
   * - clock tree, hold repair
     - no setup violation with the propagated clock
     - -538.6 ps at the start of hold repair, 9,913 endpoints, the worst into a write-buffer macro; -487.4 ps after 1,330 iterations and 4,541 hold buffers (+1.9% area)
     - 
     - stopped here, 11 minutes into the stage


Before the clock tree, the worst hold path ran from a write-request input,
whose minimum delay of 20 ps counted from the ideal clock edge, to a
write-buffer macro with 50 ps of hold. Once the tree delayed the macros' clock
by 552 to 557 ps, such paths made up most of the violations, although in the
block the sending unit sits on the same tree. ``syn/constraint.sdc`` then
timed a unit's ports against a virtual clock whose edge came 550 ps after the
source edge, given as a source latency because the layout propagates every
clock, while ``clk`` carried the same delay as an ideal latency before the
tree was built. A second run (``make pnr
PNR_UNIT=tg_mem``, three threads, with the constraints of eacfa61 on the RTL
of b270c36, whose ``tg_mem`` is that of the current RTL) ran synthesis,
floorplan and placement with the latency first given to both clocks as an
ideal one, which cancels before the tree, and the clock tree stage and what
follows with the source latency:

.. list-table::
   :header-rows: 1

   * - stage
     - worst setup slack, slow corner
     - worst hold slack, both corners
     - area
     - time
   * - detailed placement, as the flow reports it
     - +255.8 ps
     - -11.5 ps, 543 violations before the clock tree stage
     - 16,891 µm² of instances at 40% utilization
     - 70 minutes from the start of the run to here
   * - clock tree with hold repair
     - +120.2 ps with the propagated clock
     - -167.3 ps at the start of hold repair, 1,023 endpoints, all outputs; -103.2 ps after it, 434 violations, 52 hold buffers; clock skew 85 ps for setup and 100 ps for hold
     - 18,214 µm² of instances
     - 16.4 minutes
   * - global routing with timing repair
     - 
     - -103.3 ps after 420 iterations and 1,016 hold buffers, 949 endpoints at the start, the worst at the AR channel output ``m_axi_ar_o``
     - +1.8% over the clock tree stage
     - stopped after 104.5 minutes, about 4.5 of them in the global route itself


The remaining violations are output hold checks. The unit's own flops that
drive its outputs get their clock up to 100 ps before the 550 ps of the
virtual clock, so no single latency suits both the inputs, which want the
latest sink, and the outputs, which want the earliest.

Deliberate faults
-----------------

``dv/mutants/mutants.tsv`` holds one-line faults drawn from the RTL by
``dv/mutants/draw.sh``, each with the test that must fail under it. The table
is committed before any run, and a later draw only adds rows, with a new seed
and ids past the last row. A row leaves the table only if its fault does not
build or its line is gone, and the table's header says why each row left.
``dv/mutants/run.sh`` finds a row's line by its old text within 100 lines of
the given number, so code that moves further needs the line column updated.
A survivor counts as equivalent only when its own eqy or sby proof passes, and
``make mutants`` accepts at most two survivors waived with a written reason.

Known issues in detail
----------------------

The README lists each known issue in a line or three. This section gives the measurements and the reasoning behind each, under the same title. Earlier text is kept where its figures still explain the design.

Downstream shares
~~~~~~~~~~~~~~~~~

The L1 grants its shared miss entries by virtual time
(``doc/microarchitecture.rst``, "Miss-entry grant"), and the slices charge
every write-back they start, reserved ones included, to the write scheduler.
Two designs of the L1 grant were measured at full size, seed 1, with
``MISS_CAP`` at its reset value. The first let a context take a shared entry
while it held fewer than its weighted part of the entries its CU may use
(parts of 2, 4, 6 and 8 of 20 in ``target_bandwidth_share_mixed``). It held
every context at 96.5% of its part (1.93, 3.86, 5.80 and 7.72 entries per CU)
and was 5.3% off at worst, with 3 of 21 windows over 5%: the weight-1 contexts
got 103.7% to 105.3% of their shares and the weight-4 ones 96.0% to 99.4%. The
standing queue then was past the L1. The ports held about 240 of their 256
read IDs and about 94 misses waited between the CU ports and AXI, and the
weight-4 contexts had 33.3 lines in flight at the CU ports against 23.6 at AXI
(weight 1: 8.4 against 6.2), so a heavy context's misses waited longer there.
The second design, the one built, charges each reservation 4096 divided by the
weight and lets a context take a shared entry only while it is less than two
weight-1 lines ahead of the lowest time among the contexts that want entries,
so it divides the lines started rather than the entries held. At full size it is 1.7% off at worst over the 21 windows of ``target_bandwidth_share_mixed``, every context between 98.3% and 101.7% of its share in every window, with 8.0, 16.5, 25.2 and 34.1 lines in flight at the CU ports per context of weights 1 to 4 over its four CUs and a round trip of 307 to 327 cycles per line.

With all sixteen contexts on every CU (``target_bandwidth_share_all``) the
second design is 8.7% off at worst at full size, every one of its 21 windows over 5%: the weight-1 contexts get 103.9% of their shares on average and up to 108.7% in a window, the weight-4 ones from 96.6%. A weight-1 context has 23.9 lines in flight at the CU ports but only 6.3 reads at AXI, and a round trip of 904 cycles per line at the CU port (1,621 per instruction from its first transfer) against about 410 for weight 4, so most of its lines wait between the CU port and AXI. The weight-1 contexts have their ready bits low in
about half the cycles (STALL 49%), and their loads are handed back and issued
again, so their round trip from the first transfer is much longer than the
others'. At mid size the two read schedulers of a slice granted each context
within 3.2% of its weight over the span (weight 1: 2.42% to 2.52% of the lines
against 2.5%). At full size the queue probe (see "Share measurements") finds
the standing queues at the L1 miss entries and at the slice transaction
entries, with almost nothing waiting between them, and the weight-1 contexts
holding 4% to 9% more slice entries than their part, which matches their
excess. So the share of this layout is set where the slice grants its entries,
and the excess of the weight-1 contexts comes in there. We did not find why a
weight-1 context holds its entries longer or gets more grants than its part,
and ``tg_wfq`` was left as it was.

With the four contexts of one weight on each CU
(``target_bandwidth_share_one_weight_per_cu``) the full-size run is 136.5% off
at worst, every one of its 21 windows over 5%. The weight-1 contexts get
235% of their shares on average and up to 236.5% in a window, weight 2 127%,
weight 3 85% and weight 4 64% (63.2% at worst). Every context has about 21
lines in flight at the CU ports and 14 to 15 reads at AXI, at a round trip of
307 to 346 cycles per line, so every CU moves about the same bytes whatever
the weight of its contexts. As worked out above, a CU of weight-4 contexts
would need 12.8 bytes per cycle where its entries carry about 9.5, so the
L1's miss entries set this layout's shares, not the slice schedulers.

When the readers' misses evict the writers' dirty lines
(``target_bandwidth_share_evict``) the full-size run is 5.3% off at worst and
is listed as known. The weight-1 writer context 12 gets 105.3% of its share of
the written bytes in its worst window and 103.3% on average. Before the input
queue kept one instruction per context the same run was 5.0% off, with the
readers within 3.6% (weight 1 up to 103.3%, weight 4 down to 96.4%) and the
writers within 5.0% (context 8 at 105.0%, context 15 at 96.3%), and seeds 2 to
4, run by hand outside the lists, gave 3.2%, 4.1% and 4.4%. The mid-size run of the same test fails at 6.7% off,
13 of its 21 windows over 5%, with weight-1 reader context 4 at up to 106.7%
and weight-4 reader context 7 down to 93.5%, and it is listed as known. The
queue probe on the full-size run finds the L1 output queue's shared places
all taken in 98.0% of the cycles and the slice input's in 75.2%, every
slice's transaction entries busy in 49.2%, and all sixteen write-back
entries of a slice busy in none. The writers wait for the write scheduler
in 58% to 87% of the slice-cycles, about 11 write-back entries of a slice
are in use on average, and the readers are refused a miss entry at the L1
in 81% to 98% of the CU-cycles. The probe does not tell general from
reserved write-back entries, so how often a reader's dirty victim found no
general entry free was not counted.

When every reader load is a gather of 32 new lines
(``target_bandwidth_share_evict_gather``) the full-size run is also 5.3% off
at worst and is listed as known, but here the weight-4 writer context 15 falls
short. It gets 94.7% of its share of the written bytes in its worst window and
95.6% on average, and 4 of the 21 windows are over 5%. The readers stay within
1.6% (weight-1 context 4 at up to 101.6%, weight-4 context 7 down to 98.7%).
The readers' round trip per gather is about 20,000 cycles at weight 1 and
5,400 at weight 4, so their shares are set by the L1's miss entries before
they reach the slice. In every window 2.7% to 3.0% of the lines the readers
read are counted evicting a writer's dirty line. The mid-size row passes, 3.6%
off at worst, with 2.4% to 3.1% of the readers' lines counted the same way.

With eight readers and eight writers (``target_bandwidth_share_write``) the
full-size run is 2.9% off at worst and passes. In
``target_share_release_every_line`` (WR-4) the releasing writer of weight 1
stays within 4.3% of its share of the written bytes, but the device releases
of 8 dirty lines by the other context take 310.6 cycles on average and 3,457 at
worst over 76 releases, 46 of them over 150 (288.4, 3,602 and 75 releases
before the changes to the miss-entry grant and the system-scope store lines). ``target_release_latency_device``, where
the other context stores at device scope without the saturating readers and
writers, stays at 65 cycles, so the extra time comes from the saturated
write path. The queue probe, run by hand on this test at full size on the
RTL of 96b0ad4, which gives the same figures, splits a release into its steps. Of its 288 cycles, 186.7 go to
writing its lines through and 99.3 to waiting for their acknowledgments, and
the steps before take about 7. While the lines are written through, the
output queue of the releasing CU has all its shared places taken in 98.0% of
the cycles and the slices' shared input places are all taken in 70.4%, by the
saturating writers. So the release's write-throughs stand in the L1 output
queue behind the writers' messages, and then wait for their
acknowledgments behind the same writers at the slices. A release has no
place or priority of its own in the output queue beyond its context's
reserved place, which is why the bound is missed.

Earlier measurements, on the design before these changes:

The fairness target is not met, and three designs have been measured against
it, the third described at the end of this item: the weighted round robin at
the crossbar, L1 output, entry grants and AXI issue (128.8% off its share at
best, every context getting about a sixteenth of the read bandwidth whatever
its weight), and a byte-counted deficit round robin at entry allocation and
AXI issue (136.8%, not landed because ``random_device_modes`` small 3 then
read a value the model does not allow). The binding limit was probably the
in-order slice input or the L1 miss entries, not the arbiters. The
specification now gives every context its own places at each slice input and
two virtual-time schedulers per slice, and the share tests judge every
20,000-cycle window of a 40,000-cycle span. The places and the read scheduler
are built, and the shares are still about equal whatever the weight:
``target_bandwidth_share`` is 151.8% off at worst over its 21 windows (context
0, weight 1, at 251.8%, weight-4 contexts from 54.2%), with every context
waiting in 100% of the span and an L1 miss round trip of 373 to 468 cycles
(the specification's bound is 496). With one context of each weight on every
CU and ``MISS_CAP`` at four times the weight, ``target_bandwidth_share_mixed``
was 52.6% off on a build before the last crossbar and streaming-fill changes,
the best figure so far. In ``target_bandwidth_share_write`` on that build the
writers, whose write-back entries no scheduler granted then, were 510.4% off
(context 8, weight 1, at 610.4% of its share of the written bytes), and on the
final build the run passed the runner's 600-second limit. So the read
scheduler is not where the shares are decided. Where they are decided was
measured with temporary counters on every queue of the read path, in both
share tests at mid size (4 CUs, 2 slices, one port, which gives each CU and
each slice the same load as the full block) over 20,000 and 40,000 cycles,
seed 1. At mid size ``target_bandwidth_share`` was 213.6% off over its 21
windows (context 12, weight 1, at 313.6%) and ``target_bandwidth_share_mixed``
54.4%. The binding resource is the L1 miss entries. A CU with four active
contexts may use 20 of its 32 entries, because each of the twelve idle
contexts keeps one reserved, and every CU had 19.4 of them busy on average.
Downstream of them almost nothing waits: under 0.05 messages per context on
average in the L1 output queues and the crossbar lists, under 0.8 in a slice's
places, a context stalled at a slice input in at most 4% of cycles, and empty
``tg_mem`` issue queues. Past the L1 the misses go straight on to memory. A
slice had a free general entry in about half the cycles, 2.3 to 3.6 contexts
waited in the park places when an entry was granted, and the port kept 60 of
its 64 read IDs busy with its R channel busy in 99.9% of cycles, so the only
standing queue past the L1 is inside the memory, behind every weighted
arbiter. A context's bandwidth is then its miss entries divided by its round
trip, and the L1 grants its shared entries to whichever context offers first.
The same counters at full size over a 20,000-cycle span gave the same picture:
19.4 busy entries on every CU, about five per context in
``target_bandwidth_share``, each port holding 59 to 60 read IDs with its R
channel busy in over 99% of cycles, and empty ``tg_mem`` issue queues. In
``target_bandwidth_share`` the four contexts of a CU have one weight and hold
about five entries each, so a weight-4 CU would need its 20 misses back within
200 cycles to carry 40% of the memory bandwidth, less than the memory latency
alone, and no scheduler past the L1 can make that up while the memory is
saturated. In ``target_bandwidth_share_mixed`` the contexts of weights 1 to 4
held 2.9, 5.9, 4.9 and 6.0 entries per CU, because the caps of 4 to 16 add up
to 40 and so bind only the weight-1 context. Caps in proportion to the weights
that add up to the 20 usable entries would be 2, 4, 6 and 8, below the lowest
``MISS_CAP`` of 4, so the register of FR-2 (``doc/design_review.rst``) cannot
set these shares. A trial copy whose L1 lets a context take a shared entry
only while it holds less than its part of the entries its CU may use, in
proportion to its ``MISS_CAP`` among the contexts holding entries (2, 4, 6 and
8 of 20 there) brought ``target_bandwidth_share_mixed`` at mid size from 54.4%
to 8.0% off over its 21 windows, with the port still saturated, and giving
granted park places the first pipeline slot brought it to 7.2%. The rest is
the weight-1 contexts at up to 107% of their share. We think they gain at the
read scheduler, where a context that rejoins starts at most one of its own
quanta behind, and a weight-1 quantum is four times a weight-4 one, but this
has not been measured. Neither change is in the RTL. The write scheduler now
grants the write-back entries of plain stores. On the mid testbench (4 CUs, 2
slices, seed 1), where the writers do not finish filling their ways before the
span, the same test gave 554.4% off before it (writer context 8, weight 1, at
654.4%) and 255.7% after it, with every writer within 1.2% of its share of the
written bytes (context 15, weight 4, at 98.8%) and the worst deviation now a
reader's (context 0, weight 1, at 355.7%). At full size with the write
scheduler the test is 199.3% off: the writers of whole lines are within 4.7%
of their shares of the written bytes, the scattered-store writer (context 12,
weight 1) gets 34.1% of its share, and the readers range from 58.9% to 299.3%
of theirs, as the L1 miss entries set them. This is the best figure after two
designs built for the slice schedulers and one measured trial at the L1, and
the target stays missed: the places per context and the read scheduler
(``target_bandwidth_share`` 151.8%, ``target_bandwidth_share_mixed`` 51.1% at
full size before lanes were handed back to the CU), and the write scheduler
beside them (``target_bandwidth_share_write`` 199.3%). With lanes handed back
the three give 138.7%, 61.8% and 151.2% (the measured-results table). Closing
it needs the L1's shared miss entries granted by weight, which the trial
shows, and ``target_bandwidth_share`` also needs more than the 20 entries a CU
with four active contexts may use, or a memory that is not saturated.

Clock and layout
~~~~~~~~~~~~~~~~

``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` at 0bc2664 gave 978,700
cells and 159 macros, -2,552 ps between registers from a system place flag of
``tg_l1_sysrel`` (``sent_q``) through the coalescer's ready and take logic
into the epoch counters of ``tg_sync`` (94 levels), -1,014 ps from the
configuration input through the miss-entry cap into ``can_reserve_group``, and
-1,650 ps from the same flags to ``ctx_request_o``. The configuration is now
registered at the L1's input, so the input path is gone. The miss-entry
grant now selects each context's line cost by an AND-OR of constants, because
the flow read the earlier indexed table as a ROM behind the weight registers
(16 memories of 208 bits in a Yosys check of the unit, none after). The L1's
ready bits, its activity outputs and its release event now come from flops
(``doc/microarchitecture.rst``, the table of the L1's outputs), the
write-status table takes write acknowledgments a cycle late, and the write
cache's room takes the stage-1 store as a late select. A version that also
registered the output-queue room at the CU ready bits and picked the output
queue's next message from the ready bits of the cycle before was built, and
taken back because ``iso_wide_cas_release_pools`` (4 of the 6 compare-and-swaps
it needs with the pools full) and ``coh_read_read_partial`` mid 2 (8 of 10
races) then failed. The whole L1 has not been synthesized with these changes.

``make synth-unit UNIT=tg_l1mshr`` on the sources of 993a8e8 meets the clock
under the current constraints by 124.3 ps from an input (``rsp_flit_i`` into
the atomic group counts, 29 levels), 275.2 ps between registers and 134.6 ps
to an output (``atom_ack_o``), with 67,895 cells and 42 macros. The output
queue's room ends in the send lists (+147.4 ps into ``unsent_q``, 20
levels), because an atomic is counted from the send register a cycle after
its pick. When the count followed the pick, on the sources of fb8d4c5, the
room reached ``epoch_q`` and ``wr_issue_o`` and the unit failed by 18.9 ps.
``make synth-unit UNIT=tg_wfq`` on the sources of fb8d4c5, with the waiting
input, meets it by 75.3 ps from ``charge_ctx_i`` into the virtual times (32
levels), 779.7 ps between registers and 598.8 ps to an output, with 16,578
cells. ``make synth-unit UNIT=tg_l1wr``
failed by 242.3 ps at 96b0ad4 from the stage-1 valid flag to
``wc_req_ready_o`` (32 levels) and meets it on the sources of 3c7ed85, with
+344.4 ps from ``wc_req_i`` to ``wc_req_ready_o`` (15 levels), +1,037.9 ps
between registers and +594.9 ps to an output (63,331 cells, 17 macros).

``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` at 577eb50 (about two
hours on a loaded machine) gives +343.5 ps from an input, -2,091.4 ps
between registers on 86 levels from a system place flag (``sent_q``) of
``tg_l1_sysrel`` into ``epoch_q`` of the miss entries, and -1,323.9 ps on 71
levels from the same flag to ``cu_req_ready_o``, with 1,011,534 cells and 69
macros. That chain has since been cut in three places: the system release
messages leave ``tg_l1_sysrel`` through an output register and count as sent
when loaded, the output queue claims write-through places from the counts at
the start of the cycle and keeps each context's free places in a register
(``wt_room_o`` comes from flops only), and the miss entries count an atomic
from the send register. ``make synth-unit UNIT=tg_l1_sysrel`` then meets the
clock by 793.8 ps. ``make synth-unit UNIT=tg_l1_oq`` meets it by 1,075.5 ps
between registers but fails by 262.4 ps on 26 levels from
``wt_claim_ctx_i`` to ``room_o``, an input-to-output path that the unit's
port budgets give only 40% of the cycle, while in the L1 that input comes
from a flop of ``tg_l1wr``.

``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` at f3c8af5, after the
cut, took 55 minutes and gives +340.8 ps from an input, -899.4 ps between
registers and -235.8 ps to an output, with 1,011,226 cells and 69 macros.
The worst path between registers now starts at the read pointer of the sync
request unit's done FIFO and runs through ``tg_l1_sysrel``, the response
former, the miss entries, the request pipeline and the miss entries again
into the overflow and valid flags of the write-status table (75 levels,
ending in a net of fanout 28). The worst path to an output starts at the
output queue's reset flag and runs through the queue's room, the write
cache's write-through pick and the queue's admission to ``cu_req_ready_o``
(47 levels).
With the output queue's admission and room taken from compares of flops,
``make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1`` at 479a0e7 gives +340.0
ps from an input, the same -899.4 ps path between registers, and -21.3 ps
from the output queue's reset flag to ``cu_req_ready_o`` (-235.8 ps before),
with 1,003,924 cells and 69 macros. ``make synth-unit UNIT=tg_l2`` at 479a0e7,
with walk steps waiting at the write scheduler and both schedulers' accepts
and charges registered, meets the clock: +324.9 ps from ``mem_wr_rsp_i`` to
``err_evt_o``, +620.5 ps between registers into the read scheduler's virtual
times, 459,244 cells and 116 macros.

``make synth-unit UNIT=tg_l1_oq`` at f3c8af5 gave the same -262.4 ps, with
213,823 cells. The output queue now compares every context's places with
each threshold straight from ``places_q`` and the inputs only select among
the results, with the same admission and room, so no register was added and
no ready bit lags. On the sources of 39fb245 the unit meets the clock by
115.4 ps from ``wt_claim_ctx_i`` to ``room_o`` (18 levels), by 575.2 ps from
an input into a register, by 1,238.8 ps between registers and by 1,385.8 ps
from a register to an output (``wt_room_o``), with 208,662 cells.

The registered slice stall of the crossbar has been built twice. The first
version stalled a context one place early and held a second claim into a
full shared pool, and was taken back because ``iso_unsent_store`` (mid 1 and
3) then reached its race only 38 and 69 cycles long against 200. The second
registered each slice's stall at the crossbar input and had the slice raise
it one message early, absorbing one more message per context, with
``tb_xbar`` at 0.788 and 0.793 of the port limit and ``target_l2_bandwidth``
at 94.6%. With it the slices' shared places were never all taken in
``iso_wide_cas_release_pools``, which found none of the 6 compare-and-swaps
it needs with the pools full, so it was taken back as well. Neither version's
synthesis finished, and ``tg_xbar`` stays at -205 ps.

``make synth-unit UNIT=tg_l2`` at 9f10085, where the slice registers its
configuration and the input's place writes with one mask flop per 32 bits,
gives -180.4 ps from ``reg_grant_i`` (41 levels) and -132.1 ps between
registers from the write-back buffer's ``kept_q`` (56 levels), both into the
write scheduler's virtual times, and +366.2 ps to an output, with 453,485
cells and 116 macros. Before these changes the same unit had -100,546 ps
between registers, from the input FIFO's read pointer into 576 macro mask
pins through one net, and -1,331 ps from the configuration input into the
read scheduler's virtual times. ``syn/sta.tcl`` can also time after a
buffering-only repair (``STA_BUFFER=1``); it was checked on ``tg_hinv`` and
not run on ``tg_l2``.

The schedulers' accepts and charges are now registered and land in the
virtual times a cycle late. With the write scheduler's accept and charge and
the read scheduler's charge registered, ``make synth-unit UNIT=tg_l2`` at
86b626e met the clock from every input, the regulator's grant included, but
failed by 73.3 ps between registers on 53 levels from the transaction
table's entry states (``u_mshr.state_q``) through the park grant and the
pipeline's take into the read scheduler's virtual times. With that
scheduler's accept registered as well, the same target at d3b4a0a meets the
clock with 459,161 cells and 116 macros and no negative slack. Its worst
path, at +386.4 ps, runs 14 levels from ``mem_wr_rsp_i`` to ``err_evt_o``,
and the worst between registers, at +671.8 ps, runs 37 levels from the write
scheduler's registered charge into its virtual times, so the regulator's
grant was not registered at the slice input. On that design
``target_bandwidth_share_evict_gather`` (mid 1) gives 3.7% against 2.8%
before, ``target_bandwidth_share_evict`` (mid 1) 7.1% as before and
``wbwait_gather`` 6.2% at small and 29.3% at mid size, and the full-size
rows have not been run.

Every port delay of ``syn/constraint.sdc`` is given against the clock at
one of the unit's own flops, so each corner uses its own insertion delay. The
inputs have a driving cell and the clock has 50 ps of setup and 10 ps of hold
uncertainty, but the outputs carry no load (see "Port constraints"). ``make
pnr PNR_UNIT=tg_l1wr_track`` at c6e9163 left global routing at +22.0 ps of
setup and +15.7 ps of hold, and after extraction fails hold by 0.2 ps at
the fast corner with +41.0 ps of setup (see "Layout" above). The whole block is about 20 million cells at full size; at about 30,000 cells an hour and 18 GB for 60,000 cells it does not fit
this machine.

Earlier measurements, on the design before these changes:

Timing at 384 MHz is not closed, and no layout has been routed (see the timing
table). The first layout, of ``tg_l1wr_track``, was stopped in detailed
routing, the first layout of ``tg_mem`` was stopped in the hold repair of its
clock tree stage after 131.5 minutes, and the second, with the ports timed
against a virtual clock one tree insertion late, passed the clock tree stage
at +120 ps setup and -103 ps hold and was stopped in global routing's timing
repair. After these two attempts no further layout was made, so ``make pnr``
has no passing run and the release criterion for layout is not met.
``tg_l1rd``, ``tg_mem`` and ``tg_hinv`` meet the clock after
synthesis of the current RTL, ``tg_l1mshr`` meets it under the current constraints, and ``tg_l2`` and ``tg_csr`` did when they were
last measured. The whole ``tg_l1``, synthesized with its hierarchy at 7e81be8
before the hand-back, failed by 3,366 ps between registers in the holding
queue's pop, which the hand-back has since removed, by 1,007 ps from the
configuration input through the miss-entry cap into the reservation grants,
and by 1,516 ps from the system places of ``tg_l1_sysrel`` through the
coalescer's ready bits to the activity outputs ``ctx_request_o`` and
``ctx_stall_o`` and to ``cu_req_ready_o``. It has not been synthesized since
the hand-back. The coalescer has its first figure, and fails by 2,651 ps.
Grouping by leader replaced the 32 × 32 line matrix with 64 comparators of 41
bits, but three runs of ``make synth-unit UNIT=tg_coal`` were stopped in
technology mapping when the machine's available memory fell below 4 GB, and a
fourth with the area script (``ABC_AREA=1``) was stopped after 16.5 minutes in
ABC with 27.8 MB of input. Counting the generic gates before ABC showed
165,434 of the 256,732 in two selects of the request builder: the store data
of every word, taken from the highest lane that writes it, and the data of the
eight atomic slots. Both were written as an OR under an ``if`` in a loop over
the 32 lanes, so Yosys built a chain of 32 multiplexers for each bit, although
each select is one-hot. They are now AND-OR over the lane masks, and with the
hierarchy kept (``make synth-unit UNIT=tg_coal SYNTH_HIERARCHICAL=1`` at
7585beb) ABC took 21.4 MB and mapped it in 14.5 minutes, 18 minutes in all
with a peak of 0.9 GB: 270,908 cells and 180 ``fakeregfile_64x64``. Every
failing path ends in the holding queues. The worst runs from the write cache's
room input ``line_ok_i`` through the queue's pop to the read address of its 90
macros (-2,651 ps, 13 levels), and the worst register-to-register path from
the registered context of a take to the same address (-2,282 ps). Away from
the macros, the miss-entry room input ``entry_group_ok_i`` reaches the queue's
output context register (-2,262 ps) and its head pointers (-1,864 ps), and the
queue's counts reach the resume flags (-1,610 ps). Part of each is the
unbuffered read address that drives 90 macro pins, but most of it is the pop
decision, which is made in the cycle from this cycle's room checks. Two
attempts followed. Registering the pop, with the read address of the macros
from flops of their own, gave -1,860 ps, the worst path then running from the
holding queue's output context through the replay pick into the park flags,
and that change was not kept, because handing lanes back to the CU removed the
holding queue. With the hand-back the coalescer fails by 1,873 ps (the
``tg_coal`` row), from the input queue's read pointer through a release handed
back whole into the busy flags of the park rows, and by 1,744 ps from the
hand-back state through the replay pick. Freeing the park row when the retry
leaves the grouping stage and registering a wait flag per row would take both
out of the cycle, and that has not been done. After these two attempts the
coalescer is listed at its best figure. The store-after-read check is
registered in ``tg_l1_pipe``, so the room checks no longer wait for the
miss-entry compare. ``tg_xbar`` fails by 205 ps at 7e81be8 on the path of the
``tg_xbar_req`` row, from a slice's stall input into an input queue's free
flags. The input's choice among offered proposals now takes its order from
flops, so the stall passes one AND and an OR of eight to the accept, the claim
and the pop. The request network, synthesized with its hierarchy kept (``make
synth-unit UNIT=tg_xbar_req SYNTH_HIERARCHICAL=1``), meets the clock on the
claim outputs by 342 ps and fails by 154 ps from a slice's stall input through
the pop into an input queue's free flags, after two runs. Of that path, 379 ps
are one small inverter inside the queue, which placement and resizing should
shorten. The full ``tg_top`` has no figure: ``make synth`` with the hierarchy
kept did not leave Yosys's coarse check pass in 90 minutes, and a hierarchical
synthesis of the reduced ``tg_top`` (2 CUs, 2 slices) was stopped after 55
minutes in Yosys's coarse passes when the machine's available memory fell
below 1.5 GB beside other builds. A third, ``make synth-unit UNIT=tg_top
UNIT_PARAMS="NumCu=2 NumSlice=2" SYNTH_HIERARCHICAL=1`` at 7e81be8 (before the
hand-back), left the coarse passes after about 55 minutes at under 3 GB and
finished after about four hours with 3,146,769 cells and a worst setup slack
of -100,550 ps, on a 9-level path from a slice input's flit FIFO read pointer
into the write masks of its place RAM macros. A net that drives that many
macro pins without the buffers placement adds explains a figure of that size,
so it says nothing yet about the paths across units, which were not read from
this report. The sixteen-place side queue, the in-order wait at allocation in
``tg_l2mshr`` (a 32 × 32 mask of earlier entries per slice and a 32-way line
compare) and the output register's give-way were added after the last
syntheses of ``tg_l2`` and ``tg_l1``. Post-synthesis figures count a net that
drives many macro pins without the buffers that placement adds (one buffer
drove 79 pins of the tag copies in ``tg_l1rd``, 1,169 ps on that net alone),
so we drive such nets from flops of their own where a path fails on them.

Walks of one context's system releases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sync_wave_empty_releases`` (mid 2) issues, on every wavefront of context
10, a system-scope store-release, a device-scope atomic with ``rel`` and a
second system-scope store-release, none of them with an active lane, and
then a system-scope store-release with one lane. Against the bound without
its ``Y`` term, 57 of the 256 atomics were late, by up to 47% (2,501 cycles
against 1,700 for cu2/ctx10/wave44), and one plain store of the context by
7% (1,816 against 1,700 for cu2/ctx10/wave63).

We traced cu2/ctx10/wave44 with prints in the L1 and the slice inputs. The
coalescer passed its request on in the cycle after the transfer and
``tg_sync`` took it two cycles later. The context's release round was then
waiting to close, because all four epoch counters were busy, each with one
write-through counted between cycles 21,184 and 21,569. Those writes were
acknowledged between cycles 23,195 and 23,433. The atomic's round placed its
marker at 23,199, closed its epoch at 23,428 and retired at 24,874, and the
beat followed ten cycles later. Nothing waited in the input queue, the
pipeline or the completion queue for more than a few cycles. The time went
to the write acknowledgments. The write-through counted at 21,184 reached
slice 0 only at 23,178, because context 10 held its four places there with
SYS_RELEASE messages nearly all the time, and a place freed only when a walk
ended (eleven walks of 155 to 181 cycles in that span). The late store was
handed back behind a system-scope release that found no system place, and a
place also frees only when a walk ends.

The specification requires both waits, since a slice walks for one release
of a context at a time and decides the context's messages in arrival order,
but the bound charged the walks of other releases only to a system-scope
release, and only for those in flight when it transferred. The bound now
charges one walk (``Twalk``) for each system-scope release of the context in
flight beside the instruction (``Y``), and the test passes. The check is
weak wherever ``Y`` is large. Here ``Y`` reached 221 and the 1,405
instructions with a ``Y`` term took at most 1.0% of their bound, and in
``l1_ready_other_system_fences`` (``Y`` up to 42) at most 1.1%. ``Twalk``
allows for a long walk at the context's write-back quota while these walks
took under 200 cycles, and ``Y`` counts every release in flight while only
those whose SYS_RELEASE reached the slice first hold a message. The
wait itself would shrink if ``tg_l1_sysrel`` sent one SYS_RELEASE per context
and slice at a time and let its acknowledgment answer every release of the
context parked before it was sent, or if a slice let the other messages of
a context pass a SYS_RELEASE that waits for a walk.

Fill race tests
~~~~~~~~~~~~~~~

The fill engine now drains filled miss entries in round-robin order, so a
filled entry waits for at most 31 other drains, and the 32-lane reloads of
``coh_read_read_wave_sweep`` meet their completion bounds on both seeds. The
race of ``coh_read_read_wave`` and its sweep depended on entries stuck filled
for thousands of cycles: with the new pick they reach it 0, 0 and 0 times (mid
1) and 5, 0 and 0 times (mid 2) against 25, 5 and 8, and the sweep 0, 0 and 0
on both seeds, with no bound or model error. Two stimulus attempts reached 0,
0 and 0 on every seed: an acquire before every burst with neighbours loading
the reader's line every 0 to 3 cycles and CU 0's response port always ready,
and the same with another context gathering 32 lines at a time from 1,024
others to keep the fill engine busy. The corner-fill tests at full size
pass at seed 1 with the new pick. ``coh_read_read_partial`` reaches 26 (small 1) and 20 (mid 2)
first loads newer than the own store, against a minimum of 10.

Earlier measurements, on the design before these changes:

A read or atomic that finds an unfinished earlier read or atomic of its L1 and
context on the same line waits behind it at the slice, per line rather than
per word, and one that could neither fetch nor reinstall through its regulator
at that moment fails and waits in its context's places, tried again after an
event of the slice or 32 cycles. A fill that may not install clears its line
from the read cache, so that a later load of the wavefront cannot hit an older
copy before the probe of the newer store arrives. The two tests of this case
(``corner_fill_newer_after_acquire``, ``corner_fill_newer_without_install``)
run at full size, seed 1, and reach it in all 6 of their rounds. In each round
the reader's CU holds 192 lines besides x, and a release of 64 of them written
by another CU, a range invalidation of 64 and host invalidations of 64 send it
probes while a streaming context stores x. CUs 2 and 3, which share the
reader's sharer group, hold 192 lines each, which CUs 4 to 15 write and
release, and the probes of those lines go to the reader as well. The reader
tries 4 to 30 cycles after the store of x, and another context of its CU
reloads x so that an older copy is back before each later try. That context
pauses while a try is in flight, because a reload that misses just after the
fill has dropped x brings the new value, and the test can then no longer show
that the dropped copy was older. At small size none of 24 rounds reached the
case, since two slices do not send probes faster than the reader's L1 applies
them. With eight slices and these writers, the first try of every round
brought the new value, 56 to 77 cycles after the store of x and 59 to 88
cycles before the writer's release completed. ``coh_read_read_wave`` (mid,
seeds 1 and 2) races other CUs' store-releases against one wavefront's loads
beside other contexts of its CU for 75,000 cycles, and found no older value.
With lanes handed back to the CU its race comes less often per cycle, so the
run was made five times as long, and both seeds now reach it as often as the
test needs (60 loads after an unanswered store, 7 after an acquire and 27
older values read by another context in between on seed 1, and 43, 6 and 22 on
seed 2, against 25, 5 and 8). At three times the length seed 2 reached only 4
loads after an acquire once the CU model issued handed-back instructions in
the order of their retry beats, so the margin on that count is thin.
``coh_read_read_wave_sweep`` (mid, seeds 1 and 2) runs the same race for
30,000 cycles while context 5 of that CU reloads 128 other lines and range
invalidations drop them again, so the probes of the target stores wait behind
those of the range. The model found no older value, and on seed 1 the race is
reached as often as the test needs (40 loads after an unanswered store, 15
after an acquire, 18 older values read by another context in between). Both
seeds are known failures, because the 32-lane load with which context 5
reloads the lines misses its completion bound: 17,811 cycles against 6,524 on
seed 1 (issued at cycle 1,731) and 18,125 against 7,372 on seed 2 (issued at
cycle 2,102). A version of the test that issued that load at cycle 30, before
any range operation, saw 18,109 cycles against 6,460, so the range operations
are not needed for it. A temporary trace on seed 1 found the cause in the L1's
fill engine. All 32 lines of the load were sent and their data had arrived by
cycle 2,402, but three of its miss entries stayed filled and waiting, one from
cycle 1,850 to 31,651. The fill engine takes the filled entry with the lowest
number, and allocation reuses the lowest free number, so while contexts 0, 6
and 7 keep reloading the four target lines they keep filling low entries, and
about 13 higher entries wait until that traffic stops. Nothing in the
specification bounds this wait, and it breaks the completion bound. A
round-robin pick of filled entries in ``tg_l1mshr`` removed the stall in a
trial (every load of the sweep met its bound, ``tb_l1`` passed), but then the
race of all four read-read tests was reached 0 to 3 times against the 25 the
tests need, with the CU's response port ready 60%, 30% or 15% of the cycles,
so ``coh_read_read_wave`` seed 2 would no longer pass. The race depended on
the stall, and the change waits for a stimulus that reaches the race without
it. With the load stalled, seed 2 reaches only 22, 4 and 15 of its 25, 5 and
8. A second trial of the round-robin pick changed the stimulus (two reader
wavefronts, a device-scope acquire and a burst of one to four loads each
round, neighbours loading in dense stretches, the reader's response port
always ready, 30,000 and 60,000 cycles). It reached the first two counts on
every run but one (70 and 32, 108 and 33, 53 and 26, 26 and 1) and the third
only 0 or 1 times, while the same stimulus with the lowest-first pick reached
7 and 6 in the base test and passed the sweep, so the third count still
depends on the stall and the trial was not kept. In one version of that trial
(mid seed 1) the model rejected two loads of wave 0 of context 0, issued at
cycles 340 and 343, that returned an older value of word 0xBC002140 than the
wavefront's load issued at cycle 339. It did not happen again on seeds 2 to 4
or with the lowest-first pick, the run could not be rebuilt, and no test in
the suite has that stimulus. ``random_device_modes`` small 208, found by a
sweep of 60 new seeds to return a newer and then an older store to one
wavefront, passes on this design.

Storage of an L1
~~~~~~~~~~~~~~~~

Release stores and atomics with release now go back to the CU for their
release step, and the coalescer has no park RAM (24 rows of 5,698 bits in 90
``fakeregfile_64x64``). By the shape rule of the RAM wrappers one L1 has 69
macros (it had 159), 552 kbit of macro capacity (912), 513 kbit in the
structures of the storage table (643), 257 kbit of them outside the read-cache
data and 231 kbit outside the read-cache data and tags, below the 256 kbit the
storage budget allows. These are counted from the wrappers' shape rule, not
from a synthesis. The hand-back keeps about 450 flops of state and 4,096 flops
of the lanes of a released store's last line. The largest structures left are
the output-queue places (27,160 flops) and the coalescer's input queue and
grouping stage (17,097 flops); the cells of each submodule are tabulated in
``doc/microarchitecture.rst`` ("Cells of one L1").

Earlier measurements, on the design before these changes:

Wide shallow FIFOs (the coalescer input queue of 2 × 5,733 bits, the L1
response and write-cache queues, the slice data response queue of 8 × 575
bits) and the ``tg_l2_atq`` staging requests (2 × 4,359 bits) are registers,
because through the RAM wrappers they would need tens of macros with two or
four rows used; the ``tg_atom`` lane slots (32 × 134 bits) are read in
parallel. The coalescer's park RAM (24 × 5,698 bits, 24 of 64 rows used) takes
90 register-file macros, because its width, a whole 32-lane instruction, sets
that count (``doc/microarchitecture.rst`` tabulates the L1 storage). Handing
lanes back to the CU removed the holding queues (64 × 5,732 bits in 90 more
macros), so one L1 went from 249 macros (1,272 kbit of macro rows built) to
159 (912 kbit), and its structures of more than 2 kbit from 1,001 to 643 kbit.
The L1 still holds 387 kbit outside the read-cache data, above the 32 KB that
the storage budget allows, and the park RAM and the crossbar's request input
queues (176 macros) are the largest that remain. Every array that synthesis
infers as a memory in ``tg_l2``, ``tg_mem`` and ``tg_csr`` is behind a wrapper
or at most 4,096 bits.

Fixed-priority picks
~~~~~~~~~~~~~~~~~~~~

``doc/microarchitecture.rst`` ("Fixed-priority picks") lists every
lowest-index choice among waiting work in the RTL with its bound. Only the
fill engine's pick was changed. Six have no bound stated: completions ahead of
fill deliveries and P4 beats in ``tg_l1_rsp``, the system release ahead of the
miss entries' messages in ``tg_l1``, the table error ahead of the exclusive
pair's error in ``tg_l2``, the lowest finished context's acknowledgment in
``tg_l2_walk``, and the lowest done system-write place in ``tg_l2_sysw``.

CI run time
~~~~~~~~~~~

``.ci/run`` is over its aims: ten minutes for lint, test and elab (31.9
minutes on eight cores in the last run, 39 in all against the half hour, with
a synthesis running beside it) and 90 minutes on two cores (90.6 when last
measured, when the table had 30 mutants against 37 now). Two rounds of cuts
have been measured on two cores. The first moved the mutants onto the suite's
coverage builds; the second, measured from 101.4 to 90.6 minutes, made the
test pool start the full-size tests first (make had started them last, after
every job that did not wait for a build) and stops each mutant run at its
first failed check. The run spends its time in three testbench builds (the
full-size one 20 minutes on two cores, most of it in the C++ compiler, because
Verilator gives every L1 and slice instance code of its own), the full-size
tests (the three share tests alone take about 19 job-minutes there) and the
mid and small tests; the flattened Yosys check of the reduced block takes
about 8 CPU minutes, most of it in ``check``'s loop search. We found no
further cut that keeps every test, check and mutant, so the miss stands at 0.6
minutes. The two-core figure was measured before the last merges, which
changed several long tests (``target_bandwidth_share_write`` now ends in 454
seconds on six cores instead of its 600-second limit, ``iso_quota_held_mixed``
in 216 instead of 331); the final commit has not been timed on two cores. A
two-core machine also needs about 7 GB free for the run.

Coverage and proofs
~~~~~~~~~~~~~~~~~~~

Coverage is measured at the small and mid sizes only, and tests that fail as
known write no coverage data. Verilator does not instrument continuous
assignments, so ``tg_top``, ``tg_xbar`` and ``tg_l1_write`` have no line
points and much of the datapath is unmeasured; toggle coverage is not
collected. Live lines never reached: the system-release write-error path
(``tg_l1_syncreq``, ``tg_l1_sysrel``), the write-staging overflow count
(``tg_l1mshr_wst``), four fail arms in ``tg_l2_decide``, three else arms in
``tg_l2_excl`` and one write-error path in ``tg_l2mshr``. The write-tracking
FIFO and the memory ID table are proven with small formal packages in place of
``tg_pkg`` and ``tg_mem_pkg``, which copy three functions, and the walker's
progress bound is proven only at two contexts. The slice's acknowledgment
gating has no proof. The crossbar's request order is proven in parts, and
for the whole unit only for 10 cycles from reset, and its wait bound fails
(see Formal proofs).

Reference model
~~~~~~~~~~~~~~~

The reference model has no release sequences, learns store order only from
loads whose value matches one store (not on words written by atomics, and at
most 256 orderings per word), and checks that an atomic immediately follows
the store it read only for add chains. It learns an atomic's written value
only from its response, so the memory check at a system release would reject a
value written by another wavefront's atomic still in flight; the random tests
that run atomics give each such context its own words. The testbench's
completion bound does not count a running range operation in W, so it is
stricter than the specification there. No test counts a write-back that was
already queued when a range flush started.

Races that the ports do not show
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Write-cache evictions, GPU probes meeting a read miss, the probe queue and
read-cache misses are not visible at the ports, so the tests of those races
count port-level stand-ins.

Range flush in the L1
~~~~~~~~~~~~~~~~~~~~~

The L1 step of a range flush writes through every write-cache line of the
context, not only those in the range, and a store that enters an L1 write
cache after that L1 has started its step stays there (a free outcome in the
specification). A range step that meets a locked line retries its set at once,
so a slow fill in the range spends walk slots until it lands.

Wide atomic lines
~~~~~~~~~~~~~~~~~

A read drain waits for an earlier atomic with ``rel`` of another wavefront of
its context until the CU has taken the atomic's last beat, so a CU that holds
its response port back delays the context's later drains, and the atomics with
``rel`` of one context on a CU are performed one after another. An atomic line
of more than eight lanes still waits until its context can reserve four miss
entries, because its chunks keep their entries until the line's one response
beat, and a group that took its entries one at a time could wait for ever on
shared entries held by other groups. The first context whose wide line waits
is marked, and until its group starts the other contexts of the CU start no
wide line and take a shared entry only while more than four stay free, so a
wide atomic can delay other contexts' misses by about one miss round trip. Its
chunks need only the ordinary output-queue room.

The chunks of an atomic line of more than eight lanes are separate operations
at the slice: another agent's write of the line can fall between two of them,
and at system scope each chunk is an exclusive pair of its own (the
specification states both, and ``atomlanes_device`` and ``atomlanes_system``
check runs and pairs per chunk; in ``atomlanes_device`` small 1, 29 chunks
found another write before them). Each chunk is answered on its own, so a line
of four chunks costs four slice round trips, one after the other under the
same-line order rule. An atomic now takes its staging buffer with its entry,
and one that waits for tokens, for an entry, for a buffer or behind an earlier
access of its line holds none (``slicein_atom_buffers_slow`` passes: 14,721
cycles of refused atomics waiting for tokens with no buffer held, context 7's
oldest message at most 7 cycles behind other contexts). A parked atomic keeps
its input place, the head of its context, and the read scheduler passes over
it while both buffers are taken, but one granted just before another atomic
takes the last buffer fails and is granted again. The synchronization bound
now counts each chunk of such a line as a line request, because at four CUs
adding with wide instructions to one word the chunks, each waiting for the one
before it, took up to 2,191 cycles against a bound of 1,544 that counted lines
(``atomlanes_device`` mid 2).

Slice admission
~~~~~~~~~~~~~~~

Parts of the slice admission are coarse. A walk or range step that waits for
the write scheduler is tried again on its next turn rather than when its
grant comes, so a kept entry stands idle for up to one round of the walk
slot, and another step of the same context that needs no entry drops it. A
head that cannot proceed is tried again after any event of the slice or after
32 cycles, which is coarse, and the pick among the contexts whose head may go is plain round
robin. The crossbar's accept drives the slice's place counts directly, a path
across units that has not been synthesized. Atomic chunks are sized by lane
slots, not by lane data: a chunk carries at most eight lanes whatever their
size and operation, each with a 64-bit operand and compare value, so a 32-lane
``ADD`` of 4-byte words is four chunks where its 128 bytes of operands would
fit one two-beat message.

Scheduler
~~~~~~~~~

The scheduler (``tg_wfq``) drops a pick whose context was charged in the two
cycles before, so one context takes at most one grant every three cycles, and
every four in the slices, whose schedulers take their accepts a cycle late. A
context returning from idle can take several grants in a row (5 in ``tb_wfq``
and in ``tb_wfq_late``, which runs the same model with both ports late). A charge to a context already 2^22 ahead of the scheduler's
virtual time is dropped. Its span of virtual times is checked only for 20
cycles from reset, because the unbounded proof did not finish in 20 minutes. A
``MISS_CAP`` above 17 acts as 17, because every idle context keeps one
reserved miss entry, and a new ``MISS_CAP`` applies from the second cycle
after the APB access, one cycle later than the other registers. For a walk
write-back of a line with several owners, the regulator charges the releasing
context.

Set conflicts and read IDs
~~~~~~~~~~~~~~~~~~~~~~~~~~

``review_dr9_misses_set_conflicts`` puts the lines of all its threads into
four L2 sets per slice. On mid seed 1 it failed with at most 63 of the port's
64 read IDs in use, because a miss that found every way of its set locked took
a general transaction entry and waited there. We counted the entries of each
slice every cycle over the run: such misses held 10.4 of the 32 general
entries on average (up to 15 over a thousand cycles), 0.4 were free and 19.8
were fetching. Such a miss now takes no entry and waits in its context's
places, or in its park place, until a line of its set unlocks. The test passes
at mid (seed 1) with every read ID in use in 147 cycles, and its loads end at
cycle 20,774 instead of 21,628. The port still averages only 40.7 read IDs
over the run (39.5 before), because the wait has moved to the slice input. A
context's head that waits for its set holds back the context's later misses to
the other sets, so its places fill and the L1 miss entries fill behind them.
Over the run 11.2 general entries per slice were free on average, while the
input places held 25.7 of 32 and 119.6 of the 128 L1 miss entries were taken.
In the cycles below 64 read IDs, a set had all 16 ways fetching in 97% and
every L1 miss entry was taken in 52%, so the set conflicts and the order of
each context's messages bound the port from there. The full-size run of this
test had each port at 64 read IDs on its own but never all four together (seed
1, before the change), and it has not been run at full size since.
``review_dr9_misses_in_flight`` spreads the same 32 lines per context over
every set and had every read ID of every port in use in 946 cycles at mid and
504 cycles at full (seed 1, full not in the suite because the run took 34
minutes).

Hand-back of lanes
~~~~~~~~~~~~~~~~~~

A context that runs out of its own L1 resources gets its lanes handed back,
and its ready bit comes back as soon as one miss entry or write-cache line is
free again. The CU then issues several of the context's handed-back
instructions at once, and only the first of them finds the resource, so the
others are handed back again. In ``tb_l1`` about one instruction in three gets
a retry beat (3,946 retry beats, 3,213 of them whole, for 11,981
instructions), and the run takes 61,233 cycles against 60,831 with the earlier
holding queue. Progress is guaranteed per context, and per wavefront only for
a CU that issues a context's handed-back instructions again in the order their
retry beats came, as the CU model does. With the CU model picking among them
freely, ``apb_miss_cap`` (small 1) had two loads of 32 lines miss the
completion bound (6,600 and 6,501 cycles against 6,208), and the specification
now states that order (design review HB-2). The park RAM still holds whole
instructions in rows reserved per context, and the structures of one L1 hold
387 kbit outside the read-cache data, above the 32 KB that the storage budget
allows. The hand-back had no design review of its own before its RTL, and rows
HB-1 and HB-2 of the review table come from its tests. With it,
``coh_read_read_wave`` reached its race less often per cycle (13, 4 and 5
against 25, 5 and 8 on mid seed 2 in 15,000 cycles), and it now runs for
75,000 cycles (see "Fill race tests"). ``iso_wide_cas_release_pools`` (mid 1) ran only
2 of its 12 compare-and-swaps with the pools full for half their time, where
it needs 6, because a freed shared miss entry now waits until a handed-back
instruction comes back through the CU. Each of its gathering contexts now runs
two wavefronts, and 11 of 12 do.

Drained flag
~~~~~~~~~~~~

``STATUS.DRAINED`` is set a few cycles after the response of the system-scope
release that drains the context, within the ten cycles after the response beat
that the specification allows: an APB read started in the cycle after that
response finds it clear, and the next read, at most ten cycles after the
response, finds it set. A ``MODE`` write sent as soon as the response is seen
is therefore refused, so ``hunt_mix`` polls the flag for up to 1,000 cycles
before each mode change.

Unexplained earlier failures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``random_device`` full 6 failed on the first design of the weighted grant
(the one that granted by part, merged with every other change of this
release). A load of cu10/ctx3/wave1 issued at cycle 913 returned 0x2AECA for
word 0x3_0000_7398, a value stored by cu12/ctx0/wave0 at cycle 685, and the
model, checking at the end of the run, allowed only 0x1653A and 0x4480A. An
earlier load of the same wavefront, issued at cycle 895, had returned the
same value and was accepted. The landed design passes seed 6, and seeds 7 to
12 pass on it too. Whether the design returned a value out of order or the
model drew a wrong store order was not found.

``random_device`` and ``random_system`` mid 100 returned a newer and then an
older store to two loads of one wavefront (cu3/ctx3/wave0, sent at cycles 1199
and 1200, word 0x3_0000_318C) on the design before lanes were handed back and
before the rule for partly covered load misses. They pass on the current design and stay in
``tests_hunt.txt``, but which of the two loads was served first, and from
where, was never found, so it is not known whether the cause was removed or
only its timing moved.

The order-wait minimum of the ``hunt_*`` tests is thin in
``hunt_config_churn_serial``: on small seed 105, which is not in a list, no
read or atomic was held at a slice behind an earlier one of its L1 and
context, and the test failed on that count alone. With its atomics waited for
one at a time the variant meets the case two to six times on seeds 100 to 107
otherwise.

Mutant m01
~~~~~~~~~~

Mutant m01 is shown equivalent by an sby proof (``dv/mutants/m01.sby``) that
takes the CU's wait-count contract as given at the ports of the sync request
unit: the coalescer and P4 offer no synchronization of a wavefront whose
previous one has been taken but has not completed in the sync engine, and
never offer one for the same wavefront together. The rest of the L1 is left
free in that proof. That the coalescer keeps to this, with one synchronization
per instruction and a store-release's last step only after its resume, is not
proved; the tests check it through the engine's assertion that it takes every
request after the first cycle after reset. The returned rows and this proof,
which takes about a minute and a half, lengthen the mutant step of
``.ci/run``, which has not been timed since.

Tracking walker
~~~~~~~~~~~~~~~

In ``tg_l1wr_track`` the walker's comparison of a read place with its
context's head is never false (proved at two contexts, never seen false at
sixteen), so the path that drops such a read is dead.

Reservations and system-scope atomics
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Read in ``tg_l2_decide`` alone, a system-scope atomic seems to leave the
workgroup- and device-scope reservations of its line in place, because
neither its removal of the line nor its merge sends the write snoop. The drop
is made in ``tg_atom`` instead. An atomic, and an ``SC`` that finds its
reservation, drop every reservation on their line when ``tg_atom`` accepts
them, and a system-scope atomic is accepted after its exclusive read and
before its exclusive write, while its line is held. Two assertions now cover
this: ``AtomWriteClearsLineReservations`` in ``tg_atom`` and
``L2AtqNoReservationUnderSystemWrite`` in ``tg_l2_atq``.

``fix_l2_sc_after_system_atomic`` checks the case at the ports. Context 3 on
CU 0 leaves a word dirty in the slice with an ``LR`` and ``SC`` at workgroup
or device scope, and takes a new ``LR`` on it. Another CU, or context 4 of
CU 0, then performs a system-scope ``ADD`` or ``SWAP`` on the word, and the
``SC`` that follows must fail while memory keeps the atomic's result. Each of
the four scope and operation pairs must be reached 4 times, with the ``LR``
answered before the atomic issued and the atomic answered before the ``SC``
issued. For the fault run, the drop in ``tg_atom`` was restricted by hand,
in a copy of the RTL, to atomics below system scope.

=========================================== ======================================================================
run                                         result
=========================================== ======================================================================
``fix_l2_sc_after_system_atomic`` small 1   passes, each pair reached 4 times
``fix_l2_sc_after_system_atomic`` mid 2     passes, each pair reached 4 times
the same, small 1, with the fault           fails: all 16 ``SC`` succeed over the atomic, and ``AtomWriteClearsLineReservations`` fails 16 times
=========================================== ======================================================================

A system-scope ``SC`` drops only its own wavefront's reservation when
``tg_atom`` accepts it, and the line's other reservations when ``tg_l2_atq``
reports that its exclusive pair has ended without ``sc_fail`` (or with an
error). ``AtomSystemScKeepsOtherReservations`` and
``AtomScWriteClearsLineReservations`` check both steps. In
``syslines_sc_fail_keeps`` (small 1 and 2, mid 1 and 2) wave 2 of context 3
takes a system-scope ``LR`` of a word and wave 1 a workgroup- or device-scope
``LR`` of it, memory answers wave 2's exclusive write of its ``SC`` with OKAY,
so that ``SC`` fails, and wave 1's ``SC`` must then succeed. Each run reaches
the case 6 times and passes, where the RTL before the change failed every
round at small 1 and 2 and full 1. The ``atom`` unit bench fails on ``AtomSystemScKeepsOtherReservations``
with the old drop put back by hand in a copy.

Regulator charges
~~~~~~~~~~~~~~~~~

A read miss whose dirty victim belongs to its own context still charges the
write-back at the port without waiting, and a miss granted while an earlier
miss fetches the same line is charged without a burst (both stated in the
specification). The regulator tests run one blocking reader per CU for each
unregulated context, because a context is promised only one miss entry and two
output places per CU and a regulated context may hold the rest.

Request crossbar
~~~~~~~~~~~~~~~~

With mixed multi-beat traffic and one context stalled, the other contexts'
request rate at unit level is 0.796 of the port limit (``tb_xbar``), against
0.832 with one-cycle allocation; a proposal built on a failed guess is still
dropped and costs a cycle. A change that kept a slice's stall input out of the
crossbar's choice of proposals, to remove the 189 ps failure from that input,
was taken out again: beside the slice places per context, whose stall rises
whenever a context reaches four places, the proposals it lost brought
``target_l2_bandwidth`` to 0.572 and made ``hunt_ctx16_one_cu_serial`` miss
its bound.

The wait-bound proof of the allocator (``tg_xbar_req wait``, see "Formal
proofs") fails. A mend was built and not kept: each context got its own
input pointer in ``tg_xbar_req_pick``, an input locked on one context's
message stayed a candidate for its other contexts, and a proposal whose
input was taking another output's message of several beats waited for it
instead of being dropped. The wait task then passed at depth 44 with a
bound of 36 cycles, and leaving out either rule made it fail at step 40.
But ``tb_xbar`` with context 5 stalled fell from 0.790 to 0.688 of the port
limit (saturating reads 0.784 to 0.778), and ``iso_quota_held_mixed`` (mid
1) put context 0 at 105.0% of its bandwidth of the first span, where it
passed at 97.4% to 103.3% before.

Partly covered load misses
~~~~~~~~~~~~~~~~~~~~~~~~~~

A load miss that finds part of its words dirty in its context's line of the
write cache writes that line through with the load's byte mask, so the line is
hidden from later lookups at once, and loads of the context and line already
in P2 or P3 drop their write-cache answer and go to the miss entries. Before,
the line stayed visible until its write-through started, and in
``random_device`` and ``random_system`` small 148 a later load of a wavefront
was answered from its own store while the earlier load's read went out behind
the write-through and came back with another CU's newer value. Both seeds now
pass, in ``tests_model.txt``, and ``coh_read_read_partial`` (small 1, mid 2)
builds the case on purpose. Entries of such misses start without install and
close the context's older entries of the line, so fewer fills install, and the
cost was not measured. The test's minimum of first loads newer than the own
store was lowered from 20 to 10 after a first run of 15,000 cycles reached 11,
and the run was made 30,000 cycles long; the final runs reach 31 (small) and
30 (mid).

System places
~~~~~~~~~~~~~

A context can have at most seventeen system-scope releases in flight on a CU
(its own system place and the sixteen shared ones), fewer while other contexts
use shared places. A release that finds none is handed back whole and is
issued again once a place is free, so a context with many wavefronts in
system-scope releases sees more retry beats. A slice walks
for one system-scope release of a context at a time. The park rows are gone
with the release hand-back.

Throughput of the virtual-time grant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The full suite on the virtual-time grant (``.ci/run`` at 80789eb) failed
three tests that pass with the grant by part, each on a count rather than a
check of the model. In ``sync_wave_release_stream`` (mid 1) context 3 runs
alone on cu0 and its streaming wavefronts issue 0.105 instructions per cycle
without releases, against 0.341 with the grant by part on the same RTL
otherwise, so only 16 releases fit the test's phase where 20 are needed.
``coh_read_read_partial`` (small 1) reached its first count 7 times where it
needs 10, and ``review_dr4_probes_under_hits`` (mid 1) had no release whose
probe met a hit in half its cycles, where 12 are needed. All three are listed
as known. The share tests saturate every context, so they do not show this.
We suspect the window: a context may take a shared entry only while its
time is less than two weight-1 lines ahead of the floor, every reservation
is charged, also one that a hit gives back, and the floor of a lone context
is its own time seen through about three cycles of registers, so a lone
context can have only about two reservations charged in that lag. A trial
that judged a context alone in the floor's set against nobody, and returned
the charge of a reservation given back after a hit, brought the context of
``sync_wave_release_stream`` back to 0.360 instructions per cycle (0.847 of
that with a release in flight, where the test wants 0.9), and
``coh_read_read_partial`` (small 1) and ``review_dr4_probes_under_hits``
(mid 1) passed again, but ``iso_wide_cas_release_pools`` (mid 1) then had
only 4 of its compare-and-swaps run with the pools full, where it needs 6.
The trial is not in the RTL, and its share figures at full size were not
measured.

The window was the cause (see the system-place tests above). Since ff0ebf1
the grant treats the only context in the floor's set as never ahead, without
the refund of the trial. Context 3 of ``sync_wave_release_stream`` (mid 1)
then issues 0.346 instructions per cycle alone, 27 releases fit its phase,
and with a release in flight its other wavefronts reach 0.839 of that rate,
so the row stays known on its second message. ``coh_read_read_partial``
(small 1), ``review_dr4_probes_under_hits`` (mid 1, 12 releases of the 12
needed) and ``iso_wide_cas_release_pools`` (mid 1) passed on that grant.
With the system-scope store lines of 577eb50, run by hand on the same seeds,
``sync_wave_release_stream`` issues 0.347 alone and 0.302 with a release in
flight (0.863), ``coh_read_read_partial`` (small 1) passes, and
``review_dr4_probes_under_hits`` (mid 1) finds 10 of the 12 releases it
needs, with 695 hits transferred inside the writer's releases, so it stays
known. In
``l1_ready_other_handback`` (small 1) context 3 now has 39 retry beats in
the 400-cycle watch where the test needs 40, with context 12's ready bit high
throughout. The share figures at full size were not measured on this grant.

Release stream of one wavefront
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With releases handed back to the CU and the grant by part,
``sync_wave_release_stream`` (mid 1) passed: the other wavefronts of the
releasing context issued at 0.946 of their rate without releases, where the
test allows 10% less (0.884 before the hand-back). With the virtual-time grant
it fails again, see "Throughput of the virtual-time grant".

Earlier measurements, on the design before these changes:

A release of one wavefront still slows the other wavefronts of its context: in
``sync_wave_release_stream`` (mid, then known) the seven other wavefronts of
context 3 issue at 0.884 of their rate without releases (mid seed 1) now that
lanes are handed back to the CU, where the test allows 10% less. With the
earlier holding queue they issued at 0.835 (0.313 against 0.382 and 0.368
instructions per cycle), and the measurements that follow were made on that
design. Their rate is set by the coalescer, which sends about one line per
cycle, so every cycle it loses shows. Measured on mid seed 1, over the 3,366
cycles with a release of wave 0 in flight against the other 17,091 cycles of
the run, the context's ready bit was low in 0.686 of the cycles against 0.633.
A store held for an older unsent read of its line was at the head of the
holding queue in 0.114 of the cycles against 0.033, and after it had gone
back, the younger instructions queued behind it kept the ready bit low in
another 0.114 against 0.109. In the cycles with such a store held, the unsent
read was in a miss entry waiting for the context's write-throughs in 0.049 of
all cycles against none, in the pipeline in 0.033 against 0.026, and elsewhere
(still in the coalescer, or behind another head of the send list) in 0.031
against 0.007. The pipeline did not take the coalescer's output register in
0.079 of the cycles against 0.012, 0.019 against 0.005 of them with a P4 beat
waiting for the response former, and where the skid in front of P1 filled, a
write-through's reserved read-port slot in the write cache or a fill install
or drop had taken P1. No cycle had the ready bit low for want of a park row, a
system place or a miss entry. Letting reads leave ahead of the write-throughs
of other lines of their context (an atomic, a read whose load asked for its
line to be written through and a read of a line hidden by a write-through
still wait), counting a read as sent only once it is in the output queue, and
giving the write cache's read port to a write-through whenever the lookup
misses, took the ratio to 0.929 on mid seed 1 (0.939, 0.875, 0.854 and 0.889
on small seeds 1 to 4) and passed ``tb_l1``, the litmus and coherence tests
and the per-wavefront synchronization tests, but ``iso_unsent_store`` then
held its stores behind an unsent read for 55 cycles at most, where it needs
200, so the change was taken back. Holding only the store's own wavefront
(with the context's fences and releases) reached 0.850 but let a wavefront's
load return an older value than its own earlier store in ``tb_l1``, for a
reason not found.

System-scope store lines
~~~~~~~~~~~~~~~~~~~~~~~~

The tests in ``dv/tests/tests_syslines.txt`` check the lines of released
system-scope store-releases, the release counters of such a store, and the
reservations that a system-scope ``SC`` leaves when it fails at memory. Each
counts the case it is after and fails when the case did not happen.

``syslines_other_context`` times device-scope acquire loads of context 12
(wave 8 of CU 0) on eight lines already in the L2, first with the CU otherwise
idle, then 40 cycles after context 3 has issued two 32-line system-scope
store-releases again with ``released``. Reads take 20 cycles and every write
is answered 600 cycles after its last W beat, so context 3's 64 lines all
wait at memory while context 12 loads. The busy loads may take at most three
times the longest idle one, and context 12's ready bit must stay high. At
least 33 of context 3's lines must still lack their beat when the loads
start.

``syslines_line_ack`` has wave 1 of context 6 store word 0 of lines L and M
at system scope with ``rel``. Between 6 and 48 cycles after its issue with
``released``, wave 2 stores word 1 of L and releases at device scope while
wave 1's write of L is still at memory (writes are answered 300 cycles after
their last W beat). In every other round memory answers wave 1's write of L
with DECERR, and the second half of the 18 rounds runs in ``MODE`` 1. The
beat of each lane must come after the B of its own line's write, which the
AXI model records, and lane 0 must be in ``lane_err`` exactly when L's B was
DECERR.

``syslines_rel_lat`` clears the counters of context 5 and sends a 32-lane
system-scope store-release over 4, 8, 12 or 16 lines from wave 2, in 64
rounds with write latencies from 20 to 160 cycles. The CU drops
``cu_rsp_ready_i`` for 30 cycles with a chance of 4% in each cycle, so beats
of answered lines queue up. Twenty cycles after the last beat,
``REL_LAT_MAX`` and ``REL_LAT_TOTAL`` must both equal the transfer cycle of
the last beat minus that of the first issue, and ``RELEASES`` must read 1.
``RELEASES`` is also polled while the store runs and must read 0 in every read
that ends before the last beat. In at least 16 rounds an answered line must
still wait for its beat when memory answers the store's last line.

``syslines_sc_fail_keeps`` has wave 2 of context 3 take a system-scope ``LR``
of x and wave 1 an ``LR`` of x at workgroup or device scope. Memory answers
the exclusive write of wave 2's system-scope ``SC`` with OKAY, so that ``SC``
fails and writes nothing. Wave 1's ``SC`` must then succeed, and x must hold
its value after a system release. Every one of the 6 rounds must see the
OKAY answer.

On the RTL without the mends the tests fail as follows.

==================================== ============================================================================================================
run                                  result
==================================== ============================================================================================================
``syslines_other_context`` small 1   fails: idle loads take 35 cycles at most, the first busy load 5,057, and the ready bit is low in 5,036 of 5,310 cycles
``syslines_other_context`` small 2   fails: the same, with 5,052 cycles and 5,028 of 5,305
``syslines_line_ack`` small 1 and 2  fails: the beat of L comes 251 to 293 cycles before L's B in all 18 rounds, and lane 0 has no ``lane_err`` in all 9 DECERR rounds
``syslines_rel_lat`` small 1         passes
``syslines_rel_lat`` small 2 and 3   fails: both counters are one cycle short in 2 and 4 of the 64 rounds, each time with a 16-line store
``syslines_sc_fail_keeps`` small 1   fails: wave 1's ``SC`` fails in 6 of 6 rounds, at both scopes
``syslines_other_context`` full 1    fails: idle loads take 35 cycles at most, the first busy load 1,315, and the ready bit is low in 1,277 of 1,568 cycles
``syslines_line_ack`` full 1         fails: the beat of L comes 252 to 296 cycles before L's B in all 18 rounds, and lane 0 has no ``lane_err`` in all 9 DECERR rounds
``syslines_rel_lat`` full 1          fails: both counters are 1 to 39 cycles short in 25 of the 64 rounds, and in one round ``RELEASES`` reads 1 before the last beat
``syslines_sc_fail_keeps`` full 1    fails: wave 1's ``SC`` fails in 6 of 6 rounds
==================================== ============================================================================================================

With one system line place per context, acknowledgments matched by the write's
id and the release event on the last beat, every row passes. At small size
they were run on the designers' branches and on the merged tree, and at full
size on the merged tree (d86f687).

==================================== ============================================================================================================
run                                  result
==================================== ============================================================================================================
``syslines_other_context`` small 1   passes: busy loads take 35 cycles, as idle ones do, and the ready bit is never low (0 of 288 cycles)
``syslines_other_context`` full 1    passes, with all 64 of context 3's lines waiting when the loads begin
``syslines_line_ack`` full 1         passes, with all 9 DECERR answers seen
``syslines_rel_lat`` full 1          passes, with answered beats queued in all 64 rounds
``syslines_sc_fail_keeps`` full 1    passes, the reservation kept in 6 of 6 rounds
==================================== ============================================================================================================

Read shares with dirty victims
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the readers' misses evict the writers' dirty lines, the writers' shares
of the written bytes do not follow their weights. We measured it at seed 1 on
the RTL of f3c8af5 with a scratch probe in ``tg_l2``, which is not kept in the
tree. Per slice and writer it counted the write-backs of the writer's lines by
the operation that forced them, the writer's stores by their victim, the
write scheduler's grants, and the cycles in which the scheduler had a waiting
context. Every count below is over the span, cycles 1,140 to 41,140.

At f3c8af5 ``target_bandwidth_share_evict_gather`` never reached the case. Its
evict layout gave the readers ``WAY_MASK`` 0x00FF, because the branch that
sets up the readers of the write layout also ran for the evict layout,
although the test's description says the readers keep every way. The
readers of every evict layout now keep the reset ``WAY_MASK``. In
``make build/tb/results/target_bandwidth_share_evict_gather.mid.1.result``
(2.8% off, passes) about 5,000 read misses per slice took their victims in
ways 0 to 7 and none in ways 8 to 15, and every write-back of a writer's line
was forced by that writer's own store. The full-size row (``.full.1``, 2.7%
off, passes) gives the same: none of the read misses of the eight slices
evicted a writer's line, and writers 8 to 15 wrote back 840, 1,675, 2,493,
3,306, 844, 1,677, 2,458 and 3,239 lines, all evicted by their own stores.
The test's count of readers' dirty victims (125 of 5,000 lines per window at
mid size, 575 of 19,986 at full size) is made up of writers' own stores that
reach a slice in another order than their CU ports accepted them, so it was
not a lower bound, and the test's floor of 1% was met without the case. The
count now takes a write-back only when the writer has no other line of the
slice and set left unwritten.

With the readers left at the reset ``WAY_MASK`` (a scratch change to the
test) the mid-size run is 56.1% off at worst. The readers stay within 9.2%
(weight-1 reader 4 at up to 109.2%), and the writers are far off. The
write-backs of each writer's lines over the span were:

====== ====== ==================== ===================== =================================================
writer weight forced by own stores forced by read misses share of the written bytes, mean and worst window
====== ====== ==================== ===================== =================================================
8      1      61                   210                   133.0%, 142.0%
9      2      140                  308                   107.7%, 111.3%
10     3      283                  302                   93.9%, 92.7%
11     4      462                  305                   93.4%, 91.6%
12     1      54                   233                   143.9%, 156.1%
13     2      151                  295                   106.3%, 109.5%
14     3      280                  316                   94.6%, 92.2%
15     4      424                  302                   89.0%, 87.3%
====== ====== ==================== ===================== =================================================

The read misses pick their victims by pseudo-LRU over all sixteen ways, so
they evict about as many lines of every writer (210 to 316), whatever its
weight. The writer's next store to that set then finds the reader's clean
line as its victim and goes on without the write scheduler, since it needs no
write-back entry. Such stores were 194 to 317 per writer, about as many as the
forced write-backs, so a weight-1 writer dirties lines as fast as the readers
empty its way. The charges of the forced write-backs raise its virtual time
but hold back only its stores over its own dirty lines (54 and 61 for
writers 8 and 12). In the two slices the write scheduler had a waiting
context in 96.9% and 96.0% of the cycles, all twelve general write-back
entries were in use in 42.7% and 45.4%, and reads waited in their park
places for an entry 1,599 and 1,571 times. The same scratch test at full
size is 40.0% off, with the readers within 7.9% and the writers between
weight-1 writer 12 at up to 140.0% and weight-4 writer 15 down to 89.3%. Its
read misses evicted 8,522 dirty lines of writers over the eight slices, 802
to 1,198 per writer, against 230 to 1,888 evicted by the writers' own stores.

The queue probe (``+queue_probe``) on the same run puts the readers' standing
queue at their L1 miss entries, which refuse them in 83% to 98% of the
CU-cycles, and the writers' in the L1 output queue (10 to 15 flits each,
shared places all taken in 98.0% of the CU-cycles) and at the slices. The
crossbar refuses the writers in 95% to 99% of the cycles, their slice input
places are at the limit in 60.2% (writer 8) down to 13.7% (writer 15) of the
slice-cycles, and they wait for a write-back grant in 57.5% to 72.3%. The
slices' write-back entries are never all sixteen busy, and all transaction
entries of a slice are busy in 14.7% of the cycles. Writers 8 and 9 hold 54.7
and 51.4 crossbar flits on average against 8.7 to 15.6 for the others, which
we have not explained.

We tried the rule that a store which makes a line newly dirty for its context
without taking an entry waits for the write scheduler whenever another
context waits there, and is granted like a store whose victim needs an entry.
On the same scratch test it was 75.8% off, with writers 8 and 12 at up to
175.8% and 166.9% and writer 15 down to 74.2%. The writers waited at the
scheduler in only 47% to 76% of the slice-cycles, and a writer that is far
ahead in virtual time is granted whenever it waits alone, which moves the
scheduler's time up to its own and pulls the others up to one quantum behind
when they come back. Writers 8 to 15 were granted 232, 370, 475, 579, 224,
328, 462 and 532 times, not in the ratio of their weights. Letting every
context keep its virtual time while it is not eligible (the scheduler's
waiting input held high) gave 65.3% alone and 59.2% with the rule. In
``wbwait_gather`` (mid 1) the rule took the readers from 31.1% to 18.6% off
but the weight-1 writer 12 from 142.6% to 197.2% of its share of the written
bytes and the weight-4 writer 11 from 83.7% to 69.4%, so it was not kept.

A victim choice that takes a clean way before a dirty one (free ways first,
then the pseudo-LRU walk over the clean ways, then over all eligible ways)
comes closer. On the scratch test the read misses evicted 21 and 17 dirty
lines per slice instead of 1,119 and 1,152, and the run was 8.0% off, with
the readers within 2.8% and writers 8 and 12 at up to 108.0% and 107.0%, in 8
of the 21 windows over 5%. In ``wbwait_gather`` (mid 1), where the readers
may use only the writers' ways, it gave 15.9% off for the readers but writer
12 at 163.0% of its written share. It was not kept either.

With the readers of the evict layouts at the reset ``WAY_MASK``, walk steps
waiting at the write scheduler and the schedulers' charges registered, the
lists' rows at 504ec70 give: ``target_bandwidth_share_evict`` 42.7% off at
full size and 24.4% at mid size, ``target_bandwidth_share_evict_gather``
33.6% and 47.8%, and ``target_bandwidth_share_evict_written`` 31.8% for the
writers and 6.4% for the readers at full size, 39.4% and 9.4% at mid size.
In every case the worst contexts are the weight-1 writers 8 and 12, above
their shares of the written bytes. In the gather layouts the readers' misses
force out about one line in eleven that they read (1,651 to 1,672 of about
18,600 per window at full size), counted as write-backs of a writer's line
after which that writer has no other line of the slice and set left
unwritten.

