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
duplication for all of them.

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

The span of ``tg_wfq`` is only bounded. PDR ran for 10 minutes at 9 bits and
for 20 minutes at 8 bits without an answer, probably because the span holds
only together with the pick's minimum and the two grants in flight. Every comparison and update in
the unit works on differences, so its behaviour does not depend on where
the times start, and the times already wrap below zero in the first cycles
(a context pulled up to one quantum behind a time of zero). A bounded run
from reset therefore covers the wrapped cases. ``tb_wfq`` checks the same
assertions at full size over 1.5 million cycles and 24 wraps of the 25-bit
times.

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
the span. Note that the CU model offers a context whose ready bit is low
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
about 9.5 bytes per cycle. That layout is outside the target and is only
characterized.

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
   * - ``target_characterize_share_one_weight_per_cu``
     - full
     - Sixteen readers in the one-weight layout.
     - In every window every context receives at least 95% of the smaller
       of its weighted share and its part of its CUs' ceiling. The ceiling
       is the CU's usable entries times 128 bytes over the mean round trip
       of the context's loads issued in that window, and the context's part
       is its four CUs over the four contexts of a CU. The test prints each
       share beside the ceiling.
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

Share measurements
~~~~~~~~~~~~~~~~~~

The share tests have not yet been run at full size on the design with the
weighted L1 grant and the charged reserved grants. The figures below come
from a mid build (4 CUs, 2 slices, one port) with the tests' size check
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
``target_characterize_share_one_weight_per_cu``  passes       every context at least 103.2% of its floor, 5.2 lines per context at 304 to 352 cycles, weight-1 contexts up to 247.6% of their share and weight-4 ones from 61.2%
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

A unit's ports face flops of the same clock tree in the block around it. Setup
and hold are budgeted differently, because setup must hold against the latest
tree insertion at the slow corner and hold against the receiver's own clock at
each corner:

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - bound
     - value
     - reference
   * - input maximum
     - 781 ps
     - virtual clock ``clk_io``, 550 ps source latency
   * - output maximum
     - 781 ps
     - virtual clock ``clk_io``, 550 ps source latency
   * - input minimum
     - -80 ps
     - clock at one of the unit's flops
   * - output minimum
     - -130 ps
     - clock at one of the unit's flops

The 550 ps is the insertion delay that clock tree synthesis gave ``tg_mem``.
Before the tree is built ``clk`` carries the same delay as an ideal latency, so
post-synthesis setup figures are not affected. The minimum delays use
``-reference_pin`` on the clock pin of a flop of the unit (the first by name),
so STA times each corner's hold at that corner's own insertion delay. They
allow one tree skew of 100 ps between that flop and the far end, on top of a
sender's clock-to-output of 20 ps and a receiver's hold of 30 ps. For example,
the reference flop of ``tg_l1wr_track`` gets its clock 100 ps after the source
edge at the fast corner, so an output of that unit must not change before
230 ps. An earlier form timed the minimum delays against ``clk_io`` too, and
the outputs of ``tg_mem`` could not meet hold by 103 ps, because its tree is
faster at the fast corner than the 550 ps it takes at the slow one.

Two side effects should be known. A path straight from an input to an output
(``marker_req_i`` to ``marker_placed_o`` in ``tg_l1wr_track``) counts the skew
twice, so it gets more hold buffers than it needs. And before the clock tree,
OpenSTA leaves the ideal latency out of the reference for inputs (not for
outputs), so the hold slack the flow prints for floorplan and placement is
about 550 ps too low and means nothing. Hold is only repaired once the clock is
propagated.

Results
~~~~~~~

``tg_l1wr_track`` (7,495 cells and one ``fakeregfile_128x64`` after synthesis,
1,256 µm² of cells) was routed with ``make pnr PNR_UNIT=tg_l1wr_track
NUM_CORES=4`` at c322204, with no hold margin, beside eight other jobs on an
eight-core machine. The corner figures of global routing come from
``syn/corners.tcl`` run on the stage's database with global-route parasitics,
and those of the final layout from the flow's extraction.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 13 26

   * - stage
     - setup, WC
     - hold, BC
     - hold, WC
     - setup, BC
     - other
   * - clock tree, after hold repair
     - +105.4 ps
     - +0.03 ps, worst of both corners
     -
     -
     - clock skew 26 ps for setup, 33 ps for hold
   * - global routing, after repair
     - +67.8 ps
     - +0.1 ps
     - +83.2 ps
     - +634.7 ps
     - 47.1% utilization
   * - final layout, extracted
     - +103.2 ps
     - -13.0 ps, 103 endpoints, -382.7 ps in all
     - +78.5 ps
     - +659.9 ps
     - 1,477.0 µm² of cells at 47.1%, 0 DRC, 0 antenna violations

The run took 92.0 minutes: synthesis 1.0, floorplan and macro placement 3.5,
placement 5.8, clock tree 2.9, global routing 7.0, detailed routing 70.0 and
filling and the final report 1.8. Detailed routing needed five passes (2,981,
451, 336, 14 and 0 violations) and a peak of 4.1 GB, and every other stage
stayed under 0.7 GB.

The layout fails hold at the fast corner by 13 ps. The worst endpoints are the
write address and data pins of the register file, fed from the push inputs,
and most of the rest are ports (50 of them ``count_o``). Each was repaired to
zero or better on estimated wires and lost up to 13 ps once the routed wires
were extracted. ``syn/config.mk`` now repairs hold with 25 ps to spare
(``HOLD_SLACK_MARGIN``). A second run with that margin, resumed from
placement, inserted 487 hold buffers after the clock tree (+16.5% of cell
area) and left global routing at +3.7 ps of setup at the slow corner and
+25.9 ps of hold, 1,545.7 µm² of cells at 49.3%. Its detailed routing was
killed by the kernel when the machine ran out of memory, 35 minutes in and
at 4.1 GB, so ``make pnr`` has no passing run yet.

The worst setup path runs from ``marker_req_i`` through the eight hold buffers
that repair placed on that input and its first gate, into the write mask of
the register file. The tree of ``tg_l1wr_track`` is small. Its sinks get the
clock about 140 to 175 ps after the source edge at the slow corner and about 100 ps
at the fast corner, far from the 550 ps of ``tg_mem``, so the input and output
setup checks here are stricter than in the block.

``make pnr-reset-l1wr-track`` simulates the routed netlist in Icarus with the
platform's cell models and the macro models of ``syn/asap7_macros.sv``. Every
flop starts unknown, the inputs are held at zero, reset is asserted for four
cycles, and the bench fails if any output other than ``pend_idx_o`` is unknown
in the eight cycles after it, or if ``pend_valid_o`` is set. The netlist of
the run above passes, and the same bench without a reset fails. The
top-level test on a synthesized netlist has not been run.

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
and another CU acquires the flag and must read the store.
``review_wr5_mode_after_release`` holds each reissue for 30 to 80 cycles and
writes ``MODE`` from the store-release's transfer until a write is accepted.
In ``reset_reissue_pending`` the CUs hold reissues for 50 to 300
cycles, and after each reset every CU offers a store-release on the
wavefront that had a reissue pending, which must transfer in the first cycle
its ready bit is up and complete. The store-release runs another context on
that wavefront, because the reset dropped the old context's stores, which a
system-scope release of the old context would otherwise have to write back.
