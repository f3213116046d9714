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
| `dv/mutants/` | the mutant table, the script that drew it and the one that runs a row |
| `dv/model/` | Murphi models of the protocol and of the slice pipeline |
| `formal/` | SymbiYosys proofs of shared blocks and their harnesses |
| `dv/cov/` | coverage waivers with their reasons and the scripts that sum the coverage data |
| `doc/` | `interface.rst` (ports, registers, memory model), `microarchitecture.rst`, `verification.rst`, `design_review.rst` |
| `sw/tg_regs.h` | register header for software |
| `syn/` | structural check script, OpenROAD flow configuration and constraints |

## Build and test

The test command, which `.ci/run` runs on a fresh machine with `COVERAGE=1`, followed there by `make coverage-report COVERAGE=1`, `make formal` and `make mutants`:

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on the full block (16 CUs, 8 slices) and on the reduced one (2 CUs, 2 slices). `elab` has Yosys check the design for a latch, a combinational loop, an undriven or a multiply driven net. The reduced block is checked flattened, so loops through several modules are found there. At full size every L1 and every slice is the same module, because the CU and slice numbers are ports, so the top is checked with the L1 and the slice as black boxes, and one L1 and one slice are checked at full-size parameters. `test` runs the unit benches, the three top-level testbench builds and the top-level tests in one pool of `DV_JOBS` jobs, builds first and then the longest jobs by the times in `dv/tests/times.txt`, and ends with one line `N passed, N failed`. `make formal` runs the proofs listed in `formal/proofs.txt`. With `COVERAGE=1` the small and mid builds and the unit benches carry line, branch and user coverage, and `make coverage-report COVERAGE=1` merges their data and sums it per RTL file after the waivers in `dv/cov/waivers.txt`; it fails under 90% of lines or branches, on a missing data file, on a stale waiver or on a missed cover point. `make coverage` does the same in its own build folder. `make model` runs the protocol models with rumur, outside CI.

`make mutants` runs the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, which `dv/mutants/draw.sh` drew with `shuf` across the units, half of them in control logic. Each fault is applied to its own copy of the RTL and run against the test named in its row; only a failing test or the testbench's cycle watchdog counts as a kill, never a build error or a wall-clock time-out.

## Features

Each line below is exercised by a top-level test through `tg_top` and checked against the reference model, unless it says otherwise.

- CU ports with a per-context ready vector, one line request per cycle from the coalescer, field and alignment checks with per-lane errors, and one response beat per line.
- The coalescer keeps its next line group ready in registers (lanes, leader, line, matrix row and atomic slots), and P1 takes line requests through a one-place skid, so neither a lane search nor a P4 stall falls in the cycle a group leaves.
- Per-context holding queues in the coalescer: a line request takes its miss entry or write-cache line as it leaves the coalescer, and an instruction whose context has none left, or a store that must follow an unsent read of its line, waits with its context's younger instructions while the other contexts go on (`iso_divergent_hold`).
- Release-tracked, write-through and streaming modes, selected per context through `MODE`.
- L1 read cache (4 ways, 64 sets, four 32-byte banks) with hit-under-miss, a second tag copy for probes and a 32-place invalidation queue that applies one probe per cycle.
- 32 miss entries of 8 subentries with per-entry line buffers, the open and install flags, the write-status table, and a reservation and a cap per context.
- Write-combining cache of 32 lines with byte masks and read-after-write forwarding, the per-context write-tracking FIFO with release markers, and four epoch counters per context. A write-through claims its output places when its line is read out, so a context stalled at the crossbar holds back only its own write-throughs (`iso_writethrough_pass`).
- The L1 output register offers a copy of its context's head and pops it on transfer, so a first beat whose crossbar ready bit drops gives way to another context's message, while a started message keeps the register to its last beat (`iso_unsent_store`).
- Acquire, release and fence at wavefront, workgroup, device and system scope, including store-release and atomics with acquire or release; a store-release drains the earlier loads of its context.
- Request, response and probe crossbars with weighted round robin over contexts, per-context input queues with reserved places, and credit-based probe multicast to sharer groups. Request allocation takes two cycles: each slice output registers a proposal (a context, then an input), and each input accepts one proposal in the next cycle. A proposal whose input starts another output's multi-beat message is replaced in the same cycle.
- L2 slices (16 ways, 128 sets) with sector-valid and sector-dirty masks, dirty owners, sharer groups, write-validate allocation, pseudo-LRU within the context's way mask, 32 general and reserved transaction entries, a 16-entry write-back buffer, and the same-line waits of the specification.
- A read or atomic that reaches a slice while an earlier read or atomic of its L1 and context on the same line is unfinished waits in a transaction entry that is issued only after the earlier ones, so a wavefront's loads and atomics to a word are performed in program order (`hunt_config_churn`, `hunt_host_range` and `hunt_ctx16_one_cu` count these waits). A load is not answered from the read cache while a miss entry of its context on its line will not install (`random_device` small 109 and 117).
- Write and atomic acknowledgments gated on probe acceptance, including probes still outstanding on the line from earlier writes.
- Far atomics (add, and, or, xor, signed and unsigned min and max, swap, compare-and-swap) on 4- and 8-byte words in lane order, and LR/SC with eight reservations per slice. An atomic instruction's lanes on one line, up to all 32, leave the L1 as one message of up to eight beats and are performed as one read-modify-write in the slice, or at system scope as one exclusive pair retried as a whole (`atomlanes_device`, `atomlanes_system`).
- System-scope atomics, `LR` and `SC` performed in memory as AXI exclusive pairs after the slice writes the line back and removes it. Failed pairs are retried up to `EXCL_RETRY.LIMIT`, and `EXCL_NOMON`, `EXCL_FAIL` and AXI errors reach `lane_err`, the error log and the interrupt (`atomic_system_*`, `sysatomic_*`). The testbench memory has an exclusive monitor that can be switched off, forced exclusive failures, error injection and a host writer that breaks reservations.
- System-scope releases: every slice walks the context's dirty sets, writes the lines back and acknowledges after the write responses, including write-backs that started during the walk. System-scope stores are written through to memory.
- Host invalidations routed to the owning slice, acknowledged after write-back, invalidation and probe acceptance.
- Range flush and invalidate by context (`RANGE_*`): a flush first has every L1 write its context's write-cache lines through to the slices, then every slice walks the sets the range can reach, one step per pipeline slot, writes back the lines dirty for the context, drops clean sectors and probes their sharers. `RANGE_STATUS`, `RANGE_DONE` and the interrupt report completion after every write response and probe acceptance (`apb_range`, `range_traffic`, `range_l1_flush`).
- A device- or system-scope release waits until the older stores and atomics of its context have left the coalescer and the first pipeline stage (`range_store_fence`).
- Every atomic or `SC` with `rel` counts in `RELEASES` and `REL_LAT_*`, also with several of one context in flight (four are followed per context and CU), and every AXI SLVERR or DECERR is logged and counted once, by the slice that issued the burst (`sysatomic_release_counter`, `atomic_release_overlap`, `sysatomic_bus_errors`).
- AXI4 masters with 64 read and 64 write IDs, responses in any order, weighted round robin over contexts, and per-context token buckets. Every line burst is charged once: reads, walk and range write-backs, system-scope writes and the victim write-backs of a plain store's own context when their slice starts them, other victim and host-invalidation write-backs at the port. A refused context is held at the slice and at the crossbar, with no entry, until its level is back at zero. New `RATE`, `DEPTH` and `EN` values apply from the cycle after the APB access (`regulator_*`, `tb_tg_mem_reg`).
- The holds of a slice input for one context's sake are bounded in the specification, and each is shown and checked against the other contexts' bound (`slicein_*`): a write to a line whose ways are locked, a store that meets a system-scope atomic at memory, a refused system-scope store, which moves aside after one replay, a side queue filled by quota-held contexts, a quota-held context that moves aside beside regulated contexts, and staging buffers held by unregulated system-scope atomics. The side queue has sixteen places, and regulated contexts are held at the crossbar from four on, so they never take more than fifteen and never make another context wait for their buckets (`slicein_side_regulated`).
- APB4 register file with every register, reset value and PSLVERR case of the specification, the drained flag, 48-bit counters and the error log with its interrupt.
- The reference model is itself checked by `litmus_model_check` on every load and final value of 13 litmus shapes at four scopes and three placements (4,202 cases), each expected result worked out from the memory-model rules.
- Every corner-case and review test counts from the CU, AXI and host ports how often its race took place, prints the count and fails below a stated minimum. The testbench watchdog covers every phase of a test, from reset to the final checks, and ends a test in which a request has waited 100,000 cycles. `host_invalidate` also holds each host round to 50,000 cycles, so a flag that is never released ends the test at the watchdog.
- Random tests race changes of `WEIGHT`, `QUOTA`, `WAY_MASK` and the regulators, host invalidations with range operations, and all sixteen contexts on one CU, checked by the model and the completion bound (`hunt_*_serial`, `hunt_atomic_order`; the variants that keep several atomics of a wavefront in flight fail, known issue 6).
- A release fence offered in the first cycle after the initial reset and after a reset in mid-traffic is held until the port is ready and completes (`l1_reset_first_sync`, and `tb_l1`).
- `make formal` proves the FIFO (both builds), the two arbiters, the AXI ID pool, the write-tracking FIFO and the memory ID table at small sizes with SymbiYosys, all unbounded, and covers the tracking FIFO's cases; each property is also checked as a concurrent assertion in simulation (`doc/verification.rst`).
- Every size is a parameter: `NumCu` (1 to 16) and `NumSlice` (2, 4 or 8) build reduced blocks from the same RTL.

## Measured results

Targets are the requirements' figures. Each result names the test or target that measured it; top-level figures come from `make test` at full size (16 CUs, 8 slices), unit figures from the unit benches that `make test` also runs.

| target | required | measured | measured by |
| --- | --- | --- | --- |
| L2 read bandwidth, all 16 CUs issuing random hits across the slices | at least 85% of 512 bytes per cycle | 91.9% (470.8 bytes per cycle) | `target_l2_bandwidth` |
| device-scope release of 8 dirty lines while another context releases 2,000 dirty lines at system scope against 200-cycle memory | within 150 cycles of issue | 60 cycles worst, 59.1 mean, over 61 releases | `target_release_latency` |
| the same, with the other context storing 2,000 lines at device scope | within 150 cycles | 62 cycles worst, 59.3 mean, over 94 releases | `target_release_latency_device` |
| downstream bandwidth of 16 saturating contexts at weights 1 to 4 | within 5% of the weighted share over every 20,000-cycle window | not met: first window 197.7% off its share (context 8, weight 1, at 297.7%), every context getting about a sixteenth whatever its weight; the best figure of an earlier revision was 128.8% (known issue 2) | `target_bandwidth_share` |
| the same with half of the contexts writing | within 5% | not met: first window 93.6% off its share (context 8, weight 1, at 193.6%) (known issue 2) | `target_bandwidth_share_write` |
| clock | 384 MHz on ASAP7 at the slow corner | not met, see the timing table | `make synth-unit` |

Other figures:

| what | measured | measured by |
| --- | --- | --- |
| read-only context regulated at 8 bytes per cycle | 8.00 bytes per cycle over a 20,000-cycle window; unregulated readers 20,096 bytes beside it against 20,736 alone | `regulator_read` (small) |
| write-only context regulated at 8 bytes per cycle | 8.00 bytes per cycle over a 20,000-cycle window; unregulated readers 20,480 bytes beside it against 20,736 alone (15,232 beside an unregulated writer, known issue 3) | `regulator_write` (small) |
| regulated context that also releases at system scope | 1.000 of the rate in reads and write-backs, every release within its bound | `regulator_release` (small) |
| `RATE` lowered from 8 to 2 and raised to 10 bytes per cycle in mid-traffic | 1.000, 0.998 and 1.000 of the rate | `regulator_rate_change` (small) |
| CUs and the host racing system-scope adds on one word | 192 CU and 321 host adds, 213 pairs retried, final value exact | `sysatomic_contended` (mid) |
| `model_hinv_backinval`, 15 CUs writing the lines CU 0 reloads | completion bound kept on every instruction | `model_hinv_backinval` (full, seed 9) |
| slice read hits | 0.999 of 64 bytes per cycle | `tb_l2` |
| request crossbar under saturating random reads | 0.784 of the port limit | `tb_xbar` |
| request crossbar, other contexts with one context stalled, mixed multi-beat traffic | 0.796 of the port limit | `tb_xbar` |
| same-line wake-ups of waiting slice entries | 664 expected, 664 issued, none without a line event of the entry's set | `tb_l2` |
| context 6 held at a slice with stores behind its unsent read, context 7 on the same CU | 22 stores held behind an unsent read, 1,078 cycles at most (1,705 cycles with context 6 stalled at the crossbar), 94 first beats of context 6 gave way, 103 beats of context 7 served meanwhile, every bound kept | `iso_unsent_store` (mid) |
| regulated contexts 2 to 4 at `RATE` 8 gathering beside a quota-held context | at most 5 regulated side places, 11 set-asides of the quota-held context while at the mark, every message at most 5 cycles at the head of a slice input | `slicein_side_regulated` (mid) |
| write-tracking FIFO at full size against per-context reference queues | 121,245 records left in order, 16,380 lines handed out, 19,288 markers done, 349 times full, longest release wait 13 cycles (bound 16) | `tb_l1wr_track` |
| line and branch coverage of the small and mid tests and the unit benches, after the waivers in `dv/cov/waivers.txt` | 99.8% of lines (4,780 of 4,788), 99.3% of branches (1,595 of 1,607), 14 of 14 cover points hit (target 90%) | `make coverage-report COVERAGE=1` after `make test COVERAGE=1` |
| SR-1 on a copy whose walk waits for no write-back entry allocated during it | fails: 32 releases answered before a victim's write response (mid, seed 1) | `review_sr1_victim_during_walk` |
| deliberate faults of `dv/mutants/mutants.tsv` | 26 killed (m18 and m19 by the host-round watchdog of `host_invalidate`), 1 shown equivalent by eqy (m29), 2 waived with reasons (m09, m20), 1 known survivor (m01), none timed out, in 8.7 minutes with 6 jobs | `make mutants` |
| `.ci/run` on this 8-core machine, with a `tg_l1` synthesis beside it | 21.6 minutes for lint, test and elab (the full-size testbench build 11.5, the full-size Verilator lint 14.7 and the flattened Yosys check of the reduced block 19.5 at the lower priority beside the tests), 7 seconds for the coverage report, 58 seconds for the proofs, 8.7 minutes for the mutants, and 31.5 minutes in all | `.ci/run` |

Post-synthesis timing at the slow corner, data pins only, from `make synth-unit` at full parameters (`syn/sta.tcl` writes the report):

| unit | worst setup slack | cells | macros | path |
| --- | --- | --- | --- | --- |
| `tg_l2` | +289 ps from an input, +757 ps register to register | 480,392 | 116 (32 `fakeram7_256x256`, 32 `fakeregfile_128x64`, 52 `fakeregfile_64x64`) | a configuration input through the context stall logic to `ctx_stall_o`; register to register, a side-queue request in `tg_l2_in` to its use count |
| `tg_l1` | -7,048 ps register to register | 984,559 | 249 (4 `fakeram7_256x256`, 9 `fakeregfile_128x64`, 236 `fakeregfile_64x64`) | the system-release unit's parked flags through the miss entries' reservation counts into their held flags, 197 levels (the path the `tg_l1mshr` row below no longer has) |
| `tg_l1mshr` | -169 ps from an input, +509 ps register to register | 51,855 | 42 (8 `fakeregfile_128x64`, 34 `fakeregfile_64x64`) | the output queue's group room through the sender's pick into its lock register in `tg_l1mshr_send`, over two unbuffered nets of fan-out 27 and 20 (-5,204 ps before the reservation counts were updated in parallel and the grants registered) |
| `tg_l1_pipe` | +380 ps from an input, +1,490 ps register to register | 63,458 | none | a miss entry's context through the P4 merge check to the fill-install take |
| `tg_l1wr` | +342 ps from an input, +1,084 ps register to register | 62,613 | 17 (1 `fakeregfile_128x64`, 16 `fakeregfile_64x64`) | a release-marker request to the tracking FIFO's marker-placed output |
| `tg_xbar` | -189 ps from an input, +355 ps register to register | 658,032 | 248 `fakeregfile_64x64` | a slice's context stall input through the input queue's second-flit registers |
| `tg_mem` | +511 ps from an input, +1,124 ps register to register | 106,155 | 10 `fakeregfile_64x64` | a slice's regulator ask to its grant |
| `tg_csr` | +28 ps from an input, +701 ps register to register | 133,535 | none | APB write strobes into the counter groups' registers |
| `tg_hinv` | +789 ps | 4,522 | none | a slice's acknowledgment valid to another slice's ready |
| `tg_coal`, `tg_top` | not measured | | | |

The `tg_l2` figures come from the slice with its fill buffer split into one RAM per beat, its tag state into one register file per way, its data RAM row gated per bank and the exclusive pair's read beats registered, measured flattened with `make synth-unit UNIT=tg_l2`, before its side queue grew to sixteen places and before the in-order wait of reads and atomics at allocation; those two changes have not been synthesized. The whole `tg_l1` was measured with `make synth-unit UNIT=tg_l1 SYNTH_HIERARCHICAL=1` on the L1 before its coalescer, P1 skid and reservation changes, and the `tg_l1mshr`, `tg_l1_pipe` and `tg_l1wr` rows with `make synth-unit UNIT=<module>` after them (`tg_l1wr` before); the output register's give-way and the read-cache hold of the coherence fix came later and are not timed. A `tg_coal` synthesis was stopped after an hour in technology mapping, and `make synth SYNTH_HIERARCHICAL=1` of the full `tg_top` was stopped after 90 minutes in Yosys's coarse check pass, with three unit syntheses beside it. The `tg_xbar` figures come from the two-cycle allocator before a lost proposal was replaced in the same cycle, measured with `make synth-unit UNIT=tg_xbar SYNTH_HIERARCHICAL=1`.

## Known issues

Features not built yet, targets not met or not measured, and weaknesses found by tests, reviews, proofs or reasoning, one line each with its reason:

1. The L1 step of a range flush writes through every write-cache line of the context, not only those in the range, and a store that enters an L1 write cache after that L1 has started its step stays there (a free outcome in the specification). A range step that meets a locked line retries its set at once, so a slow fill in the range spends walk slots until it lands.
2. The fairness target is not met, and two designs have been measured against it: the weighted round robin at the crossbar, L1 output, entry grants and AXI issue (128.8% off its share at best, 197.7% in the first window of the last `target_bandwidth_share` run, every context getting about a sixteenth of the read bandwidth whatever its weight), and a byte-counted deficit round robin at entry allocation and AXI issue (136.8%, not landed because `random_device_modes` small 3 then read a value the model does not allow). The binding limit is probably the slice input or the L1 miss entries, not the arbiters. In the write variant (`target_bandwidth_share_write`, known) writers share the write bandwidth about equally whatever their weight. Both tests measure one 20,000-cycle window, so a pass would not yet show every window.
3. Unregulated stores that wait for a write-back entry stay at the head of the in-order slice input and slow the other contexts: beside an unregulated writer the readers moved 15,232 bytes in a 20,000-cycle window against 20,736 alone, the writer's messages sat at the head of slice 0's input in 84% of the cycles, and the readers' reads took 36.4 cycles from the L1 to the slice and 58.5 from there to the memory request, against 4.0 and 7.0 alone. A read miss whose dirty victim belongs to its own context still charges the write-back at the port without waiting, and a miss granted while an earlier miss fetches the same line is charged without a burst (both stated in the specification). The regulator tests run one blocking reader per CU for each unregulated context, because a context is promised only one miss entry and two output places per CU and a regulated context may hold the rest.
4. A context with four atomics or `SC` with `rel` in flight on a CU takes no new instruction on that CU until one answers. An atomic line of more than eight lanes waits until its context can reserve four miss entries and has eight output-queue places, so a context stalled at the crossbar that holds shared output places delays other contexts' wide atomics.
5. An atomic of a regulated context that its regulator refuses keeps its staging buffer while it waits for tokens, so refused atomics of two regulated contexts take both buffers of a slice, and the next atomic and every request behind it in the slice input wait as long as those regulators make them (`slicein_atom_buffers_slow`, known: context 7's fences took up to 11,303 cycles against a bound of 9,037 at `RATE` 1). Setting `RATE.EN` of a context that already holds side-queue places can leave more than fifteen regulated places until they clear. The side queue's limit of fifteen regulated places rests on a count of the messages that can still arrive after the hold (eleven); `slicein_side_regulated` reached only five.
6. A read or atomic that finds an unfinished earlier read or atomic of its L1 and context on the same line waits behind it at the slice, per line rather than per word, and one that could neither fetch nor reinstall through its regulator at that moment is replayed, which holds the slice input until the earlier access ends. A load is kept off the read cache while a miss entry of its context on its line will not install, but no test counts that case yet (the four random seeds that showed a word going back in coherence order pass), and by reasoning a window remains: after such an entry has delivered newer data, the read cache can keep an older copy of the line until the probe of the newer store arrives on its own network, and a later load of the wavefront can hit it; the same holds after a device-scope acquire load that misses while the line is in the read cache. `review_dr9_misses_in_flight` (mid, seed 1) is a known failure: at most 62 AXI reads were outstanding at once, where the same test reached all 64 read IDs before the L1 and slice changes merged with it.
7. `review_dr6_fifth_release` is a known failure because the coalescer drops a context's ready bit from accepting a release until the sync unit returns its completion, so five releases of a context are never in flight together on a CU. The park row, the resume state, the store-lane and error registers of the sync request unit and the completion FIFO are kept per context; indexing them by wavefront would lift the limit.
8. Write-cache evictions, GPU probes meeting a read miss, the probe queue and read-cache misses are not visible at the ports, so the tests of those races count port-level stand-ins.
9. The reference model has no release sequences, learns store order only from loads whose value matches one store (not on words written by atomics, and at most 256 orderings per word), and checks that an atomic immediately follows the store it read only for add chains. It learns an atomic's written value only from its response, so the memory check at a system release would reject a value written by another wavefront's atomic still in flight; the random tests that run atomics give each such context its own words. The testbench's completion bound does not count a running range operation in W, so it is stricter than the specification there. No test counts a write-back that was already queued when a range flush started.
10. Timing at 384 MHz is not closed, and no layout has been routed (see the timing table). `tg_l2`, `tg_mem`, `tg_csr` and `tg_hinv` meet the clock after synthesis. The whole `tg_l1` fails by 7,048 ps on the reservation counts of its miss entries as measured before they were updated in parallel; after that change `tg_l1mshr` alone fails by 169 ps in `tg_l1mshr_send` on two unbuffered nets, and the whole `tg_l1` has not been synthesized again. The coalescer has no figure (its technology mapping ran past an hour; its ABC input is about 30 MB, driven by the 32 × 32 line matrix of 41-bit comparators and the 5,699-bit instruction registers, and the grouping stage's load enable drives about 7,000 flops), and its store-after-read check (registered line, miss-entry compare, pipeline check, room check, emit) is still one cycle across three modules. `tg_xbar` fails by 189 ps from a slice's stall input. The full `tg_top` has no figure: `make synth` with the hierarchy kept did not leave Yosys's coarse check pass in 90 minutes. The sixteen-place side queue, the in-order wait at allocation in `tg_l2mshr` (a 32 × 32 mask of earlier entries per slice and a 32-way line compare), the output register's give-way and the read-cache hold were added after the last syntheses.
11. Wide shallow FIFOs (the coalescer input queue of 2 × 5,699 bits, the L1 response and write-cache queues, the slice data response queue of 8 × 575 bits) and the `tg_l2_atq` staging requests (2 × 4,359 bits) are registers, because through the RAM wrappers they would need tens of macros with two or four rows used; the `tg_atom` lane slots (32 × 134 bits) are read in parallel. The coalescer's park and holding-queue RAMs are behind the wrapper but map to many register-file macros with few rows used. Every array that synthesis infers as a memory in `tg_l2`, `tg_mem` and `tg_csr` is behind a wrapper or at most 4,096 bits.
12. Mutant m01 survives and is listed as known: the sync unit is not ready only in the first cycle after reset, when the CU port is not ready either (`tb_l1` offers a fence then and counts no refused request). No equivalence proof exists yet, because the masking needs the coalescer, the sync request unit and the sync unit together in `tg_l1`, whose unreset data registers and RAMs start apart in a two-copy check. In `tg_l1wr_track` the walker's comparison of a read place with its context's head is never false (proved at two contexts, never seen false at sixteen), so the path that drops such a read is dead.
13. Coverage is measured at the small and mid sizes only, and tests that fail as known write no coverage data. Verilator does not instrument continuous assignments, so `tg_top`, `tg_xbar` and `tg_l1_write` have no line points and much of the datapath is unmeasured; toggle coverage is not collected. Live lines never reached: the system-release write-error path (`tg_l1_syncreq`, `tg_l1_sysrel`), the write-staging overflow count (`tg_l1mshr_wst`), four fail arms in `tg_l2_decide`, three else arms in `tg_l2_excl` and one write-error path in `tg_l2mshr`. The write-tracking FIFO and the memory ID table are proven with small formal packages in place of `tg_pkg` and `tg_mem_pkg`, which copy three functions, and the walker's progress bound is proven only at two contexts. The exclusive pairs (`tg_l2_excl`), the slice's acknowledgment gating and the crossbar order have no proof.
14. With mixed multi-beat traffic and one context stalled, the other contexts' request rate at unit level is 0.796 of the port limit (`tb_xbar`), against 0.832 with one-cycle allocation; a proposal built on a failed guess is still dropped and costs a cycle.
15. `.ci/run` is over its aim of ten minutes for lint, test and elab, and two rounds of cuts have been measured against it (46 minutes, then 14.8 on a quiet machine; 21.6 in the last run, with a synthesis beside it). The full-size testbench build takes 8.7 to 11.5 minutes and the full-size tests follow it, the flattened Yosys check of the reduced block spends about 8 CPU minutes in Yosys's `check` (65% of it in the combinational-loop search on wide cells), and the full-size Verilator lint about 4. Lint and elab run at a lower priority than the tests, so on a loaded machine they finish last. The whole run took 31.5 minutes there, over its aim of thirty, after the coverage report and the longer proofs joined it.
