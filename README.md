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
| `doc/` | `interface.rst` (ports, registers, memory model), `design_review.rst` |
| `sw/tg_regs.h` | register header for software |
| `syn/` | structural check script, OpenROAD flow configuration and constraints |

## Build and test

The test command, which `.ci/run` runs on a fresh machine, followed there by `make mutants`:

```
make lint elab test
```

`lint` runs Verilator `-Wall` and slang on the full block (16 CUs, 8 slices) and on the reduced one (2 CUs, 2 slices). `elab` has Yosys check the design for a latch, a combinational loop, an undriven or a multiply driven net. The reduced block is checked flattened, so loops through several modules are found there. At full size every L1 and every slice is the same module, because the CU and slice numbers are ports, so the top is checked with the L1 and the slice as black boxes, and one L1 and one slice are checked at full-size parameters. `test` runs the unit benches and then the top-level suite, and ends with one line `N passed, N failed`. `make model` runs the protocol models with rumur, outside CI.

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
- Request, response and probe crossbars with weighted round robin over contexts, per-context input queues with reserved places, and credit-based probe multicast to sharer groups. Request allocation takes two cycles: each slice output registers a proposal (a context, then an input), and each input accepts one proposal in the next cycle.
- L2 slices (16 ways, 128 sets) with sector-valid and sector-dirty masks, dirty owners, sharer groups, write-validate allocation, pseudo-LRU within the context's way mask, 32 general and reserved transaction entries, a 16-entry write-back buffer, and the same-line waits of the specification.
- Write and atomic acknowledgments gated on probe acceptance, including probes still outstanding on the line from earlier writes.
- Far atomics (add, and, or, xor, signed and unsigned min and max, swap, compare-and-swap) on 4- and 8-byte words in lane order, and LR/SC with eight reservations per slice.
- System-scope atomics, `LR` and `SC` performed in memory as AXI exclusive pairs after the slice writes the line back and removes it. Failed pairs are retried up to `EXCL_RETRY.LIMIT`, and `EXCL_NOMON`, `EXCL_FAIL` and AXI errors reach `lane_err`, the error log and the interrupt (`atomic_system_*`, `sysatomic_*`). The testbench memory has an exclusive monitor that can be switched off, forced exclusive failures, error injection and a host writer that breaks reservations.
- System-scope releases: every slice walks the context's dirty sets, writes the lines back and acknowledges after the write responses, including write-backs that started during the walk. System-scope stores are written through to memory.
- Host invalidations routed to the owning slice, acknowledged after write-back, invalidation and probe acceptance.
- Range flush and invalidate by context (`RANGE_*`): a flush first has every L1 write its context's write-cache lines through to the slices, then every slice walks the sets the range can reach, one step per pipeline slot, writes back the lines dirty for the context, drops clean sectors and probes their sharers. `RANGE_STATUS`, `RANGE_DONE` and the interrupt report completion after every write response and probe acceptance (`apb_range`, `range_traffic`, `range_l1_flush`).
- A device- or system-scope release waits until the older stores and atomics of its context have left the coalescer and the first pipeline stage (`range_store_fence`).
- An atomic or `SC` with `rel` counts in `RELEASES` and `REL_LAT_*`, and every AXI SLVERR or DECERR is logged and counted once, by the slice that issued the burst (`sysatomic_release_counter`, `sysatomic_bus_errors`).
- AXI4 masters with 64 read and 64 write IDs, responses in any order, weighted round robin over contexts, and per-context token buckets. Every line burst is charged once: reads, walk and range write-backs and system-scope writes when their slice starts them, victim and host-invalidation write-backs at the port. New `RATE`, `DEPTH` and `EN` values apply from the cycle after the APB access (`regulator_*`, `tb_tg_mem_reg`).
- APB4 register file with every register, reset value and PSLVERR case of the specification, the drained flag, 48-bit counters and the error log with its interrupt.
- The reference model is itself checked by `litmus_model_check` on every load and final value of 13 litmus shapes at four scopes and three placements (4,202 cases), each expected result worked out from the memory-model rules.
- Every corner-case and review test counts from the CU, AXI and host ports how often its race took place, prints the count and fails below a stated minimum.
- Every size is a parameter: `NumCu` (1 to 16) and `NumSlice` (2, 4 or 8) build reduced blocks from the same RTL.

## Measured results

Targets are the requirements' figures. Each result names the test or target that measured it; top-level figures come from `make test` at full size (16 CUs, 8 slices), unit figures from the unit benches that `make test` also runs.

| target | required | measured | measured by |
| --- | --- | --- | --- |
| L2 read bandwidth, all 16 CUs issuing random hits across the slices | at least 85% of 512 bytes per cycle | 89.8% (459.6 bytes per cycle) | `target_l2_bandwidth` |
| device-scope release of 8 dirty lines while another context releases 2,000 dirty lines at system scope against 200-cycle memory | within 150 cycles of issue | 60 cycles worst, 59.1 mean, over 61 releases | `target_release_latency` |
| the same, with the other context storing 2,000 lines at device scope | within 150 cycles | 62 cycles worst, 59.3 mean, over 94 releases | `target_release_latency_device` |
| downstream bandwidth of 16 saturating contexts at weights 1 to 4 | within 5% of the weighted share over every 20,000-cycle window | not met: worst window 128.8% off its share (context 0, weight 1, at 228.8%), every context getting about a sixteenth whatever its weight (known issue 3) | `target_bandwidth_share` |
| the same with half of the contexts writing | within 5% | not met (known issue 3) | `target_bandwidth_share_write` |
| clock | 384 MHz on ASAP7 at the slow corner | not met, see the timing table | `make synth-unit` |

Other figures:

| what | measured | measured by |
| --- | --- | --- |
| read-only context regulated at 8 bytes per cycle | 8.00 bytes per cycle over a 20,000-cycle window | `regulator_read` (small) |
| `RATE` lowered from 8 to 2 and raised to 10 bytes per cycle in mid-traffic | 1.000, 0.998 and 1.000 of the rate | `regulator_rate_change` (small) |
| CUs and the host racing system-scope adds on one word | 192 CU and 320 host adds, 211 pairs retried, final value exact | `sysatomic_contended` (mid) |
| `model_hinv_backinval`, 15 CUs writing the lines CU 0 reloads | completion bound kept on every instruction | `model_hinv_backinval` (full, seed 9) |
| slice read hits | 0.999 of 64 bytes per cycle | `tb_l2` |
| request crossbar under saturating random reads | 0.791 of the port limit | `tb_xbar` |
| deliberate faults of `dv/mutants/mutants.tsv` | 22 killed, 1 shown equivalent by eqy (m29), 2 waived with reasons (m09, m20), 2 known survivors (m01, m08) and 3 known time-outs (m18, m19, m30) | `make mutants` |
| `.ci/run` on this 8-core machine, with two synthesis runs beside it | 30.5 minutes for lint, test and elab, and 17 minutes for the mutants | `.ci/run` |

Post-synthesis timing at the slow corner, data pins only, from `make synth-unit` at full parameters:

| unit | worst setup slack | cells | macros | path |
| --- | --- | --- | --- | --- |
| `tg_l2` | -3,365 ps register to register, -6,367 ps from an input | 437,947 | 111 | the pseudo-LRU update from the victim way into 1,920 flops (34 levels), and the fill data input fanning out to every column's write mask of the fill RAM before any buffering |
| `tg_xbar` | -913 ps | | | the weighted choice over 16 contexts and the choice over 16 inputs in one stage, before the allocation was split over two cycles; the two-cycle allocator has not been timed |
| `tg_mem` | +711 ps | | | before the regulator changes |
| `tg_csr` | +39 ps | | | before the range registers were connected |
| `tg_l1`, `tg_hinv`, `tg_top` | not measured | | | |

The `tg_l2` figures come from a revision of the slice before its exclusive-pair, range and regulator logic was added, synthesized with `SYNTH_MEMORY_MAX_BITS` raised to 65,536 because its slice response queue was then inferred as a 4,600-bit memory. Two `tg_l1` syntheses stopped in technology mapping, the first killed for memory while full-size simulations ran beside it, and the synthesis of the two-cycle crossbar allocator had not finished technology mapping after two and a half hours.

## Known issues

Features not built yet, targets not met or not measured, and weaknesses found by tests, reviews or reasoning, one line each with its reason:

1. The L1 step of a range flush writes through every write-cache line of the context, not only those in the range, and a store that enters an L1 write cache after that L1 has started its step stays there (a free outcome in the specification). A range step that meets a locked line retries its set at once, so a slow fill in the range spends walk slots until it lands.
2. An atomic instruction with more than eight lanes on one line leaves the L1 as several messages, so at system scope it is performed as several exclusive pairs rather than one, which the specification forbids. No test covers it.
3. The fairness target is not met (`target_bandwidth_share` and `target_bandwidth_share_write` are known failures, see the results table, and the write variant can run past the runner's 600-second limit). Byte-counted deficit round robin at entry allocation and AXI issue was built and measured and left every context at about a sixteenth of the bandwidth (worst window 136.8% off its share), so the binding limit is elsewhere, probably the slice input or the L1 miss entries. It did not land because `random_device_modes` (small, seed 3) then read a value the model does not allow. In the write variant two weight-1 writers got no write bandwidth at all.
4. The regulators hold a read-only context to its rate (`regulator_read`, `regulator_rate_change`), but not a write-only one (`regulator_write`, known: 13.86 bytes per cycle against a `RATE` of 8), because plain stores take no transaction entry and victim write-backs never wait. Held misses of a regulated context also slow the unregulated ones: context 9 moved 19,456 bytes in a window beside a context held at 8 bytes per cycle, against 27,520 beside it unregulated (`regulator_read`, known).
5. Only one atomic or `SC` with `rel` per context and CU is tracked for `RELEASES`; if a second one starts before the first has responded, the first is not counted.
6. A slice input can still be held for a context's sake: a store that reaches a slice while a system-scope atomic of its line is at memory replays there until the pair ends, with the requests behind it, for up to (2 + 2 × `LIMIT`) memory round trips; two system-scope atomics at memory hold both staging buffers of the slice for as long; and a replaying write or a full side queue can hold the input for up to a fill latency.
7. `iso_writethrough_pass` (mid, seed 1) is a known failure: no write-through of context 5 passed a stalled line of context 4. It passed before the crossbar, regulator and atomic changes joined the L1 ones, and the cause is not found. `iso_unsent_store` is a known failure because its scenario holds a store behind an unsent read for only 8 cycles, so it does not yet show another context completing meanwhile.
8. `range_store_fence` on the reduced build (seed 2) is a known failure because no fence met an older store in P1 there; the mid run reaches the case 12 times. `review_dr6_fifth_release` is a known failure: the CU port took no instruction of a context while one of its releases was in flight (seed 2, cu0 ctx2, cycles 34 to 118), so five releases are never in flight together. `review_sr3_second_write_probes_pending` is a known failure because its race took place in 1 of 8 rounds, 4 needed.
9. Write-cache evictions, GPU probes meeting a read miss, the probe queue and read-cache misses are not visible at the ports, so the tests of those races count port-level stand-ins. `review_sr1_victim_during_walk` shows victims evicted during a walk, but it also passes on a copy of the design whose walk does not wait for them, so it does not detect that fault.
10. The reference model has no release sequences, learns store order only from loads whose value matches one store (not on words written by atomics, and at most 256 orderings per word), and checks that an atomic immediately follows the store it read only for add chains.
11. Timing at 384 MHz is not closed, and no layout has been routed. See the timing table.
12. Wide shallow FIFOs (the coalescer input queue of 2 × 5,699 bits, the L1 response and write-cache queues, the slice data response queue) are packed registers, because through the RAM wrappers they would need tens of macros with two or four rows used. The coalescer's park and holding-queue RAMs are behind the wrapper but map to many register-file macros with few rows used. Arrays in `tg_l2`, `tg_mem` and `tg_csr` have not been checked against the 4,096-bit limit of the flow.
13. `tg_l1.sv` (1,199 lines), `tg_l2.sv` (1,803), `tg_l1mshr.sv`, `tg_l2mshr.sv` and `tg_l1wr.sv` are past the 600-line guide and should be split.
14. Yosys warns about variables inside clocked blocks without a reset value (temporaries in `tg_l2mshr`, `tg_l2_wb` and `tg_csr_stats`); they are not latches, but they should move out of the clocked blocks.
15. Mutants m01 and m08 survive their tests and are listed as known in the table: m01 shows only when a sync request arrives in the first cycle after reset, and m08 costs only spurious wake-ups. Under m18, m19 and m30 the small `host_invalidate` and `reset_mid_traffic` tests neither pass nor reach their cycle watchdog within the run's time limit.
16. The `coverage` and `formal` targets are not built yet.
17. `make lint-macros` fails on duplicate module declarations, because `rtl/tg_top.f` already lists the macro wrapper files that the target adds again.
18. With mixed multi-beat traffic and one context stalled, the other contexts' request rate at unit level fell from 0.832 to 0.762 of the port limit when the request allocation was split over two cycles (`tb_xbar`). A proposal to an input that another output has just locked is dropped and costs a cycle.
19. `.ci/run` is over its time aims of ten minutes for lint, test and elab and thirty for the whole run: it took 30.5 and 48 minutes here. Most of the first part goes to the full-size simulations (the two bandwidth-share runs take 500 and 600 seconds) and the three Verilator builds of the top-level testbench.
