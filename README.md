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
| `doc/` | `interface.rst` (ports, registers, memory model), `microarchitecture.rst`, `verification.rst`, `design_review.rst` |
| `sw/tg_regs.h` | register header for software |
| `syn/` | structural check script, OpenROAD flow configuration and constraints |

## Build and test

The test command, which `.ci/run` runs on a fresh machine, followed there by `make formal` and `make mutants`:

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on the full block (16 CUs, 8 slices) and on the reduced one (2 CUs, 2 slices). `elab` has Yosys check the design for a latch, a combinational loop, an undriven or a multiply driven net. The reduced block is checked flattened, so loops through several modules are found there. At full size every L1 and every slice is the same module, because the CU and slice numbers are ports, so the top is checked with the L1 and the slice as black boxes, and one L1 and one slice are checked at full-size parameters. `test` runs the unit benches, the three top-level testbench builds and the top-level tests in one pool of `DV_JOBS` jobs, builds first and then the longest jobs by the times in `dv/tests/times.txt`, and ends with one line `N passed, N failed`. `make formal` runs the proofs listed in `formal/proofs.txt`. `make model` runs the protocol models with rumur, outside CI.

`make mutants` runs the 30 deliberate one-line faults of `dv/mutants/mutants.tsv`, which `dv/mutants/draw.sh` drew with `shuf` across the units, half of them in control logic. Each fault is applied to its own copy of the RTL and run against the test named in its row; only a failing test or the testbench's cycle watchdog counts as a kill, never a build error or a wall-clock time-out.

## Features

Each line below is exercised by a top-level test through `tg_top` and checked against the reference model, unless it says otherwise.

- CU ports with a per-context ready vector, one line request per cycle from the coalescer, field and alignment checks with per-lane errors, and one response beat per line.
- Per-context holding queues in the coalescer: a line request takes its miss entry or write-cache line as it leaves the coalescer, and an instruction whose context has none left, or a store that must follow an unsent read of its line, waits with its context's younger instructions while the other contexts go on (`iso_divergent_hold`).
- Release-tracked, write-through and streaming modes, selected per context through `MODE`.
- L1 read cache (4 ways, 64 sets, four 32-byte banks) with hit-under-miss, a second tag copy for probes and a 32-place invalidation queue that applies one probe per cycle.
- 32 miss entries of 8 subentries with per-entry line buffers, the open and install flags, the write-status table, and a reservation and a cap per context.
- Write-combining cache of 32 lines with byte masks and read-after-write forwarding, the per-context write-tracking FIFO with release markers, and four epoch counters per context. A write-through claims its output places when its line is read out, so a context stalled at the crossbar holds back only its own write-throughs (`iso_writethrough_pass`).
- Acquire, release and fence at wavefront, workgroup, device and system scope, including store-release and atomics with acquire or release; a store-release drains the earlier loads of its context.
- Request, response and probe crossbars with weighted round robin over contexts, per-context input queues with reserved places, and credit-based probe multicast to sharer groups. Request allocation takes two cycles: each slice output registers a proposal (a context, then an input), and each input accepts one proposal in the next cycle. A proposal whose input starts another output's multi-beat message is replaced in the same cycle.
- L2 slices (16 ways, 128 sets) with sector-valid and sector-dirty masks, dirty owners, sharer groups, write-validate allocation, pseudo-LRU within the context's way mask, 32 general and reserved transaction entries, a 16-entry write-back buffer, and the same-line waits of the specification.
- Write and atomic acknowledgments gated on probe acceptance, including probes still outstanding on the line from earlier writes.
- Far atomics (add, and, or, xor, signed and unsigned min and max, swap, compare-and-swap) on 4- and 8-byte words in lane order, and LR/SC with eight reservations per slice. An atomic instruction's lanes on one line, up to all 32, leave the L1 as one message of up to eight beats and are performed as one read-modify-write in the slice, or at system scope as one exclusive pair retried as a whole (`atomlanes_device`, `atomlanes_system`).
- System-scope atomics, `LR` and `SC` performed in memory as AXI exclusive pairs after the slice writes the line back and removes it. Failed pairs are retried up to `EXCL_RETRY.LIMIT`, and `EXCL_NOMON`, `EXCL_FAIL` and AXI errors reach `lane_err`, the error log and the interrupt (`atomic_system_*`, `sysatomic_*`). The testbench memory has an exclusive monitor that can be switched off, forced exclusive failures, error injection and a host writer that breaks reservations.
- System-scope releases: every slice walks the context's dirty sets, writes the lines back and acknowledges after the write responses, including write-backs that started during the walk. System-scope stores are written through to memory.
- Host invalidations routed to the owning slice, acknowledged after write-back, invalidation and probe acceptance.
- Range flush and invalidate by context (`RANGE_*`): a flush first has every L1 write its context's write-cache lines through to the slices, then every slice walks the sets the range can reach, one step per pipeline slot, writes back the lines dirty for the context, drops clean sectors and probes their sharers. `RANGE_STATUS`, `RANGE_DONE` and the interrupt report completion after every write response and probe acceptance (`apb_range`, `range_traffic`, `range_l1_flush`).
- A device- or system-scope release waits until the older stores and atomics of its context have left the coalescer and the first pipeline stage (`range_store_fence`).
- Every atomic or `SC` with `rel` counts in `RELEASES` and `REL_LAT_*`, also with several of one context in flight (four are followed per context and CU), and every AXI SLVERR or DECERR is logged and counted once, by the slice that issued the burst (`sysatomic_release_counter`, `atomic_release_overlap`, `sysatomic_bus_errors`).
- AXI4 masters with 64 read and 64 write IDs, responses in any order, weighted round robin over contexts, and per-context token buckets. Every line burst is charged once: reads, walk and range write-backs, system-scope writes and the victim write-backs of a plain store's own context when their slice starts them, other victim and host-invalidation write-backs at the port. A refused context is held at the slice and at the crossbar, with no entry, until its level is back at zero. New `RATE`, `DEPTH` and `EN` values apply from the cycle after the APB access (`regulator_*`, `tb_tg_mem_reg`).
- The holds of a slice input for one context's sake are bounded in the specification, and each is shown and checked against the other contexts' bound (`slicein_*`): a write to a line whose ways are locked, a store that meets a system-scope atomic at memory, a refused system-scope store, and a side queue filled by a context held by its quota. A regulated context's set-aside requests never hold the other contexts.
- APB4 register file with every register, reset value and PSLVERR case of the specification, the drained flag, 48-bit counters and the error log with its interrupt.
- The reference model is itself checked by `litmus_model_check` on every load and final value of 13 litmus shapes at four scopes and three placements (4,202 cases), each expected result worked out from the memory-model rules.
- Every corner-case and review test counts from the CU, AXI and host ports how often its race took place, prints the count and fails below a stated minimum. The testbench watchdog covers every phase of a test, from reset to the final checks, and ends a test in which a request has waited 100,000 cycles.
- A release fence offered in the first cycle after the initial reset and after a reset in mid-traffic is held until the port is ready and completes (`l1_reset_first_sync`, and `tb_l1`).
- `make formal` proves the FIFO, the two arbiters and the AXI ID pool at small sizes with SymbiYosys, each property also checked as a concurrent assertion in simulation (`doc/verification.rst`).
- Every size is a parameter: `NumCu` (1 to 16) and `NumSlice` (2, 4 or 8) build reduced blocks from the same RTL.

## Measured results

Targets are the requirements' figures. Each result names the test or target that measured it; top-level figures come from `make test` at full size (16 CUs, 8 slices), unit figures from the unit benches that `make test` also runs.

| target | required | measured | measured by |
| --- | --- | --- | --- |
| L2 read bandwidth, all 16 CUs issuing random hits across the slices | at least 85% of 512 bytes per cycle | 89.8% (459.6 bytes per cycle) | `target_l2_bandwidth` |
| device-scope release of 8 dirty lines while another context releases 2,000 dirty lines at system scope against 200-cycle memory | within 150 cycles of issue | 60 cycles worst, 59.1 mean, over 61 releases | `target_release_latency` |
| the same, with the other context storing 2,000 lines at device scope | within 150 cycles | 62 cycles worst, 59.3 mean, over 94 releases | `target_release_latency_device` |
| downstream bandwidth of 16 saturating contexts at weights 1 to 4 | within 5% of the weighted share over every 20,000-cycle window | not met: first window 160.0% off its share (context 12, weight 1, at 260.0%), every context getting about a sixteenth whatever its weight; the best figure of an earlier revision was 128.8% (known issue 2) | `target_bandwidth_share` |
| the same with half of the contexts writing | within 5% | not met: first window 96.1% off its share (context 8, weight 1, at 196.1%) (known issue 2) | `target_bandwidth_share_write` |
| clock | 384 MHz on ASAP7 at the slow corner | not met, see the timing table | `make synth-unit` |

Other figures:

| what | measured | measured by |
| --- | --- | --- |
| read-only context regulated at 8 bytes per cycle | 8.00 bytes per cycle over a 20,000-cycle window; unregulated readers 20,096 bytes beside it against 20,736 alone | `regulator_read` (small) |
| write-only context regulated at 8 bytes per cycle | 8.00 bytes per cycle over a 20,000-cycle window (the readers beside it slow down, known issue 3) | `regulator_write` (small) |
| regulated context that also releases at system scope | 1.000 of the rate in reads and write-backs, every release within its bound | `regulator_release` (small) |
| `RATE` lowered from 8 to 2 and raised to 10 bytes per cycle in mid-traffic | 1.000, 0.998 and 1.000 of the rate | `regulator_rate_change` (small) |
| CUs and the host racing system-scope adds on one word | 192 CU and 320 host adds, 211 pairs retried, final value exact | `sysatomic_contended` (mid) |
| `model_hinv_backinval`, 15 CUs writing the lines CU 0 reloads | completion bound kept on every instruction | `model_hinv_backinval` (full, seed 9) |
| slice read hits | 0.999 of 64 bytes per cycle | `tb_l2` |
| request crossbar under saturating random reads | 0.784 of the port limit | `tb_xbar` |
| request crossbar, other contexts with one context stalled, mixed multi-beat traffic | 0.796 of the port limit | `tb_xbar` |
| same-line wake-ups of waiting slice entries | 739 expected, 739 issued, none without a line event of the entry's set | `tb_l2` |
| SR-1 on a copy whose walk waits for no write-back entry allocated during it | fails: 32 releases answered before a victim's write response (mid, seed 1) | `review_sr1_victim_during_walk` |
| deliberate faults of `dv/mutants/mutants.tsv` | 24 killed, 1 shown equivalent by eqy (m29), 2 waived with reasons (m09, m20), 1 known survivor (m01) and 2 known time-outs (m18, m19), in 13.5 minutes with 6 jobs | `make mutants` |
| `.ci/run` on this 8-core machine, with a synthesis run beside it | 14.8 minutes for lint, test and elab (the full-size testbench build alone takes 8.7), 10 seconds for the proofs, and 25.5 minutes in all with the mutants (m03 timed out in that run; the write-cache bench now stops at its 1,000th failed check and the rerun of `make mutants` in the row above kills it) | `.ci/run` |

Post-synthesis timing at the slow corner, data pins only, from `make synth-unit` at full parameters (`syn/sta.tcl` writes the report):

| unit | worst setup slack | cells | macros | path |
| --- | --- | --- | --- | --- |
| `tg_l2` | -5,681 ps register to register | 476,807 | 111 (32 `fakeram7_256x256`, 27 `fakeregfile_128x64`, 52 `fakeregfile_64x64`) | the fill beat's registered number decoded into the fill buffer's write mask, one gate driving 256 macro pins before any buffering |
| `tg_xbar` | -189 ps from an input, +355 ps register to register | 658,032 | 248 `fakeregfile_64x64` | a slice's context stall input through the input queue's second-flit registers |
| `tg_mem` | +511 ps from an input, +1,124 ps register to register | 106,155 | 10 `fakeregfile_64x64` | a slice's regulator ask to its grant |
| `tg_csr` | +28 ps from an input, +701 ps register to register | 133,535 | none | APB write strobes into the counter groups' registers |
| `tg_hinv` | +789 ps | 4,522 | none | a slice's acknowledgment valid to another slice's ready |
| `tg_l1`, `tg_top` | not measured | | | |

The `tg_l2` figures come from the slice with its tag update and fill beat registered (the pseudo-LRU path of the earlier run, -3,365 ps, is gone), before the stage split and the regulator changes. The `tg_xbar` figures come from the two-cycle allocator before a lost proposal was replaced in the same cycle, measured with `make synth-unit UNIT=tg_xbar SYNTH_HIERARCHICAL=1`, which keeps the crossbar's submodules apart so that technology mapping finishes in about two and a half hours. Three `tg_l1` syntheses stopped in technology mapping: one after more than two hours, two killed for memory while full-size simulations ran beside them.

## Known issues

Features not built yet, targets not met or not measured, and weaknesses found by tests, reviews, proofs or reasoning, one line each with its reason:

1. The L1 step of a range flush writes through every write-cache line of the context, not only those in the range, and a store that enters an L1 write cache after that L1 has started its step stays there (a free outcome in the specification). A range step that meets a locked line retries its set at once, so a slow fill in the range spends walk slots until it lands.
2. The fairness target is not met, and two designs have been measured against it: the weighted round robin at the crossbar, L1 output, entry grants and AXI issue (128.8% off its share at best, 160.0% in the first window of today's `target_bandwidth_share`, every context getting about a sixteenth of the read bandwidth whatever its weight), and a byte-counted deficit round robin at entry allocation and AXI issue (136.8%, not landed because `random_device_modes` small 3 then read a value the model does not allow). The binding limit is probably the slice input or the L1 miss entries, not the arbiters. In the write variant (`target_bandwidth_share_write`, known) writers share the write bandwidth about equally whatever their weight. Both tests measure one 20,000-cycle window, so a pass would not yet show every window.
3. A write-only context is held to its rate (8.00 bytes per cycle against a `RATE` of 8), but the unregulated readers beside it slow down: context 5 moved 17,024 bytes in a 20,000-cycle window against 20,736 alone (`regulator_write`, known); the cause is not found. Unregulated stores that wait for a write-back entry stay at the head of the in-order slice input and slow the other contexts in the same way (15,232 bytes beside an unregulated writer). A read miss whose dirty victim belongs to its own context still charges the write-back at the port without waiting, and a miss granted while an earlier miss fetches the same line is charged without a burst (both stated in the specification). The regulator tests run one blocking reader per CU for each unregulated context, because a context is promised only one miss entry and two output places per CU and a regulated context may hold the rest.
4. A context with four atomics or `SC` with `rel` in flight on a CU takes no new instruction on that CU until one answers. An atomic line of more than eight lanes waits until its context can reserve four miss entries and has eight output-queue places, so a context stalled at the crossbar that holds shared output places delays other contexts' wide atomics.
5. A slice input can still be held for a context's sake beyond the synchronization bound: a system-scope store refused by its regulator holds the input until that context's level is back at zero, and a request that must move aside while regulated contexts hold all eight side-queue places waits for one of them to get its entry, one line per `128 * 64 / RATE` cycles. Two system-scope atomics at memory take both staging buffers of a slice.
6. `iso_unsent_store` (mid, seed 1) is a known failure that shows a coupling in the L1: the output register keeps a flit of a context whose crossbar ready bit dropped after the flit was chosen, so while context 6 is held at a slice by its quota and regulator, context 7 on the same CU sends nothing, and one of its device releases took 2,079 cycles against a bound of 698. The test's stores also waited behind an unsent read for 6 cycles at most, against the 200 it needs.
7. `range_store_fence` on the reduced build (seed 2) is a known failure because no fence met an older store in P1 there; the mid run reaches the case 12 times. `review_dr6_fifth_release` is a known failure because the L1 holds a context's ready bit low while one of its releases is in flight, so five releases of a context are never in flight together on a CU.
8. Write-cache evictions, GPU probes meeting a read miss, the probe queue and read-cache misses are not visible at the ports, so the tests of those races count port-level stand-ins.
9. The reference model has no release sequences, learns store order only from loads whose value matches one store (not on words written by atomics, and at most 256 orderings per word), and checks that an atomic immediately follows the store it read only for add chains.
10. Timing at 384 MHz is not closed, and no layout has been routed (see the timing table). `tg_l2` fails on the fill buffer's write mask, decoded from a registered beat and driving 256 macro pins without buffering at synthesis; the decoded mask should be registered per column. The exclusive pair's data register in `tg_l2_excl` is loaded straight from the memory read response, the same kind of input fan-out. By reading, the longest paths of `tg_l1` are the coalescer's grouping stage (lowest lane, line select, miss-entry compare, room check, emit, queue pop) and the ready chain from P4 back to the coalescer; `tg_l1` synthesis has not finished in three runs (technology mapping stopped for time and twice for memory).
11. Wide shallow FIFOs (the coalescer input queue of 2 × 5,699 bits, the L1 response and write-cache queues, the slice data response queue of 8 × 575 bits) and the `tg_l2_atq` staging requests (2 × 4,359 bits) are registers, because through the RAM wrappers they would need tens of macros with two or four rows used; the `tg_atom` lane slots (32 × 134 bits) are read in parallel. The coalescer's park and holding-queue RAMs are behind the wrapper but map to many register-file macros with few rows used. Every array that synthesis infers as a memory in `tg_l2`, `tg_mem` and `tg_csr` is behind a wrapper or at most 4,096 bits.
12. Mutant m01 survives and is listed as known: the sync unit is not ready only in the first cycle after reset, when the CU port is not ready either, so no request can reach it (`tb_l1` offers a fence in that cycle after each reset and counts no refused request). Under m18 and m19 the small `host_invalidate` test neither passes nor reaches its cycle watchdog within the run's time limit, because the readers poll a flag that is never released and the reference model's load check grows slower with every load, so the simulation crawls long before the watchdog's 100,000-cycle wait limit. m30 is now ended by the reset phase's watchdog.
13. The `coverage` target is not built yet. The RAM build of `tg_fifo` is proven only to depth 12, which does not reach pointer wrap-around, and the write-tracking FIFO is not proven.
14. With mixed multi-beat traffic and one context stalled, the other contexts' request rate at unit level is 0.796 of the port limit (`tb_xbar`), against 0.832 with one-cycle allocation; a proposal built on a failed guess is still dropped and costs a cycle.
15. `.ci/run` is over its aim of ten minutes for lint, test and elab: it took 14.8 minutes here, of which the full-size testbench build takes 8.7 and the flattened Yosys check of the reduced block 8.3 beside it. The whole run with the proofs and the mutants took 25.5 minutes, within its aim of thirty.
