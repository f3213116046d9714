# Tegmine-GCH

Tegmine-GCH is the cache hierarchy of a sixteen-compute-unit GPU cluster: sixteen 32 KB vector L1s with 128-byte lines, a 2 MB L2 in eight slices, and four 256-bit AXI4 memory ports, kept coherent by scoped release consistency. Stores are tracked by byte and never read for ownership, a release waits only for its own context's writes, and invalidations are applied only to the lines that other writers changed. Sixteen hardware contexts share the block, each with its own queues, weights, quotas and way mask.

```
 CU0 req/rsp ... CU15 req/rsp           APB4         host invalidation
    |                |                    |                 |
 +--v----------------v--+             +---v----+            |
 | tg_l1 x16            |             | tg_csr |-- configuration, counters
 |  tg_coal  tg_l1rd    |             +--------+            |
 |  tg_l1mshr tg_l1_oq  |                                   |
 |  tg_l1wr  tg_sync    |                                   |
 +--+------^------^-----+                                   |
    | req  | rsp  | probe                                   |
 +--v------+------+------------------------------------+    |
 | tg_xbar: 16x8 request, 8x16 response, probe network |    |
 +--+------^------^------------------------------------+    |
 +--v------+------+-----+                          +--------v--+
 | tg_l2 x8             |<-------------------------| tg_hinv   |
 |  tg_l2tag tg_l2mshr  |                          +-----------+
 |  tg_l2sync tg_atom   |
 +--+-------------------+
    | slices 2p and 2p+1
 +--v--------------------------+
 | tg_mem x4: AXI4 master      |
 +--+--------------------------+
    AXI4 x4 (256-bit data, 48-bit address)
```

## Repository

| path | contents |
| --- | --- |
| `rtl/` | the RTL; `rtl/tg_top.f` lists every file of the top-level build, `rtl/lint.vlt` holds the lint waivers with their reasons |
| `dv/tb/`, `dv/tests/` | top-level testbench, reference model and test lists |
| `dv/unit/` | unit testbenches of the units that need one |
| `dv/mutants/` | the mutant table, the script that drew it, the one that runs a row, and the proofs of the rows shown equivalent |
| `dv/model/` | Murphi models of the protocol and of the slice pipeline |
| `formal/` | SymbiYosys proofs of shared blocks and their harnesses |
| `dv/cov/` | coverage waivers with their reasons and the scripts that sum the coverage data |
| `doc/` | `interface.rst` (ports, registers, memory model), `microarchitecture.rst`, `verification.rst`, `design_review.rst` |
| `sw/tg_regs.h` | register header for software |
| `syn/` | structural check script, OpenROAD flow configuration and constraints |


## Build and test

```
make lint elab test
```

This is the test command, which `.ci/run` runs on a fresh machine with `COVERAGE=1` and follows with `make coverage-report COVERAGE=1`, `make formal` and `make mutants`.

- `lint`: Verilator `-Wall` and slang on the full block (16 CUs, 8 slices) and the reduced one (2 CUs, 2 slices), waivers with reasons in `rtl/lint.vlt`.
- `elab`: Yosys looks for a latch, a combinational loop, an undriven or a multiply driven net, on the reduced block flattened and on the full top with one L1 and one slice at full parameters.
- `test`: the unit benches, the three top-level builds (small, mid, full) and every test of `dv/tests/tests*.txt` in one pool of jobs, longest first, ending in one line `N passed, N failed`. A row marked `known` gives in double quotes, after the word, an extended regular expression for the failure it is known for, then the reason. It is reported as known, and does not fail the run, only when the test reached the testbench's final report and every `ERROR` line of its log matches the expression, so a time-out, an assertion stop, a rejected load or a row without the expression fails the run. A row known for a measured figure adds `within LO HI` after the expression, and every `ERROR` line must then give in the expression's first group a number from LO to HI, so a worse figure fails. The known rows of `dv/tests/tests_targets.txt` allow the worst release latency or share deviation of the table below plus a quarter. Rows of `dv/mutants/mutants.tsv` and `formal/proofs.txt` give the outcome or the sby status they are known for in the same way.
- `coverage-report`: line, branch and cover-point coverage of the small and mid tests and the unit benches after the waivers of `dv/cov/waivers.txt`; it fails under 90%, on a missing data file, a stale waiver or a missed cover point.
- `formal`: the SymbiYosys proofs of `formal/proofs.txt`.
- `mutants`: the deliberate one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the RTL and run against its test (`doc/verification.rst` gives the rules of the table).
- Outside CI: `make model` (rumur protocol models), `make synth-unit UNIT=name`, `make pnr PNR_UNIT=name` and `make pnr-report PNR_UNIT=name` (OpenROAD flow on ASAP7).

Job counts are set for eight cores and scaled to `nproc` (or `CORES=N`).

## Features

Each item is exercised by a top-level test through `tg_top` and checked against the reference model, unless it says otherwise. `doc/interface.rst` specifies the ports and registers and `doc/microarchitecture.rst` the units.

- CU port: one wavefront instruction per cycle, a ready bit per context, field and alignment checks with per-lane errors, one response beat per line. Lanes of a context that has run out of its own L1 resources go back to the CU in a retry beat, with the context's younger accepted instructions, while the other contexts go on (`iso_handback`, `iso_divergent_hold`).
- Release stores and atomics with release go back to the CU once their release step starts and come back, marked as released, after a reissue beat, so the L1 keeps no copy of a whole instruction beyond its input queue and grouping stage.
- Release-tracked, write-through and streaming modes per context (`MODE`), changed only while the context is drained.
- L1 read cache (32 KB, 4 ways, four banks) with hit-under-miss, a probe tag copy and a 32-place invalidation queue that applies one probe per cycle.
- 32 miss entries of 8 subentries with per-entry line buffers, open and install flags and the write-status table. The shared entries of a CU are granted by `WEIGHT` among the contexts that hold or want them, under each context's `MISS_CAP`, and the fill engine drains filled entries in round-robin order.
- Write-combining cache of 32 lines with byte masks, read-after-write forwarding, the per-context write-tracking FIFO with release markers and four epoch counters per context.
- Acquire, release and fence at wavefront, workgroup, device and system scope, store-release and atomics with acquire or release, several of one context in flight on a CU.
- Request, response and probe crossbars with weighted round robin over contexts, per-context queues with reserved places and credit-based probe multicast to sharer groups.
- L2 slices (16 ways, 128 sets) with sector-valid and sector-dirty masks, dirty owners, sharer groups, write-validate allocation, way masks, 32 general and 8 reserved transaction entries, a 16-entry write-back buffer and the same-line waits of the specification.
- Per-context places at every slice input, so a context that waits for its quota, its regulator, a locked set or its own walk holds back only its own messages (`slicein_*`, `iso_*`).
- Two weighted fair queueing schedulers per slice (`tg_wfq`) grant general and write-back entries by virtual time, and every write-back the slice starts, reserved ones included, is charged to its dirty owner.
- Far atomics (add, logic, signed and unsigned min and max, swap, compare-and-swap, LR/SC) on 4- and 8-byte words, performed in lane order. At system scope the slice writes the line back and runs each chunk as an AXI exclusive pair, retried up to `EXCL_RETRY.LIMIT`.
- System-scope releases walk the context's dirty sets in every slice; range flush and invalidate by context (`RANGE_*`); host invalidations acknowledged after write-back, invalidation and probe acceptance.
- Four AXI4 masters with 64 read and 64 write IDs, responses in any order, weighted round robin over contexts and per-context token buckets.
- APB4 registers with every reset value and PSLVERR case of the specification, 48-bit counters, the drained flag and the error log with its interrupt; `sw/tg_regs.h` for software.
- Testbench: sixteen CU models running litmus programs and random traffic, AXI memories with 100 to 400 cycles of latency, backpressure, an exclusive monitor and error injection, a host model, and a transaction-level model of scoped release consistency that checks every load. Every corner-case test counts from the ports how often its race took place and fails below a stated minimum.
- Every size is a parameter: `NumCu` (1 to 16) and `NumSlice` (2, 4 or 8).

## Measured results

Targets are the requirements' figures. Top-level figures come from `make test` at full size (16 CUs, 8 slices) unless a size is named, unit figures from the unit benches that `make test` also runs.

| target | required | measured | met | measured by |
| --- | --- | --- | --- | --- |
| L2 read bandwidth, all 16 CUs issuing random hits across the slices | at least 85% of 512 bytes per cycle | 95.3% (488.0 bytes per cycle) | yes | `target_l2_bandwidth` |
| device-scope release of 8 dirty lines while another context releases 2,000 dirty lines at system scope against 200-cycle memory | within 150 cycles of issue | 62 cycles worst, 61.4 mean, over 59 releases | yes | `target_release_latency` |
| the same, with the other context storing 2,000 lines at device scope | within 150 cycles | 65 cycles worst, 61.4 mean, over 86 releases | yes | `target_release_latency_device` |
| downstream bandwidth of 16 saturating contexts at weights 1 to 4, one context of each weight on every CU | within 5% of the weighted share over every 20,000-cycle window | 1.7% off at worst over 21 windows; every context within 1.7% of its share in every window | yes | `target_bandwidth_share_mixed` |
| the same, all sixteen contexts on every CU | within 5% | 7.3% off at worst: the weight-1 contexts at up to 107.3% of their shares, the weight-4 ones down to 95.7%, 19 of 21 windows over 5% | no | `target_bandwidth_share_all` |
| the same, the four contexts of one weight on each CU | within 5% | 135.1% off at worst: the weight-1 contexts at up to 235.1% of their shares in every window, the weight-4 ones down to 62.8% | no | `target_bandwidth_share_one_weight_per_cu` |
| the same, eight contexts reading and eight writing | within 5% of the read and the written bytes | 2.9% off at worst over 21 windows | yes | `target_bandwidth_share_write` |
| the same, eight contexts reading in every L2 way and eight writing through, each in a way of its own, with every context's lines in sixteen L2 sets | within 5% of the read and the written bytes | 42.7% off at worst, the weight-1 writers 8 and 12 at up to 142.7% of their shares of the written bytes in every window; 24.4% off at mid size | no | `target_bandwidth_share_evict` |
| the same with every reader load a gather of 32 new lines | within 5% of the read and the written bytes | 33.6% off at worst, the weight-1 writer 12 at up to 133.6%; 47.8% off at mid size | no | `target_bandwidth_share_evict_gather` |
| the same, readers and writers judged apart over two windows | within 5% of the read and the written bytes | writers 31.8% off (writer 12 at 131.8%), readers 6.4% off (reader 0 at 106.4%); 39.4% and 9.4% at mid size | no | `target_bandwidth_share_evict_written` |
| readers' gathers forcing writers' dirty lines out while the write-back entries are busy, writer 8 releasing every fourth line, at small and mid size | within 5% of the read bytes | 6.8% off at small size, 26.0% off at mid size, the weight-1 readers at up to 106.8% and 126.0% | no | `wbwait_gather` |
| clock | 384 MHz on ASAP7 at the slow corner | see the timing table | no | `make synth-unit` |

Other figures:

| what | measured | measured by |
| --- | --- | --- |
| read-only and write-only contexts regulated at 8 bytes per cycle | 8.00 bytes per cycle each over a 20,000-cycle window | `regulator_read`, `regulator_write` (small) |
| `tg_wfq` alone, 16 saturating contexts at weights 1 to 15 | grant shares within 0.063% of the weights, byte shares within 0.074% (target 1%) | `tb_wfq` |
| reserved write-backs charged to the write scheduler | 10 charged, and 64 grants went to another context while the charged one waited | `tb_l2` |
| request crossbar under saturating random reads, and with one context stalled | 0.789 and 0.796 of the port limit | `tb_xbar` |
| release stores handed back for their release step | 835 reissue beats and 77 retries of released issues in `tb_l1`; `MODE` refused 107 times while the store was back at the CU and accepted 6 times after its response | `tb_l1`, `review_wr5_mode_after_release` (mid 2) |
| context 15 at a quota of one entry gathering and releasing beside fifteen contexts | the fifteen kept 97.0% to 102.1% of the bandwidth they had before it | `iso_quota_held_mixed` (mid) |
| stores of context 6 handed back behind an unsent read, context 7 on the same CU | 14 stores waiting 1,998 cycles at most, 303 beats of context 7 served meanwhile | `iso_unsent_store` (mid) |
| CUs and the host racing system-scope adds on one word | 192 CU and 328 host adds, 221 pairs retried, final value exact | `sysatomic_contended` (mid) |
| line and branch coverage after the waivers | 99.6% of lines (5,547 of 5,570), 99.3% of branches (1,863 of 1,877), 17 of 17 cover points (target 90%) | `make coverage-report COVERAGE=1` |
| deliberate faults of `dv/mutants/mutants.tsv` | 33 killed, 2 shown equivalent by a tool (m29 by eqy, m01 by an sby proof), 2 waived with reasons, none survived, on the 37 rows. m31 left the table because its line in `tg_l1_oq` is gone with the output queue's claim ahead of the message | `make mutants` |
| `.ci/run` from a fresh clone with an empty home at 504ec70, eight cores | 27.6 minutes in all, 22.6 of them for lint, test and elab, with 245 passed, 0 failed and 17 known, then the coverage report, the proofs (24 passed, 1 known) and the mutants passed, beside two syntheses. At d222b0a on two cores (`taskset -c 0,1`) the whole run took 95.5 minutes | `.ci/run` |

### Timing

Post-synthesis setup slack at the slow corner, data pins only, at full parameters, as `syn/sta.tcl` reports it (worst from an input, between registers, and to an output). Each row names the make target and the commit; a row is out of date when the unit's RTL changed after that commit. `doc/verification.rst` ("Synthesis and layout") gives the paths and the earlier attempts. Every row but those of `tg_wfq` and `tg_l1mshr` was taken before `syn/constraint.sdc` gave the clock 50 ps of setup uncertainty and the inputs a driving cell, so each figure is about 50 ps better than the current constraints give, and paths from an input lose a little more to the drive.

| unit | from an input | register to register | to an output | cells | macros | measured with | up to date |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `tg_l1` | +340.0 ps | -899.4 ps | -21.3 ps | 1,003,924 | 69 | `make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1` at 479a0e7, under the current constraints | yes |
| `tg_l1_oq` | +115.4 ps | +1,238.8 ps | +115.4 ps | 208,662 | none | `make synth-unit UNIT=tg_l1_oq` on the sources of 39fb245, under the current constraints | yes |
| `tg_coal` | +460 ps worst overall | | | 231,791 | none | `make synth-unit UNIT=tg_coal SYNTH_HIERARCHICAL=1` on the coalescer of 572b75f | no (before the registered ready bits) |
| `tg_l1mshr` with `tg_l1mshr_grant` | +124.3 ps | +275.2 ps | +134.6 ps | 67,895 | 42 | `make synth-unit UNIT=tg_l1mshr` on the sources of 993a8e8, under the current constraints | yes |
| `tg_l1rd` | +501 ps | +1,640 ps | | 55,135 | 10 | `make synth-unit UNIT=tg_l1rd` at add038c | yes |
| `tg_l1_pipe` | +283 ps | +1,537 ps | +283 ps | 67,965 | none | `make synth-unit UNIT=tg_l1_pipe` at 0bc2664 | yes |
| `tg_l1wr` | +344.4 ps | +1,037.9 ps | +594.9 ps | 63,331 | 17 | `make synth-unit UNIT=tg_l1wr` on the sources of 3c7ed85 | yes |
| `tg_xbar` | -205 ps | +351 ps | | 651,322 | 248 | `make synth-unit UNIT=tg_xbar SYNTH_HIERARCHICAL=1` at 7e81be8 | yes |
| `tg_l2` | +324.9 ps | +620.5 ps | +324.9 ps | 459,244 | 116 | `make synth-unit UNIT=tg_l2` at 479a0e7, under the current constraints | yes |
| `tg_mem` | +511 ps | +1,124 ps | | 106,155 | 10 | synthesis step of `make pnr PNR_UNIT=tg_mem` at ab8b4a6 | yes |
| `tg_hinv` | +789 ps | +2,020 ps | +789 ps | 4,522 | none | `make synth-unit UNIT=tg_hinv` at 0bc2664 | yes |
| `tg_wfq` | +75.3 ps | +779.7 ps | +598.8 ps | 16,578 | none | `make synth-unit UNIT=tg_wfq` on the sources of fb8d4c5, under the current constraints | yes |
| `tg_csr` | +626 ps | +641 ps | +814 ps | 133,564 | none | `make synth-unit UNIT=tg_csr` at 03f04f5 | yes |
| `tg_top` | not measured | | | | | | |

### Layout

`make pnr PNR_UNIT=tg_l1wr_track` (7,495 cells and one `fakeregfile_128x64`) on the unit's RTL of 5b78d26, with the ports timed against the unit's own clock, a driving cell on the inputs, 50 ps of setup and 10 ps of hold uncertainty and 20 ps of hold margin in the repair, inserted 387 hold buffers after the clock tree. Routed and extracted, it has +23.7 ps setup at the slow corner and +12.4 ps hold at the fast one, no routing DRC or antenna violation, 1,556.8 µm² of cells at 49.6% utilization, and passes `make pnr-report PNR_UNIT=tg_l1wr_track`, in 64.2 minutes beside a CI run. With 15 ps of margin the same unit failed hold by 0.2 ps. A second run of the flow at 577eb50 gave the same figures in 107.4 minutes beside other jobs, and its routed netlist leaves reset with every control output known in Icarus 13 (`make pnr-reset-l1wr-track`). Outputs carry no load, because the hold repair does not converge with one. `make pnr PNR_UNIT=tg_hinv` at f3c8af5 (4,522 cells) passes `make pnr-report PNR_UNIT=tg_hinv` with +31.8 ps setup at the slow corner, +9.3 ps hold at the fast one, 1,069.7 µm² at 65.0% utilization and no DRC or antenna violation. `make pnr PNR_UNIT=tg_wfq` at f3c8af5 (16,578 cells) routes with no DRC or antenna violation but fails `make pnr-report` by 14.6 ps of setup into the virtual times. The whole block (about 20 million cells) does not fit this machine (`doc/verification.rst`, "Layout").

## Known issues

Each item is one known failure, missed target or weakness. `doc/verification.rst` ("Known issues in detail") gives the measurements and the reasoning behind each, under the same title.

1. **Downstream shares.** With all sixteen contexts on every CU the weight-1 contexts get up to 107.3% of their shares (`target_bandwidth_share_all`, known, 7.3% off against 5%), after two designs of the L1's miss-entry grant. The standing queues are at the L1 miss entries and the slice transaction entries, and the weight-1 contexts hold 4% to 9% more slice entries than their part. With the four contexts of one weight on each CU the weight-1 contexts get up to 235.1% of their shares and the weight-4 ones down to 62.8% (`target_bandwidth_share_one_weight_per_cu`, known, 135.1% off), because every context holds about 21 lines in flight at its CU ports, so the CUs carry their contexts alike. When the readers' misses evict the writers' dirty lines, see item 30. The mixed and write layouts are within 5% (`target_bandwidth_share_mixed`, `target_bandwidth_share_write`).
2. **Releases beside saturating writers.** In `target_share_release_every_line` (WR-4, known) a device release of 8 dirty lines takes 358.7 cycles on average and 3,513 at worst against 150 (56 of 70 releases late, at 504ec70), because its write-throughs wait behind the writers' messages in the L1 output queue, whose shared places are full in 98% of the cycles.
3. **Clock and layout.** The 384 MHz clock is not met by every unit (see the timing table). The whole `tg_l1` fails by 899 ps between registers, from the sync request unit's done FIFO through the response former and the miss entries into the write-status table, and by 21 ps from the output queue's reset flag to `cu_req_ready_o`; a register on the completion beat removed the first path but was taken back, because `slicein_refused_write` (small 1) then no longer reached its case. `tg_xbar` fails by 205 ps from a slice's stall input (a registered stall was built twice and taken back, because the tests' races then became too rare). Only `tg_l1wr_track` and `tg_hinv` have passing layouts, `tg_wfq` fails setup by 14.6 ps after routing, the outputs carry no load in these constraints because the hold repair does not converge with one, `tg_mem` (106,155 cells) needs more memory than this machine's 24 GB, and the reduced `tg_top` has no figure, so release 1.0 is not tagged.
4. **Throughput of the virtual-time grant.** A context alone in the floor's set of a CU counts as the floor itself and reserves in every cycle up to its cap. In `sync_wave_release_stream` (mid 1, known) the other wavefronts of context 3, alone on cu0, issue 0.347 instructions per cycle, but only 0.863 of that while a release is in flight, where the test wants 0.9. `coh_read_read_partial` (small 1) passes, and `review_dr4_probes_under_hits` (mid 1, known) finds 10 of the 12 releases it needs whose probe meets a hit in half their cycles.
5. **Walks of one context's system releases.** A slice walks for one system release of a context at a time and keeps the context's messages in arrival order, so while many system-scope releases of one context are in flight, every other message of that context waits at the slices for their walks. In `sync_wave_empty_releases` (mid 2) a write-through of context 10 waited 1,994 cycles for eleven walks to reach its slice, and device-scope releases of the context took up to 3,089 cycles. The synchronization bound now charges one walk for each such release in flight (`Y`), so the test passes, but with `Y` up to 221 there the instructions it applies to took at most 1.0% of their bound, so the check says little for them.
6. **Fill race tests.** With the fill engine's round-robin pick, `coh_read_read_wave` and `coh_read_read_wave_sweep` (mid 1 and 2, known) no longer reach their race (0 to 5 loads after an unanswered store, against a minimum of 25), after two stimulus attempts. Their loads meet the completion bound and the model finds no older value.
7. **Storage of an L1.** With the park RAM gone, one L1 has 69 macros and 552 kbit of macro capacity (159 and 912 before), and 235 kbit outside its read-cache data and tags, within the 256 kbit budget. The synthesis of the whole L1 at f28fed3 confirms the 69 macros. The table of system-scope store lines added since holds 31 lines of 134 bits in flops, counted by hand into the storage table of `doc/microarchitecture.rst`. The output places (27,160 flops) and the response former are the largest cuts left (`doc/microarchitecture.rst`, "Cells of one L1").
8. **Fixed-priority picks.** Six picks among waiting work have no stated bound (`doc/microarchitecture.rst`, "Fixed-priority picks"): completions ahead of deliveries in `tg_l1_rsp`, the system release ahead of miss-entry messages in `tg_l1`, two error picks in `tg_l2` and `tg_l2_sysw`, and the walk acknowledgment in `tg_l2_walk`.
9. **CI run time.** `.ci/run` at 504ec70 took 22.6 minutes for lint, test and elab on eight cores against an aim of ten, and 27.6 minutes in all. On two cores it took 95.5 minutes in all at d222b0a, under the 120-minute limit with little margin, and the current suite has not been timed there.
10. **Coverage and proofs.** Coverage is measured at small and mid sizes only, Verilator does not instrument continuous assignments, and toggle coverage is not collected. The slice's acknowledgment gating has no proof, the crossbar's request order is proved in three parts (list, allocator, output FIFO) and for the whole unit only for 10 cycles from reset, and the scheduler's span of virtual times is checked for 20 cycles from reset only.
11. **Reference model.** The model has no release sequences, learns store order only from loads that match one store, and learns an atomic's written value only from its response, so the random tests with atomics give each such context its own words.
12. **Races that the ports do not show.** Write-cache evictions, probes meeting a read miss, the probe queue and read-cache misses are counted through port-level stand-ins, and the two `corner_fill_*` tests count their race through an internal signal.
13. **Range flush in the L1.** The L1 step of a range flush writes through every write-cache line of the context, not only those in the range, and a range step that meets a locked line retries its set at once.
14. **Wide atomic lines.** An atomic line of more than eight lanes waits until its context can reserve four miss entries, and its chunks are separate operations at the slice, one slice round trip each.
15. **Slice admission.** A waiting head is tried again after any slice event or after 32 cycles, a walk or range step that waits for a write-back entry is tried again on its next turn rather than when its grant comes, and atomic chunks are sized by lane slots, not lane data.
16. **Scheduler.** `tg_wfq` gives a context at most one grant every three cycles (four in the slices, which register its accept) and lets a context returning from idle take up to 5 grants in a row (`tb_wfq`). A `MISS_CAP` above 17 acts as 17.
17. **Set conflicts and read IDs.** `review_dr9_misses_set_conflicts` passes at mid but averages 40.7 of 64 read IDs per port, bound by set conflicts and each context's message order; its full-size run has not been repeated.
18. **Hand-back of lanes.** About one instruction in three gets a retry beat in `tb_l1`, and per-wavefront progress needs a CU that issues handed-back instructions again in the order of their beats, as the specification states.
19. **Drained flag.** `STATUS.DRAINED` is set up to ten cycles after the response beat of the draining release, as the specification allows, so a `MODE` write sent at once is refused (`hunt_mix` polls the flag).
20. **Unexplained earlier failures.** `random_device` full 6 failed the model check on the first design of the weighted grant (a load of word 0x3_0000_7398 by cu10/ctx3/wave1 returned a store the model no longer allowed) and passes on the landed one, as do seeds 7 to 12; it was not found whether the design or the model was wrong. `random_device` and `random_system` mid 100 did the same on an earlier design, and `hunt_config_churn_serial` small 105, outside the lists, misses its order-wait minimum.
21. **Mutant m01.** It is shown equivalent by an sby proof that takes the CU's wait-count contract as given at the sync request unit's ports.
22. **Regulator charges.** A read miss whose dirty victim belongs to its own context charges the write-back at the port without waiting, and a miss granted while an earlier miss fetches the same line is charged without a burst (both stated in the specification).
23. **Request crossbar.** With one context stalled the other contexts reach 0.796 of the port limit (`tb_xbar`), because a proposal built on a failed guess is dropped and costs a cycle. The allocator's wait-bound proof (`tg_xbar_req wait`, known) finds a ready head that waits 24, 31 and 40 cycles at depths 32, 44 and 52 while both slices take every flit, because one input pointer serves every context and a proposal dropped against a locked input spends its context's turn. A pointer per context with proposals that wait for the lock proved a bound of 36 cycles there, but cut the stalled rate to 0.688 and put `iso_quota_held_mixed` (mid 1) at 105.0% of its share, so it was not kept.
24. **System places.** A context has at most seventeen system-scope releases in flight on a CU, fewer while other contexts use the shared places. A release that finds no place is handed back whole (`sysplace_release_retry`). A slice walks for one release of a context at a time.
25. **Partly covered load misses.** Such a miss writes its context's line through with the load's byte mask and closes the context's older entries of the line, so fewer fills install; the cost was not measured (`coh_read_read_partial`).
26. **Tracking walker.** A comparison in `tg_l1wr_track` is never false (proved at two contexts), so the path that drops such a read is dead.
27. **Reservations and system-scope atomics.** Every write of the slice drops the reservations on its line (`fix_l2_sc_after_system_atomic`, `lrsc_sys*`). A system-scope SC drops the other reservations on its line only when its exclusive pair ends without `sc_fail` (`syslines_sc_fail_keeps`), and also when the pair ends in an error, because the line in memory is then uncertain.
28. **Shared input queue.** The L1 input queue has two places and holds at most one instruction of each context, so instructions of two other contexts can hold a third context's ready bit low, for at most 64 cycles plus the request pipeline's stalls while a load, store or atomic is at the head, and while a fence is at the head for as long as the pipeline takes to pass at most five line requests of the context of the synchronization request before it. A place per context would need 90 kbit (16 instructions of 5,632 bits) against the L1's 256 kbit budget. `queue_full_bound` (small 1, mid 1) fills the queue with two weight-15 contexts' 32-line loads and measures 625 waits of 24 to 31 cycles, all within the bound, but never reaches the second cycle of a store group.
29. **System-scope store lines.** The table of released system-scope store lines keeps one place for each context and shares fifteen. A store group of a context whose own place is taken while every shared place is in use is handed back, plain stores included, because the coalescer does not tell the pipeline the group's scope (`syslines_other_context`, `syslines_line_ack`, `syslines_rel_lat`).
30. **Shares with dirty victims.** When readers' misses evict writers' dirty lines, the writers' written bytes do not follow their weights, because a writer's store over a line that a reader emptied needs no write-back entry and passes no scheduler: the weight-1 writers get up to 142.7% of their shares in `target_bandwidth_share_evict`, 133.6% in `target_bandwidth_share_evict_gather` and 131.8% in `target_bandwidth_share_evict_written` (all known, full and mid). A store that makes a line dirty waiting at the write scheduler (75.8% off at mid size) and clean victims first (8.0% off) were measured and not kept (`doc/verification.rst`, "Read shares with dirty victims"). The weight-1 readers of `wbwait_gather` get up to 106.8% and 126.0% of their read shares at small and mid size (known), for a reason not found. Walk steps now get their write-back entries by their context's weight, so there the store-releases of the weight-1 writer 8 take 768 to 799 cycles on average over seeds 1 to 3 at small size, against 360 and 416 (seeds 2 and 3) when steps took free entries directly, all within the synchronization bound.
31. **Uncharged wait entry.** By reading of the RTL, a read that hits a complete line locked by an atomic takes a wait entry without asking the regulator, so a later fetch from that entry, after the line was evicted, is not charged.
