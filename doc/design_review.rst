Design review
=============

Before any RTL was written, the architecture was checked against the
requirements alone. Concrete cases were worked through it step by step:
operations that meet on the same line or queue, full queues, errors and
resets in the middle of an operation. Only faults that could be shown with a
failing case were recorded, and the budgets of the plan were recomputed.
The first pass produced DR-1 to DR-10. After those were fixed, the corrected
architecture was checked the same way, which produced SR-1 to SR-6. The
protocol models in ``dv/model`` added M-1 to M-5 while they were written.
After two fairness designs left every context with about a sixteenth of the
read bandwidth whatever its weight, slice admission was changed to keep each
context's messages in its own places, with one share-setting point per
slice, and a review of that change produced FR-1 to FR-6. When the share
tests then showed the L1 miss entries setting the shares, the L1 was given a
weighted grant of its shared entries and hands release stores and atomics
back to the CU for their release step, and the review of those changes
produced WR-1 to WR-5.
Every fix below is part of the architecture and, where it is visible at the
ports, of the interface specification. Where a fix is not built yet, the last
column says so, and the README lists it as a known issue.

.. list-table::
   :header-rows: 1
   :widths: 14 38 12 28 8

   * - name
     - failing case
     - severity
     - fix
     - test or run
   * - DR-1 system release misses write-backs it did not start
     - Context c's dirty line X has been evicted and its AXI write is still
       queued. c's system release walks the sets, finds no line of c left in
       X's set and acknowledges, so the flag reaches memory before X and the
       host reads the old X.
     - data corruption
     - Write-back entries record the dirty owner. The walk snapshots the
       entries holding c's data (or data of several contexts) and
       acknowledges only when those and its own write-backs have their write
       responses, with their errors folded into the release status. Range
       flush does the same.
     - ``review_dr1_writeback_before_walk``, which holds at the port the
       AXI write of a victim of the context (odd rounds) or of a host
       invalidation's write-back (even rounds), needs 3 system releases of
       each kind sent while that write was held, and fails a release that
       responds before the write's response. ``tb_l2`` system-release phase
       (unit). The model checks memory at the response of every system
       release of every test, ``random_system`` included. The range flush
       half is checked only by the memory contents after ``apb_range`` and
       ``range_traffic``, which do not count a write-back queued when the
       flush started.
   * - DR-2 writer's CU keeps a stale read-cache copy
     - Context a on CU0 writes X through, which invalidates X in CU0. Context
       b on CU0 then misses on X, and its read overtakes a's write on b's own
       queue and installs the old X. The slice never probes the writer's CU,
       so a's next load hits the old X.
     - data corruption
     - A write-status table lists the lines with an unacknowledged write from
       the CU, and a miss entry allocated for such a line never installs its
       fill.
     - ``review_dr2_read_overtakes_write``, ``review_dr2_write_through``, ``review_dr2_atomic``, each
       needing 8 of its 16 rounds in which a read of the other context on
       CU0 was in flight while X was written through
   * - DR-3 system atomic applied several times
     - A memory without an exclusive monitor answers the exclusive read with
       OKAY and performs the exclusive write as a normal write. Retrying on
       OKAY added the operand again on every attempt.
     - data corruption
     - The exclusive write is sent only after an EXOKAY read. An OKAY read
       ends the atomic in error with nothing written. Only an EXOKAY read
       followed by an OKAY write is retried, SLVERR and DECERR never are,
       and a retry limit of 0 means a single attempt. The AXI memory model
       gets a mode without a monitor.

       Built in ``tg_l2_excl``: the exclusive write is issued only after
       every beat of the exclusive read came back EXOKAY, an OKAY read ends
       in ``EXCL_NOMON`` with nothing written, and an OKAY write goes back
       to the read at most ``EXCL_RETRY.LIMIT`` times before
       ``EXCL_FAIL``. The AXI memory model can turn its monitor off, fail
       exclusive writes, answer exclusive reads and writes with SLVERR or
       DECERR, and break a pair by a host write.
     - ``tb_atom`` system reservations and ``tb_l2`` pairs against a
       failing monitor (unit); ``atomic_system_dirty``,
       ``atomic_system_errors`` (no monitor, retry within and past the
       limit, limit 0, read and write errors, host write between read and
       write), ``atomic_contended_system``; the verification tests
       ``sysatomic_*``; ``atomlanes_system`` (an instruction of 9 to 32 lanes
       on one line is one exclusive pair, retried as a whole)
   * - DR-4 probes starve behind load hits
     - A context that hits the read cache every cycle keeps the only tag port
       busy, so no probe is applied and a slice's four queue places at that
       CU stay full. Another context's write is never acknowledged and its
       release hangs for as long as the loads go on.
     - hang, isolation, release target
     - Probes look up a second copy of the L1 tags in register files and are
       applied one per cycle, so the queue drains within 32 cycles.
     - ``review_dr4_probes_under_hits``, which needs every one of its 12
       releases to see the other context's loads transfer in at least half
       of its cycles
   * - DR-5 shared L1 pools and zero settings hang other contexts
     - Context A with a quota of 0 fills all 32 of CU0's miss entries with
       divergent loads that can never complete. Context C's acquire on CU0
       needs an entry and the shared pipeline stalls. A's write-cache lines
       and the slice's reserved entries held behind A's regulator do the
       same.
     - hang, isolation
     - Each context gets a reservation and a cap of L1 miss entries,
       write-cache lines and output places, and the CU port gets a ready bit
       per context. Quota, weight and regulator rate of 0 are refused.
       Regulators gate entry allocation, so an allocated entry never waits
       on one, and victim and probe-class write-backs are not held.
     - ``apb_errors`` (quota, weight and rate of 0 refused);
       ``iso_divergent_hold`` (a context out of its own miss entries gets
       its lanes handed back while another context on the CU keeps its
       bound); ``iso_writethrough_pass`` (write-throughs of another context
       pass one that is held at the crossbar); ``slicein_side_full_slow``
       (a regulated context's requests waiting in its own places hold no
       other context)
   * - DR-6 a release waits on writes issued after it
     - In write-through and streaming modes a release waited for all
       outstanding acknowledgments while other wavefronts kept storing, and
       in release-tracked mode a fifth release marker wrapped onto the
       counter of the first.
     - hang, synchronization bound
     - Every mode counts acknowledgments in epochs, one open and up to three
       closed. A release that finds no free counter waits in its slot until
       the oldest closed epoch drains, so counters never wrap or merge.
     - ``review_dr6_release_under_stores`` (15 releases with stores of
       other wavefronts transferring while they waited),
       ``review_dr6_fifth_release`` (18 releases transferred while four more
       of the context were in flight on the CU, mid seed 2)
   * - DR-7 same-line waits couple contexts
     - Contexts a and c wrote disjoint bytes of X. c's 2,000-line walk writes
       X back, and a's release write-through of X waited 200 cycles or more
       for c's AXI write response. a's write also waited behind any fill of
       X.
     - release target, isolation
     - Writes merge at once while a fill or write-back of their line is in
       flight and send their probes immediately. Walk write-backs leave the
       line valid and clean, and reads of an evicted line reinstall it from
       the write-back buffer when they can. Waits remain only for atomics,
       partial-line reads, invalidations behind fills and second write-backs
       of a line.
     - ``review_dr7_write_during_fill`` and
       ``review_dr7_write_during_writeback``, each needing 6 writes that
       transferred while the AXI read or write of their line was in flight
   * - DR-8 fairness decided by an unweighted lottery
     - Memory latency, not AXI bandwidth, limits throughput, so the
       bottleneck is the allocation of general entries. Whichever miss was
       in the pipeline when an entry freed took it, and a weight-1 context's
       share varied by about 5% per 20,000-cycle window.
     - fairness target
     - A miss that finds no entry waits at the head of its context's slice
       queue, and freed entries are granted by byte-counted deficit
       round-robin with quanta in proportion to the weights.
     - ``target_bandwidth_share_mixed``, ``target_bandwidth_share_all``, ``target_bandwidth_share_write``; a miss that finds no entry waits in its context's park place and freed entries are granted by weighted fair queueing by virtual time (``tg_wfq``, FR-1), and the L1 grants its shared miss entries by weight (WR-3)
   * - DR-9 only 192 misses in flight
     - Eight of the 32 entries per slice were reserved, which left 192 misses
       in flight against the required 256, and 48 per port against 64 AXI
       IDs.
     - capacity requirement
     - Each slice has 32 general entries for misses and atomics and 8
       reserved ones on top. A miss whose set has every way locked takes
       none of them.
     - ``tb_tg_mem`` (unit, 64 reads and 64 writes outstanding);
       ``review_dr9_misses_in_flight``, in which every context on every CU
       misses on 32 lines of its own against 400-cycle memory. It needs 5
       cycles with every read ID of every port in use, which the 24 general
       entries per slice of the plan could not reach. A miss may wait for a
       way of its set and a set holds at most 16 fetches, so the lines are
       spread to give every L2 set of every slice eight of them.
       ``review_dr9_misses_set_conflicts`` keeps the earlier pattern, in
       which every line falls into four sets per slice, and counts the
       cycles in which a set had 16 fetches at memory. It reached at most 63
       of the 64 read IDs at mid (seed 1) while a miss to a locked set took
       a general entry and waited in it, 10.4 of the 32 per slice on
       average. Such a miss now waits at the slice input or in its park
       place without an entry, and the test passes at mid (every read ID in
       use in 147 cycles). It has not been run at full size since, and the
       spread test passed at both sizes.
   * - DR-10 write-cache read-merge-write on a false premise
     - The write cache was planned with a read-merge-write because its
       register files were thought to lack a write mask. They have a bit
       mask, and the extra read would need twice the read port's capacity
       for back-to-back stores.
     - throughput, area
     - Stores merge through the register files' bit write mask in one write.
     - ``review_dr10_back_to_back_stores``, which needs 24 pairs of stores
       to the line transferred in consecutive cycles
   * - SR-1 walk misses victim write-backs started during the walk
     - While c's system release walks, another context's miss evicts a line
       dirty for c. Its write-back enters the buffer after the walk's
       snapshot, so the release acknowledges before that write reaches
       memory and the host reads the old data.
     - data corruption
     - When the walk ends, the slice snapshots the write-back buffer again
       for data of c or of several contexts and waits for those write
       responses too.
     - ``tb_l2`` system-release phase (unit, victims evicted during the walk); ``review_sr1_victim_during_walk``, which fails on a copy of the slice whose walk waits for no write-back entry allocated during it
   * - SR-2 store-release did not drain earlier loads
     - A wavefront's load of X misses, and the wavefront then does a
       store-release of F. Another CU acquires F, writes X and the new X
       reaches the L2 before the old load is served, so the load returns a
       value written after the release was observed.
     - data corruption (ordering)
     - A store-release, and an atomic or ``SC`` with release, waits in every
       mode until the loads of its context that came before it have
       returned, and only then performs its write.
     - ``review_sr2_release_waits_loads``, which needs 6 releases that
       transferred before the earlier load returned
   * - SR-3 second write acknowledged while the first write's probes were pending
     - CU0's write to X sends a probe to CU2 and clears CU2's sharer bit, but
       CU2's queue is full. CU1 then writes X, finds no sharer to probe and
       is acknowledged at once. CU1 releases, CU2 acquires and still hits its
       old copy of X.
     - data corruption
     - A write or atomic to a line with probes outstanding, back-invalidations
       included, is acknowledged only after those probes have been accepted
       as well.
     - ``review_sr3_second_write_probes_pending``. The probe queue is not
       seen at the ports, so the test requires 4 second writes that
       transferred while releases of the crowding CUs were in flight (8 in
       the suite run)
   * - SR-4 drained flag ignored other L1s' dirty lines
     - Context c runs on CU0 and CU3. A system release on CU0 completes with
       nothing else in flight and sets the drained flag, while CU3 still
       holds a dirty line of c. Software switches c to streaming, and the old
       line is later written through over newer streaming stores.
     - data corruption
     - The drained flag is set only when, besides the system release, every
       L1 reports that it holds no write-cache line and no unacknowledged
       write of the context.
     - ``apb_mode_drained``
   * - SR-5 one divergent load blocks another context's synchronization
     - Context A's divergent load is accepted on CU0 and holds the coalescer
       while it waits for A's own miss entries, which its regulator keeps
       busy. Context B's fence on CU0 cannot enter, so B's release, and every
       agent waiting for it, is held by A's regulator.
     - hang, isolation, synchronization bound
     - An instruction waiting for its own context's L1 resources waits apart
       from the shared coalescer. Other contexts' instructions, fences and
       annotated accesses included, enter and proceed as if it were absent.
       Built as a hand-back of the context's lanes to the CU, whose ready
       bit for the context stays low until the resource is back. Miss entries
       and write-cache lines are taken as a line request leaves the grouping
       stage, so nothing waits for them further down the pipeline.
     - ``iso_divergent_hold``, ``iso_probe_bound``
   * - SR-6 write-only context escaped its regulator
     - A context that only writes never misses, so its token bucket is never
       asked. Its dirty lines leave as victim write-backs, which are not
       regulated, and it gets as much write bandwidth as it likes whatever
       its rate.
     - isolation, fairness target
     - Victim write-backs are charged to the dirty owner's bucket without
       waiting, so the level can go negative. The owner's new misses and
       allocating writes are held until the debt is repaid. Walk
       write-backs and system-scope writes wait for the level and pay when
       they start, and the port does not charge them a second time.
     - ``tb_tg_mem_reg`` and ``tb_tg_mem`` (unit, unpaid write bursts charged to the owner, paid ones not again); ``regulator_rate_change``, ``regulator_read``, ``regulator_write`` and ``regulator_release`` (the write-only context is held to its rate, and the unregulated readers beside it keep their bandwidth)
   * - M-1 host invalidation overtakes a write-back in flight
     - Line B is written, evicted dirty, and the host invalidates B before
       the write-back's response. The acknowledgment came first, and the
       host read the old B from memory. Found by the protocol model.
     - data corruption
     - A host invalidation waits behind any write-back of its line and is
       acknowledged after that write's response.
     - ``model_hinv_writeback``, ``model_hinv_writeback_full_set``
   * - M-2 host acknowledgment before a back-invalidation probe
     - A CU holds A, the L2 evicts A and its back-invalidation waits for a
       credit, and the host invalidation of A is acknowledged before that
       probe is accepted. The GPU then reads stale A after the host's
       release. Found by the protocol model.
     - data corruption
     - Host invalidations go through the acknowledgment gate, which waits
       for every probe outstanding on the line.
     - ``model_hinv_backinval``
   * - M-3 back-to-back writes lose the first
     - Two writes to one line enter the slice pipeline in consecutive slots,
       and the second reads the line state before the first has written it.
       Found by the slice pipeline model.
     - data corruption
     - The tag stage takes the update stage's result when both hold the same
       line.
     - ``model_back_to_back``
   * - M-4 eviction of a line with a fill in flight
     - A victim chosen while its fill is outstanding puts a write of the
       line at AXI beside its read. Found by the slice pipeline model.
     - protocol violation
     - Victim choice passes over a line with a fill in flight.
     - ``model_evict_during_fill``, ``model_evict_during_fill_full_set``
   * - M-5 second write-back checked too early
     - The check for an earlier write-back of a line was made at
       arbitration, so a write already in the pipeline dirtied the line
       again and a second write-back started. Found by the slice pipeline
       model.
     - protocol violation
     - The check sits at the update stage, and victim choice passes over a
       line whose earlier write-back is outstanding.
     - ``model_second_writeback``, ``model_second_writeback_full_set``
   * - FR-1 deficit round robin needs a deep queue
     - A weight-4 context with about 32 misses has 30 in entries or on their
       way back and about 2 waiting over 8 slices. At its turn it has 0 or 1
       messages at a slice, takes 1 of its 4 lines, loses its credit and
       waits a round, while weight-1 and weight-2 contexts always take their
       whole quantum, so the shares flatten again (about 4.7% to 6.8%
       against 2.5% to 10%).
     - fairness target
     - Entries are granted by weighted fair queueing on virtual time, the
       lowest eligible virtual time wins, and a context that had nothing
       waiting rejoins at most one quantum behind, so one waiting message
       per slice is enough. The L1 miss round trip is bounded in the
       specification.
     - ``target_bandwidth_share_all``, which judges every 20,000-cycle
       window of a 40,000-cycle span and reports the L1 miss round trip, and
       ``tb_wfq``; the read scheduler grants the park places and the write
       scheduler the write-back entries of plain stores, both by virtual
       time (``tg_wfq``)
   * - FR-2 slowed contexts hoard a CU's miss entries
     - Each CU runs one context of each weight. The scheduler slows context
       0 (weight 1), its miss entries turn over slowly and climb to the cap
       of 17, and context 3 (weight 4) keeps about 20 entries where it needs
       about 30.
     - fairness target
     - The miss-entry cap per context becomes a register field (reset value
       17) that software sets in proportion to the weights of the contexts
       on one CU.
     - ``apb_miss_cap``, which sets the cap and counts the reads in flight,
       and ``target_bandwidth_share_mixed``, which runs one context of each
       weight on every CU with ``MISS_CAP`` at four times the weight
   * - FR-3 a divergent instruction of a slowed context holds the coalescer
     - Context 0 (weight 1, round trip about 1,280 cycles) issues a 32-line
       gather with its entries out. The coalescer waits about 2,300 cycles
       for them, and context 3's release of 8 lines on the same CU waits
       with it.
     - isolation, 150-cycle target
     - An instruction that runs out of its context's resources never holds
       the shared grouping path. Its lanes wait outside it and its ready bit
       stays low.
     - ``iso_divergent_hold``, ``iso_quota_held_mixed``; the second passes
       (mid, seed 1) with the other fifteen contexts at 98.2% to 104.8% of
       their bytes without the held context, after a context with a backlog
       at its quota takes at most four miss entries on every CU
   * - FR-4 a reserved place cannot hold a multi-beat message
     - Fifteen contexts keep the shared pools full. Context 15's 8-beat
       compare-and-swap with release needs 7 pool places at once at the
       slice and 6 at the L1 output, and never gets them.
     - isolation, synchronization bound
     - Request messages are at most two beats, and a wider atomic line goes
       as same-line chunks in lane order. One whole two-beat message is
       reserved per context at every L1 output and slice input, and a
       message is admitted only where all its beats fit.
     - ``iso_wide_cas_release_pools``, in which a 32-lane ``CAS`` with
       ``rel`` completes within its bound while fifteen contexts keep the
       shared places full, and the ``slicein_*`` tests; built, an atomic
       line of more than eight lanes leaves the L1 as chunks of at most two
       beats and a chunk takes its staging buffer with its entry. The test
       passes: 10 of its 12 compare-and-swaps ran half their time or more
       with the shared miss entries of the CU and the shared places of
       their slice all taken, and each completed within 1,436 to 2,033
       cycles against 1,000-cycle memory (mid, seed 1)
   * - FR-5 one byte counter for two channels
     - Contexts 1 and 5 have weight 2. Context 1 reads and writes back
       victims, context 5 only reads, and context 1 pays for its write-backs
       out of its read share and gets a third of the read bytes. A context
       scattering 4-byte stores would be charged 4 bytes per four-beat
       write-back and get 32 times the write-back entries of a full-line
       writer.
     - fairness target, regulators
     - Two schedulers per slice, one granting transaction entries against
       read bytes and one granting write-back entries against the bytes of
       the W beats, charged to the dirty owner. The regulators charge the
       same bytes.
     - ``target_bandwidth_share_write``, which measures the readers' shares
       of the read bytes and the writers' shares of the written bytes, and
       ``tb_l2``, which counts stores that waited for a write-back entry and
       the scheduler's grants; built, the test is a known failure (at mid
       size every writer was within 1.2% of its share, a reader at 355.7%)
   * - FR-6 reserved release entries without a limit per context
     - One context's system-scope store-releases take all four reserved
       release entries of a slice.
     - isolation
     - A context holds at most one reserved release entry per slice.
     - ``iso_quota_held_mixed``, in which one context's store-releases meet
       full general entries beside another context's release, and
       ``tb_l2``, in which a context's second release waited while another
       context took the reserved entry; built, with the assertion
       ``L2AckOneReleasePerContext``
   * - HB-1 a stale whole flag sends a new instruction back
     - The first hand-back design marked the grouping stage's instruction as
       going back whole from a flag that outlived it, so the next instruction
       of the context was handed back although nothing of it had been taken,
       while the lines its earlier issue had taken never left. Found by
       ``iso_handback`` against that design (a load of 32 lines handed back
       3,129 times with no lane done).
     - hang
     - The hand-back decision is gated with the stage's valid flag, and the
       assertions ``CoalWholeWhileBack`` and ``CoalBackedOwes`` check the
       hand-back state.
     - ``iso_handback`` (small 1, mid 2), ``tb_l1``
   * - HB-2 a handed-back instruction left behind by its own context
     - Four wavefronts of one context, capped at five miss entries, each have
       a handed-back load of 32 lines. Each time an entry frees, the CU
       issues one of them again and only that one takes a line, so a CU that
       picks among them freely can leave one load behind the others. Two
       loads took 6,600 and 6,501 cycles against a bound of 6,208. Found by
       ``apb_miss_cap`` (small 1).
     - bound violation
     - The CU issues a context's handed-back instructions again in the order
       their retry beats came, and the specification states that the bound
       holds only for such a CU.
     - ``apb_miss_cap`` (small 1), ``iso_handback``
   * - WR-2 a request needing several entries starves under the weighted grant
     - With all sixteen contexts on every CU, a weight-1 context's part of a
       CU's 32 miss entries is 0.8. Its 32-lane compare-and-swap needs four
       entries at once, and every entry that frees goes to a heavier context
       that is still below its part, so it never gets a second one, and with
       ``rel`` it misses its synchronization bound.
     - hang, synchronization bound
     - A context marked as waiting for a request that needs several entries
       takes the next freed entries whatever its virtual time, charged like
       any other grant.
     - ``target_share_wide_cas_release``, which counts the cycles of each
       compare-and-swap in which every other context had a request waiting
       and fails unless four of them ran with the others saturating. It
       passes at full size, 1,518 cycles at most over eight of them, all
       with the others saturating.
   * - WR-3 the share budget rested on a rule not yet shown, with the wrong ceiling
     - A trial with one context of each weight on every CU was 7 to 8% off.
       With all sixteen contexts on every CU the L1 cannot give a weight-1
       context less than its reserved entry, 1 of 32 where its part is 0.8.
       The ceiling of a CU was worked out for 32 entries and 100-cycle
       memory, where the share tests give a CU 20 usable entries and a round
       trip of about 270 cycles.
     - fairness target
     - A grant taken past the part is paid back. The ceiling is stated for
       the tests' conditions as well as for the best case, a layout with
       one weight per CU is held to the 5% like the others, and with all
       sixteen contexts on every CU the slice schedulers set the shares.
     - ``target_bandwidth_share_mixed``, ``target_bandwidth_share_all``
       and ``target_bandwidth_share_one_weight_per_cu``. At full size the
       first passes at 1.7% off, the second is a known failure at 8.7% off,
       and the third is a known failure at 136.5% off.
   * - WR-4 reserved entries bypass the schedulers and the regulators
     - A weight-1 context releases after every store, so its write-throughs
       take reserved entries and its victims the reserved write-back
       entries. None of this is charged, so it moves about 18 bytes per
       cycle against a share of 3.2, and it holds the reserved write-back
       entries that another context's release of 8 lines needs.
     - fairness target, isolation, 150-cycle target
     - Reserved grants stay immediate, but every write-back is charged to
       its dirty owner's virtual time and token bucket, which may go into
       debt, and a context holds at most one reserved write-back entry in
       each slice.
     - ``target_share_release_every_line``, a known failure: at full size
       the releasing context stays within 4.3% of its share of the written
       bytes, but another context's releases of 8 lines take 288.4 cycles on
       average and 3,602 at worst against 150, because their write-throughs
       wait behind the writers in the L1 output queue
   * - WR-1 a later access passes handed-back lanes
     - Wavefront w's load gets two of its three lines and the third is
       handed back. w's next store, already accepted, merges into the write
       cache, and the load issued again reads that later store. Or a store
       issued again is overtaken by the same wavefront's store-release of a
       flag.
     - data corruption, ordering
     - Every later instruction of the context already inside the L1 is
       handed back with the lanes, and the CU issues them again in program
       order.
     - ``review_wr1_load_behind_store`` (small 1, mid 2), which passes. On
       small seed 1, 20 loads had their last line handed back after other
       lines of them were taken, with the store behind them already
       transferred, and 20 stores went back with the flag's store-release
       behind them (19 and 20 on mid seed 2).
   * - WR-5 a handed-back release lets the drained flag and the beat rules go
       wrong
     - A system-scope store-release finishes its release step and is back at
       the CU. The drained flag is set and a ``MODE`` write is accepted, and
       the store issued again then runs under the new mode. A store-release
       without active lanes completes on its reissue beat and leaves its
       flag and system place set.
     - mode-change rule, resource leak
     - The reissue beat is a response kind of its own that completes
       nothing. A context with a reissue pending is not drained. A release
       with no active lane is a fence, answered without a hand-back.
     - ``review_wr5_mode_after_release``, ``sync_wave_empty_releases`` and
       ``reset_reissue_pending`` (small 1, mid 2). On mid seed 2, 107
       ``MODE`` writes were refused while a store was back at the CU and
       each of the 6 accepted ones came after the store's last beat, 14
       reissues were pending at the three resets, and the store-releases
       offered after them transferred in the first ready cycle and
       completed. ``sync_wave_empty_releases`` passes on small seed 1
       (384 releases without lanes, each answered with one empty beat) and
       on mid seed 2 (768), where its device-scope releases wait behind the
       walks of the context's system-scope releases at the slices, which the
       ``Y`` term of the synchronization bound charges.

Corner cases
------------

The requirements name five corner cases. Each has a test that counts, from
the ports, how often its case happened, prints the count and fails when the
count is below the number given here.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - case
     - test
     - evidence read by the test
   * - an invalidation meets an in-flight read miss
     - ``corner_inval_meets_read_miss``
     - 6 host invalidations of the line taken while the CU's load was
       outstanding and the AXI read of the line was in flight. GPU probes
       are not seen at the ports, so the rounds that invalidate through
       another CU's release only count releases done while the miss was
       outstanding.
   * - two CUs write disjoint bytes of one line while one evicts it
     - ``corner_disjoint_bytes_evict``
     - 6 stores of either CU outstanding while the AXI write-back of their
       line was in flight. The contexts get one L2 way, so the lines are
       evicted from the L2 while both CUs write them.
   * - a release races an eviction from the write cache
     - ``corner_release_races_evict``
     - 4 releases that transferred while an AXI write of a line of the same
       context was in flight. The context stores 24 to 40 lines, more than
       the 17 it may hold, into one L2 set with one way, so every line
       that the write cache evicts pushes the previous one out to memory.
       The write-cache eviction itself is not seen at the ports.
   * - an atomic to a line dirty in the issuer's write cache
     - ``corner_atomic_dirty_in_write_cache``
     - 6 atomics, ``LR`` or ``SC`` issued after a CU that never held the
       line read the old value from the L2, which shows that the store was
       still only in the issuer's write cache.
   * - a host invalidation during a system-scope release
     - ``corner_hinv_during_release``
     - 20 host invalidations of the released lines taken while the
       system-scope release was in flight.

