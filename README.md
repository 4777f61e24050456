# Arneb-ATTN

Arneb-ATTN is a decode-attention engine with a paged key-value cache for models
that mix sliding-window layers (with a few permanent sink tokens) and global
layers. It serves 256 sequences at head dimension 128, with 2,048 BF16/FP8
multiply-accumulators, local and global page pools of up to 65,536 pages each,
and 51.2 GB/s of KV read bandwidth at 400 MHz in the ASAP7 reference flow.

Each job is one decode step of one sequence, layer and KV head. The host posts
jobs and control commands on four submission rings in device memory, and the
engine writes BF16 outputs and completion records back to memory. Softmax
scales, windows and pool sizes change in operation through epoch-based commits,
without draining the batch. A window change keeps the pages that are resident
and moves them to their slots under the new ring length in the background.

The ports, registers, memory formats and rules are given in the Arneb-ATTN
interface specification (`doc/interface.rst`), from which the testbench and the
reference model are written. The design review, with the test that covers each
finding, is in `doc/design_review.rst`. Software sees the block through the
register header `sw/arn_regs.h`.

## Block diagram

```
   s_axil                                              irq_ring[3:0], irq_error
     |                                                           ^
     v                                                           |
+---------+  snapshots, commits  +---------------------------------------+
| arn_csr |--------------------->|                arn_cmd                |<-- descriptors
+---------+                      |      rings, admission, job slots      |
                                 +---------------------------------------+
                                     |  jobs in dispatch order
                                     v
+-----------+      pages        +--------+  page list   +---------+
| arn_alloc |<----------------->| arn_bt |------------->| arn_fch |<-- page reads
+-----------+                   +--------+              +---------+
      ^                             |                     ^     |
      | frees                       | append         gate |     | staging slots
      v                             v                     |     v
+-----------+                  +---------+                |  +--------+   +---------+   +--------+
|  arn_hz   |                  | arn_app |----------------+  | arn_qk |-->| arn_smx |-->| arn_pv |
+-----------+                  +---------+                   +--------+   +---------+   +--------+
 pages with reads                   |                                         |             |
 in flight (bt registers,           v                                partials |             | accumulators
 fch retires)                 K and V appends                                 v             v
                                                                         +------------------------+
                                                                         |        arn_mrg         |--> outputs, records
                                                                         +------------------------+
```

Jobs flow from `arn_cmd` through `arn_bt` (page lists), `arn_fch` (KV reads
into the staging buffer), `arn_qk` (scores), `arn_smx` (softmax), `arn_pv`
(value accumulation) and `arn_mrg` (merge, output and completion record).
`arn_app` appends the new token and gates reads of rows that are being written.
`arn_alloc` keeps the free page stacks and reference counts, and `arn_hz` holds
back the reuse of a page until its reads have landed. Descriptors, block tables,
queries, new K and V, outputs and records share `m_axi_sys`. Page reads and
appends use `m_axi_kv0` and `m_axi_kv1`.

## Features

- All eleven units at the top level, through the final ports and unit interfaces:
  register access with byte strobes, the shadow configuration bank and COMMIT with
  its acknowledgement record, four submission rings with weighted round-robin
  fetch, admission with RETRY, OPEN with an initial length, JOB, CLOSE, ABORT,
  FORK, and completion records written only after their data's write responses
- Global and local (sliding-window) layers, with sink tokens, ring block tables
  indexed by page number modulo the ring length, the window slide with deferred
  frees, and local-page reservations with the committed count
- BF16 and FP8 E4M3 KV pages side by side, with per-KV-head scales, FP8
  conversion of the new K and V on append, and exact FP8 subnormals
- One or two passes for 1 to 16 query heads, the 512-entry translation cache,
  the append of the new token with the read gate, page reads on both KV ports
  with interleaved read beats, and staging slots handed to compute in the order
  their data lands, with page partials merged in that order
- FORK with copy-on-write of a shared tail page, and ABORT that cancels the
  sequence's jobs in flight
- Error statuses, faulted sequences, the error log and the interrupts, and the
  ring halt on a descriptor read error or a completion-record write error, with
  RING_CTRL.RESET to restart the ring
- Reconfiguration in operation: a COMMIT that changes a local layer's window
  holds its flip until no OPEN, FORK, CLOSE or ABORT is in progress, reserves a
  grow for every open sequence (or completes with RETRY), and flips. Each ring is
  then remapped forward to its new length, a grow by the first job that meets it
  and a shrink by a background walker that starts once the old epoch has drained
  and pauses inside long rings for other tables' jobs. POOL_RESIZE moves free
  pages between the pools at its flip and their IDs in the background.
  `STATUS.REMAP_BUSY` is set while rings are being remapped.

Every feature of the interface specification is built in this release. Where
the RTL differs from the specification, the difference is in the known issues
below.

## Results

Each figure below was measured by the make target named beside it, on the
simulation configuration (pools of 2,048 pages, every other size at its
default). The `make test` figures come from its Verilator runs in a rehearsal of
`.ci/run` on this release's final tree. The `make sim-top_perf_long` figure was
measured on an earlier release and was not rerun. The requirement's latency case is a local job with one sink page and
128 window tokens (S = 4, W = 128, t = 160 or 161, 8 heads) at 200-cycle read
and write-response latency. A global job of the same size (161 keys) is measured
beside it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Latency of the local case, doorbell to the record's last W beat, BF16, warm and cold translation cache | at most 1,500 cycles | 1,391 warm, 1,600 cold (missed), 1,596 and 1,805 to the interrupt. The cold case evicts the job's table lines first and checks the table read on `m_axi_sys` | `make test` (`test_local_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,302 warm, 1,356 and 1,357 cold (in `top_fp8` and `top_local`) | `make test` (`test_fp8_latency_local_warm`, `_cold`) |
| Latency of a global job of 161 keys, BF16, warm and cold | at most 1,500 cycles | 1,500 warm, 1,711 cold (missed), 1,705 and 1,916 to the interrupt | `make test` (`test_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,291 warm, 1,407 cold | `make test` (`test_fp8_latency_warm`, `_cold`) |
| Outputs within 1 BF16 ulp or 2^-12 of max \|V\| | at least 99.9% | every checked job of `make test` meets it (a test fails on any job below 99.9% or with an output beyond 4 units), and every accuracy summary of the run gives 100% | `make test` |
| Worst output error | at most 4 ulps | 0.50 ulp, the largest of every accuracy summary of the run | `make test` |
| KV read utilization, FP8 decode of 32 sequences (16 local with W = 1,024 and S = 4, 16 global up to t = 4,093), read latency 100 to 400 cycles, 10% backpressure | at least 85% of 128 B/cycle | 90.0% (115.2 B/cycle) | `make sim-top_perf_long` (`test_kv_rate_full`) |
| The same, 6 sequences and 12 jobs | at least 85% of 128 B/cycle | 89.9% (115.0 B/cycle) | `make test` (`test_kv_rate_short`) |
| Commit acknowledgement after the last old-epoch job | at most 256 cycles | 18 cycles idle, 10 to 54 cycles behind old-epoch jobs and under output traffic on the other rings | `make test` (`test_commit_ack_idle`, `test_commit_ack_output_traffic`) |
| Acknowledgement of each kind of epoch change behind old-epoch jobs on three rings | at most 256 cycles | scale COMMIT 10, POOL_RESIZE to global 22 and to local 21, window grow 12, window shrink 10 cycles (45 to 72 cycles to the record's B response) | `make test` (`test_r11_ack_every_change`) |
| Dispatch bubble of a commit for other sequences | none | 0 cycles against the same traffic with a NOP in place of the COMMIT | `make test` (`test_commit_no_bubble`) |
| Dispatch bubble of a window shrink and of a POOL_RESIZE | none | 0 cycles for both against a NOP, 18 of 21 jobs of the other rings dispatched while the change waited 3,966 cycles | `make test` (`test_resize_no_bubble`) |
| Other sequences' jobs while a shrink of W = 8,192 to 128 is remapped (S5) | no bubble | doorbell to the new K or V read at most 79 cycles during the remap against 99 before the COMMIT, doorbell to record at most 696 cycles against 506 | `make test` (`test_s5_shrink_bubble`) |
| Time a copy-on-write adds to its job (8 heads, 31-row tail page, 200-cycle latency) | no target | BF16 1,945 against 1,311 cycles without the FORK (+634), FP8 1,743 against 1,330 (+413); every copy read within 14 cycles of the first, on both KV ports | `make test` (`test_cow_timing_bf16`, `_fp8`) |

The specification's section "Performance targets" says how each figure is
measured at the ports. With 10% of cycles paused on the KV read ports, the ports
themselves carry at most 115.2 B/cycle, so the read-rate figure is at that
ceiling.

The random suites (`top_random_404` to `top_random_909`, one a full seed,
`top_random_global` and `top_random_union`, in `make test`, all run by `make
sim-top_random`) run three fixed seeds of a global BF16 mix and five of the
full mix over all four rings: global and local
layers in BF16 and FP8, OPEN with and without history, JOB, CLOSE, ABORT with
jobs in flight, FORK with copy-on-write, scale, FP8 and window COMMITs,
POOL_RESIZE and injected error responses, under random latency, pauses and
interleaved read beats. Every record and output is checked against the
reference model, and page conservation through the registers and the tables at
the end. Each seed logs the commands it posted and the cases it reached (a window
COMMIT that ends in RETRY, a shrink that releases ring pages, FORK and CLOSE of
busy sequences, append, block-table, descriptor and record errors, and an ABORT
whose job in flight meets the fault of its sequence or is turned away). The last
test of the module, `test_random_union_of_seeds`, fails unless the seeds together
posted every command of each mix and reached every case.

The top-level tests sample the cover points of the test plan with
cocotb-coverage (opcodes, statuses, rings, head counts, positions and page
counts, layer kinds by format, sink and window cases, control commands with
each status they can return, epoch changes, copy-on-write, the late page,
ABORT with jobs in flight, remap alongside other layers' jobs, injected errors
by target, FP8 head counts, passes and landing order) and write them to
`coverage.xml` beside the results. `make coverage` merges the files of every
suite and fails on any bin that no suite hit. `dv/top/README.rst` lists the
cover points and where each is sampled.

`make mutants` runs the drawn mutants of `dv/mutants.tsv` (deliberate test bugs,
each applied to a copy of the tree) for the units listed in the Makefile's
`MUTANT_UNITS`. The table has 30 rows. Three rows whose lines were rewritten or
moved to another file (mutant 16 went with the row decode of `arn_pv` into
`arn_pv_dec.sv`), and two rows that did not build, were moved to
`dv/mutants_removed.tsv`, and rows were drawn in their place. Mutant 35, drawn
for mutant 16 by `python3 dv/scripts/mutants.py draw --count 1 --seed split`,
changes the exponent of a subnormal BF16 value in the append's FP8 conversion.
It survived top:smoke, which appends no such value, so its row names
`top_fp8:test_fp8_append_corners` (a row's test may name a suite and a test
filter), which appends BF16 subnormals to FP8 layers and compares the stored
bytes. That test kills it (`python3 dv/scripts/mutants.py run --ids 35`, 92 s).
All 30 rows run in CI. Each row names the test that kills it, a suite with a
test filter where one test of the suite is enough, and the unmutated tree runs
once a suite against the union of those tests first, so that no mutant result
counts if the design already fails one of them. The per-row tests were read off
a run against the smoke set (`make mutants MUTANT_JOBS=4` on a loaded machine,
before the rows named single tests). In that run mutant 19 (the fill length of
the table cache's line reads) survived the smoke set, and a run of the mutated
copy killed it with `test_s2_interleaved_read_beats`. Its row now names the
shorter `test_s2_interleaved_sys_beats`, which kills it too
(`python3 dv/scripts/mutants.py run --ids 19`, 112 s). Seven rows survive
their tests and are proved equivalent (four by eqy, three that change only a
reset value by the sequential miter of `dv/scripts/reset_miter.py`, because
eqy's proof treats two reset values as equal, with the proof files in
`dv/mutant_proofs/`), and one survives and is waived with its reason
(`dv/mutant_waivers.txt`): mutant 34 of `arn_csr` only changes the order in
which changed scale entries are copied into the new shadow, which the
specification leaves free. `arn_hz`, `arn_fch` and `arn_smx` drew no row.
The eqy proofs run their partitions side by side (`eqy -j` with one job a
core). The proof of mutant 32 has 6,427 partitions, and with eight jobs it took
16.6 minutes on a machine loaded by other work (37 minutes of process time),
where the same proof with one job at a time had finished 608 partitions 18
minutes after it started.

Line and branch coverage comes from `make coverage`, which runs every suite of
`make test` on Verilator from a random start with assertions on and counts the
shipped RTL in `rtl/units`, `rtl/common`, `rtl/top` and `rtl/pkg`. The goal is
90% of the line points and of the branch points, and `dv/coverage_exclusions.txt`
holds no exclusion. The rehearsal of `.ci/run` below, on this release's final
RTL, reached 91.3% of the line points (3,232 of 3,540) and 94.7% of the branch
points (4,533 of 4,786) of those four folders, and hit all 310 cover-point bins,
with none listed as a known miss. The random mix reaches the bins that its draw
alone missed through the commands that each full seed posts on purpose at its
end. A bin listed in `dv/known_issues.txt` as `cover.POINT[BIN]` with its reason
is reported as a known miss and does not fail the target.

`make formal` runs the SymbiYosys proofs of `formal/` at small sizes. Each proof
must end in a pass, so a failed or undecided proof, or a missing tool, fails the
target. The proofs are unbounded unless the table says otherwise.

| Proof | Unit and size | What it shows | Method |
|---|---|---|---|
| `alloc_hz_prove` | `arn_alloc` with `arn_hz`, 8 pages (`POOL_PAGES` = 8, pool sizes of any split up to 8 pages), 2 tracker entries, 2 sequences | Page conservation: every page is on a free stack, on its way back to one (free FIFO, deferred in the tracker, tracker output) or held by references, exactly once, its stored count is the number of references less one, and each pool's free count matches. No reuse in flight: an allocation pops only a page with no references and no registered read that has not retired. | k-induction, depth 1, with the 99 invariant assertions of `formal/alloc_hz/arn_alloc_hz_fv_inv.svh` |
| `alloc_hz_cover` | the same | An allocation, a release of a deferred free, a local allocation under a reservation and a return to the local stack are reached | cover, 21 cycles |
| `wrr_prove` | `arn_cmd_wrr`, 4 rings, any weights | While a ring requests and the weights in use stay unchanged, the other rings are granted at most twice the sum of their turns per round (a weight of 0 counts as 1) before it, so at most 90 grants with every weight at 15 | k-induction, depth 4 |
| `ready_prove` | `arn_fch_ready`, 4 slots, 2 queued end markers, up to 3 words a slot | Each allocated slot is handed to compute exactly once, after all its words have landed and within its own pass. End markers leave in pass order and only after every slot of their pass. | PDR |
| `ready_cover` | the same | Two passes with slots are handed over | cover, 16 cycles |
| `freelist_prove` | `arn_fch_freelist`, 4 slots | Exclusive ownership: a staging slot is handed out only while no owner holds it, and every slot is listed exactly once or held | k-induction, depth 1 |

The harnesses model the clients. The allocator's clients count references on a
page one operation at a time, only on pages they hold, and register reads only
while they hold the page and no count operation of it is in progress. Reset is
asserted in the first cycle only and the pools are initialized once. The
allocator proof does not cover `POOL_RESIZE` (no `AL_MOVE` is requested), a
second `POOL_INIT`, or more than 3 references or 3 reads in flight on a page.
The registration bus may carry any page while it is idle. Without the tracker fix
of design-review row F1 the proof fails there, because a free that met the idle
bus's page overwrote the pool of a deferred entry. Each proved property is
also checked in simulation by concurrent assertions of its unit:
`a_pop_free`, `a_pop_distinct`, `a_push_held` and `a_freed_held` in `arn_alloc`,
`a_out_no_reads` in `arn_hz`, `a_wait_bound` in
`arn_cmd_wrr`, `a_take_once`, `a_take_in_pass` and `a_end_after_pass` in
`arn_fch_ready`, and `a_take_free` and `a_give_taken` in `arn_fch_freelist`. These
are the units' own forms of the proved statements, because a unit cannot see the
clients' references. With them in place, `unit_alloc_hz` passed on the simulator
and on Verilator, and four tests of `top` (`test_single_job_t0`,
`test_interleaved_sequences`, `test_pool_full_and_empty`,
`test_reset_mid_traffic`) passed on the simulator. The other suites were not run
with these assertions.

### Synthesis and layout

`make synth` synthesizes the whole top at the default configuration at the
ASAP7 slow corner. On this release's final RTL it gives 3,123,636 cells
(437,077 registers) and meets 400 MHz by the synthesis estimate with 129 ps to
spare, the latest path running into the value array's products. Before the
estimate's repair of wires and buffers (ideal clocks, wires by fan-out) its
worst slack is -163.6 ps and its total negative slack -83,491 ps. Of the 1,000
worst endpoints that `near_paths.txt` lists, 996 are accumulator and product
registers of `arn_pv`, and the others are in `arn_mrg` (-72.8 ps) and `arn_bt`
(-37.2 ps). The run took 29 min 27 s with three threads on a loaded machine.

The short paths that an earlier full synthesis showed were reworked unit by
unit, without a change of the clock or the constraints. `make synth-<unit>`
synthesizes a unit at its layout configuration, and `SYN_CFG=CFG_DEFAULT` at
the default one, which is the one the table gives.

| Unit | Change | Worst slack before repair, before and after | Estimate after | Cells after | Make target |
|---|---|---|---|---|---|
| `arn_alloc` | The picked request is registered ahead of the request stage, and the grant decision selects flags and sums that are already registered | -329.9 ps, -171.0 ps (the pop count into the stack's `cache_q`) | 1 ps | 10,671 | `make synth-alloc` |
| `arn_cmd` | The doorbell is checked by pointer steps, the fetch pointer and burst address come off late selects, the oldest burst waits in a register, record slots are freed a cycle late, OPEN and grow products take two steps, and one job store serves the three job queues | -223.7 ps, +72.6 ps | 7 ps | 63,218 | `make synth-cmd SYN_CFG=CFG_DEFAULT` |
| `arn_csr` | The active layer count has its own register, and each layer's bank select its own copy | +177.5 ps, +128.6 ps | 176 ps | 73,707 | `make synth-csr SYN_CFG=CFG_DEFAULT` |
| `arn_pv` | Every accumulator lane has its own copies of the bank select, first flag, shift and modes, and magnitudes leave the shift stage complemented | -224.2 ps (in the full synthesis of the earlier RTL), -213 ps | 44 ps | 1,708,092 | `make synth-pv SYN_CFG=CFG_DEFAULT` |
| `arn_mrg` | Each output lane keeps its own scale registers, the scale and reciprocal products end in carry-save rows added a stage later, and record addresses come from registered ring settings | -107 ps, -73 ps | 27 ps | 78,370 | `make synth-mrg SYN_CFG=CFG_DEFAULT` |

The target of no negative path before repair is missed in `arn_pv` and
`arn_mrg` after two attempts each, and in `arn_alloc` after one, whose
remaining path needs the free stack to defer its pushes (see Known issues).

Each unit is laid out on its own by `make pnr PNR_UNIT=<unit>` from
`syn/config.mk` and `syn/constraints.sdc`, and `make eqcheck PNR_UNIT=<unit>`
proves the routed netlist equal to the unit's RTL at the same configuration.
The layout rule lays out a block past 40,000 cells at reduced sizes of the
configuration struct, and `syn/units.mk` names each unit's configuration.

| Configuration | Head dimension, heads a pass | Sequences, layers, KV heads | Staging slots, cache lines, tracker | KV reads a port, job slots | Units laid out at it |
|---|---|---|---|---|---|
| `CFG_DEFAULT` | 128, 8 | 256, 64, 16 | 32, 512, 64 | 32, 32 | `arn_hz`, `arn_alloc`, `arn_smx` |
| `CFG_LAYOUT` | 16, 1 | 16, 8, 4 | 8, 64, 16 | 8, 8 | `arn_cmd`, `arn_bt`, `arn_app`, `arn_qk`, `arn_pv`, `arn_mrg` |
| `CFG_LAYOUT_CSR` | 16, 1 | 16, 16, 8 | 8, 64, 16 | 8, 8 | `arn_csr` (one register-file macro a scale bank, as at the default) |
| `CFG_LAYOUT_FCH` | 16, 1 | 16, 8, 4 | 4, 64, 16 | 16, 8 | `arn_fch` (its partial-word RAMs stay in macros) |

Every configuration keeps 4 rings and pools of up to 2,048 pages. The units
elaborate at each of them. `unit_qk_smx_small` runs the score array and softmax
testbench at `CFG_LAYOUT`'s head dimension and heads a pass, `unit_cmd` runs
`arn_cmd` at `CFG_LAYOUT` and `unit_csr` runs `arn_csr` at `CFG_LAYOUT_CSR`.
No simulation runs the other units at a reduced configuration.

The port delays refer to a virtual clock 240 ps behind the clock edge, the
insertion delay of the units' trees at the slow corner, so that a port sees a
neighbour's register behind the same tree. Inputs and outputs get 40% of the
clock as their latest delay and 0 as their earliest. The register-file macros
are placed with their M4 pins' inner edges on M5 tracks (`syn/place_macros.tcl`),
and M4 to M5 vias are blocked over the macros while the router works
(`syn/macro_via_block.tcl`), so that it reaches their pins from outside. The
fast corner's trees are shorter (about 110 to 170 ps), so outputs lose hold
slack against the one latency after routing, and `arn_app`, `arn_fch`,
`arn_qk`, `arn_mrg`, `arn_cmd` and `arn_bt` repair hold to 40 ps and `arn_smx`
to 45 ps instead of 20 ps (`syn/arn_<unit>.mk`).

| Unit | Configuration | Cells (synthesis) | Cells placed, macros, area | Setup WC, BC | Hold WC, BC | Router DRC | Equivalence | Make target |
|---|---|---|---|---|---|---|---|---|
| `arn_hz` | default | 15,265 | 17,166, none, 2,147 um^2 | 285.42 ps, 793.44 ps | 75.59 ps, 14.39 ps | 0 | proved | `make pnr PNR_UNIT=hz SYN_THREADS=3`, `make eqcheck PNR_UNIT=hz SYN_THREADS=3` |
| `arn_alloc` | default | 10,588 | 44,925, 48, 165,628 um^2 | 330.92 ps, 862.51 ps | 69.13 ps, 29.68 ps | 0 | proved | `make pnr PNR_UNIT=alloc SYN_THREADS=3`, `make eqcheck PNR_UNIT=alloc SYN_THREADS=2` |
| `arn_csr` | `CFG_LAYOUT_CSR` | 22,226 | 33,193, 2, 4,745 um^2 | 820.75 ps, 1,053.58 ps | 61.70 ps, 7.95 ps | 0 | proved | `make pnr PNR_UNIT=csr SYN_THREADS=2`, `make eqcheck PNR_UNIT=csr SYN_THREADS=2` |
| `arn_cmd` | `CFG_LAYOUT` | 37,474 | 66,884, 13, 11,668 um^2 | 513.65 ps, 946.46 ps | 70.04 ps, 12.86 ps | 0 | proved, with an x of the reference taken as a don't-care | `make pnr PNR_UNIT=cmd SYN_THREADS=3`, `make eqcheck PNR_UNIT=cmd SYN_THREADS=2` |
| `arn_bt` | `CFG_LAYOUT` | 64,664 | 77,521, 3, 14,462 um^2 | 41.59 ps, 279.54 ps | 66.78 ps, 6.13 ps | 0 | proved, with an x of the reference taken as a don't-care | `make pnr PNR_UNIT=bt SYN_THREADS=3`, `make eqcheck PNR_UNIT=bt SYN_THREADS=3 EQ_WALL=1200` |
| `arn_app` | `CFG_LAYOUT` | 45,491 | 64,051, 32, 17,062 um^2 | 153.44 ps, 340.11 ps | 69.18 ps, 3.69 ps | 0 | proved, with an x of the reference taken as a don't-care | `make pnr PNR_UNIT=app SYN_THREADS=3`, `make eqcheck PNR_UNIT=app SYN_THREADS=3` |
| `arn_fch` | `CFG_LAYOUT_FCH` | 157,939 | 236,383, 80, 131,257 um^2 | 278.50 ps, 792.86 ps | 86.31 ps, 24.37 ps | 0 | proved | `make pnr PNR_UNIT=fch SYN_THREADS=3`, `make eqcheck PNR_UNIT=fch SYN_THREADS=3` |
| `arn_qk` | `CFG_LAYOUT` | 36,271 | 43,088, none, 5,730 um^2 | 185.05 ps, 346.40 ps | 68.60 ps, 18.92 ps | 0 | proved | `make pnr PNR_UNIT=qk SYN_THREADS=3`, `make eqcheck PNR_UNIT=qk SYN_THREADS=3` |
| `arn_smx` | default | 161,234 | 193,464, none, 25,259 um^2 | 667.59 ps, 1,032.26 ps | 85.10 ps, 6.88 ps | 0 | proved | `make pnr PNR_UNIT=smx SYN_THREADS=3`, `make eqcheck PNR_UNIT=smx SYN_THREADS=3` |
| `arn_pv` | `CFG_LAYOUT` | 35,198 | 42,359, none, 5,275 um^2 | 198.91 ps, 352.29 ps | 51.92 ps, 4.92 ps | 0 | proved, with an x of the reference taken as a don't-care | `make pnr PNR_UNIT=pv SYN_THREADS=3`, `make eqcheck PNR_UNIT=pv SYN_THREADS=2 EQ_WALL=900` |
| `arn_mrg` | `CFG_LAYOUT` | 65,757 | 79,904, none, 10,752 um^2 | 183.09 ps, 812.67 ps | 64.49 ps, 18.59 ps | 0 | proved, with an x of the reference taken as a don't-care | `make pnr PNR_UNIT=mrg SYN_THREADS=3`, `make eqcheck PNR_UNIT=mrg SYN_THREADS=2 EQ_WALL=900` |

Every run above has no unrouted net, no antenna violation and no macro pin off
the grid, and every check of `tools/pnr_check.py` passes. Where the reference
model of the RTL holds an x (a read past the end of an array whose index is
wider than the configuration needs), the equivalence job lets the netlist give
any value there, which is a weaker claim than a proof with every reference bit
defined, and its log says so. That applies to `arn_cmd`, `arn_bt`, `arn_app`,
`arn_pv` and `arn_mrg` at their reduced configurations. Without it, the proofs
of `arn_pv`, `arn_mrg` and `arn_bt` ended without an answer. `arn_fch`, `arn_mrg`,
`arn_bt` and `arn_smx` stay past 40,000 cells: the fetch unit's two store write
queues (32,768 of its 42,320 registers) and the merge unit's eight output lanes
and job tables do not scale with the configuration struct, no layout
configuration of `arn_bt` below `CFG_LAYOUT` was tried, and `arn_smx` passes
whole at the default.

The first attempts of `arn_app`, `arn_smx`, `arn_mrg`, `arn_cmd` and `arn_bt`
with the 20 ps hold margin missed fast-corner hold on output ports by 9.05,
2.86, 0.43, 12.54 and 9.83 ps, and each passed on its second attempt with the
margin of its `syn/arn_<unit>.mk`. A minimum output delay that follows the fast
corner's tree (82 ps) also closed `arn_cmd` and `arn_bt`, with far fewer hold
buffers, but it is not kept, so that every unit is timed against the same
constraints. The unit runs took 4 to 16 minutes each on a machine loaded by
other runs (`arn_fch` 15 min 22 s, `arn_smx` 12 min 8 s), and the proofs 20 s
to 2 min 22 s.

`make gate` checks the synthesized netlist of the whole top at the simulation
configuration on the simulator, without timing, with the platform's cell models
and the project's macro models. On this release's final RTL the netlist has
3,111,394 cells (436,887 registers) and meets the clock with 107 ps to spare by
the synthesis estimate. A global and a local job, with an OPEN, a CLOSE and the
end checks, run under cocotb on the RTL with every record, output, table and
pool counter checked against the reference model (2,468 cycles, every output
within 1 ulp), and a recorder writes every port each cycle. The netlist is then
driven with the recorded inputs, and every output bit that the RTL held at 0 or
1 is compared: 2,070,574 bits over 2,469 cycles, none different (90 s, 6.0 GB).
The cocotb test itself does not run on the netlist here, because the build with
the simulator's VPI grew past 17 GB without finishing, so the check against the
model is through the RTL's recording. The reset test starts the netlist with
every register unknown, holds reset over 10 rising edges, and checks the 25
control outputs (every VALID and READY, `irq_ring` and `irq_error`) at 1,016
samples through reset, 1,000 idle cycles and two register reads: none was
unknown or out of its idle value (23 s). The run took 21 min 26 s, most of it
the synthesis.

## Running

You need Verilator 5.052, slang, Yosys with eqy and SymbiYosys, Python 3 with
the packages in `dv/requirements.txt`, and the simulator, synthesis and
equivalence-checking tools that `tools/README.rst` lists with their versions
and the steps they run. The tool commands themselves are in `tools/flow.mk` and
`tools/synth.mk`.

CI runs `bash .ci/run`, which installs the Python packages and runs six make
targets. `make lint` comes first. `make test` then runs in one make with one job
per core, while `make formal` and `make mutants` (half as many jobs as cores)
run beside it with their output kept in `build/ci/`. `make coverage` follows,
and `make elab` comes last. Every stage runs even when another one fails, and
the run ends with the time of each stage and fails if any stage failed.
`CI_JOBS=<n>` and `CI_MUTANT_JOBS=<n>` in the environment set the job counts.

A rehearsal of `.ci/run` on a clean clone of this release's final tree with an
empty HOME, on all 8 cores of this machine with nothing else running, took
26 min 32 s: lint 25 s, `make test` 1,558 s with `make formal` (377 s) and
`make mutants` (949 s, four jobs, seven proofs counted from their records)
beside it, `make coverage` 3 s and `make elab` 2 s. It passed every stage: 213
Verilator tests passed and the three listed known issues failed as listed, 77
simulator tests passed, and all 30 mutants were killed, proved equivalent or
waived. An earlier rehearsal of the same RTL, held to 6 cores while unit
layouts and a full synthesis ran, took 37 min 21 s and gave the same results.
The 8-core run used 201 minutes of processor time, so on two cores the same run
needs at least about 100 minutes, close to the 120-minute limit of CI. No
two-core rehearsal was run on this release. The previous release's took
71 min 4 s, and this release adds three unit testbench models for Verilator to
build and runs its full random seeds 10 to 15% longer.

`make test` runs every CI suite on Verilator, from a random start with
assertions and line, branch and cover-point coverage on. The simulator runs its
own share beside them: the unit testbenches, the smoke set of the mutant
runs (`top_smoke`) and a short test of every top-level suite (the `<suite>_short` suites, whose tests the Makefile's
`EVENT_<suite>` lists name). `make coverage` judges the coverage of the
Verilator runs that `make test` left in the build folder and runs no test
itself. `make regress` runs every CI suite on the simulator and is run before
each release, outside CI. It was not run on this release's RTL. On the
previous release's final RTL it took 54 min 45 s on six cores (`-j6`), with 192
tests passed and one failure, seed 404 of the random mix on the simulator,
through a fault of the mix's generator that is mended since
(`make sim-top_random_404` passed after the mend, on this release's RTL before
the changes of the datapath units and the allocator).

`make mutants` runs each row's test on the simulator that the row's `simulator`
column names (`event` or `verilator`). `python3 dv/scripts/mutants.py measure
--ids <id>,...` times a row's test on both in an unmutated copy, counting the
Verilator model build that a mutated copy pays for, and `--write` puts the
faster one in the column. A surviving mutant that has a proof in
`dv/mutant_proofs` counts only by that proof. Beside each proof,
`m<id>.record` holds the SHA-256 of every file that the proof reads (the RTL
files it names, the mutated copy, the proof file, the stubs and, for the reset
miters, `dv/scripts/reset_miter.py`), the versions of the proof tools and the
result. A run counts the recorded result, and says so, only when every hash
matches, and reruns the proof on a mismatch or a missing record.
`python3 dv/scripts/mutants.py record --ids <id>,...` runs proofs and writes
their records.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `lint/verilator.vlt` |
| `make test` | Every CI suite on Verilator from a random start with assertions and coverage on, and the simulator's share (unit testbenches, smoke set, short tests of every top-level suite), then the result check of both against `dv/known_issues.txt` |
| `make coverage` | Line and branch coverage of the shipped RTL in the Verilator runs of `make test` (at least 90% of each, exclusions in `dv/coverage_exclusions.txt`) and every cover-point bin of the merged `coverage.xml` files; fails when a suite has no results |
| `make regress` | Every CI suite on the simulator, then the result check (outside CI, before each release) |
| `make elab` | Elaborates the whole design in synthesis and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | Applies each drawn one-line mutant of `dv/mutants.tsv` to a copy of the tree and runs the test named in its row on the simulator the row names; every mutant must be killed, proved equivalent (by a current proof record or a rerun proof) or waived |
| `make formal` | The SymbiYosys proofs and cover checks of `formal/`, three at a time, printing each result as it finishes (3 min 53 s to 5 min 52 s in three runs on a machine loaded by other jobs, 4 min 14 s in the last) |
| `make model` | Runs the page-lifecycle protocol models with rumur and their planted checks (outside CI) |
| `make sim-verilator` | Every suite on Verilator with the result check only (outside CI) |
| `make coverage-verilator` | The same as `make coverage` |
| `make synth` | Synthesis of the whole top at the ASAP7 slow corner (outside CI) |
| `make pnr PNR_UNIT=<unit>` | Synthesis and the OpenROAD flow for one unit, with the routed result checked at both corners (outside CI) |
| `make eqcheck PNR_UNIT=<unit>` | Proves the routed netlist of that unit equal to its RTL (outside CI) |
| `make gate` | Synthesizes `arn_top` at `CFG_SIM` when no netlist is in the build folder, replays the ports of a global and a local job, recorded from the cocotb test on the RTL, on the netlist, runs the reset test from an unknown start on it, and judges both against `dv/known_issues.txt` (outside CI; `dv/gate/README.rst` tells how) |

`make sim-<suite>` runs one suite on the simulator and `make
sim-verilator-<suite>` on Verilator. The suites are `unit_alloc_hz`, `unit_qk_smx`,
`unit_qk_smx_small`, `unit_csr` and `unit_cmd` (the unit testbenches, the last
three at reduced configurations), and the top-level suites `top` (main path
and second-review cases), `top_local` (local layers, reservations, ABORT and the
ring halt), `top_fp8` (FP8 and arrival order), `top_fork` (FORK and
copy-on-write), `top_epochs` (commits and acknowledgements), `top_rings` (ring
shares), `top_resize` (window grow and shrink, the remap and the design-review
cases of reconfiguration), `top_resize_pool` (POOL_RESIZE, acknowledgements and
dispatch bubbles of every epoch change), `top_gaps` and `top_errors` (further
cases and error paths), `top_accounting` (page accounting after failed table
accesses, lookups after a failed entry write and the order of a job's sys reads),
`top_cow` (the time a copy-on-write adds to its job), the random suites (random command mix, one suite a full
seed, then `top_random_union`, which checks that the seeds together reached
every case) and `top_perf` (read rate). The longest suites also run in parts,
so that no one suite holds up the end of a CI run. Each part `<suite>_<n>` runs
the tests that the Makefile's `SPLIT_<suite>_<n>` lists, and the suite of the
same name without the number runs the rest of its tests. The parts are
`top_1` and `_2`, `top_local_1` to `_4`, `top_fp8_1` and `_2`, `top_resize_1`
to `_3`, `top_resize_pool_1` and `_2`, `top_epochs_1`, `top_gaps_1` and
`top_errors_1` to `_3`. A filter in the environment overrides these lists, so
`COCOTB_TEST_FILTER=<regex> make sim-top` runs the matching tests of all of
`top`.

The targets below run each suite. Every test of a CI suite runs in CI on
Verilator, the simulator's share runs on the simulator as well, and every test
but those of the long suites runs in `make regress`.

| Suites | `make test` on Verilator | `make test` on the simulator | `make regress` |
|---|---|---|---|
| `unit_alloc_hz`, `unit_qk_smx`, `unit_qk_smx_small`, `unit_csr`, `unit_cmd` | every test | every test | every test |
| `top` and its parts | every test | the smoke set (`top_smoke`) and `top_short` | every test |
| `top_local`, `top_fp8`, `top_fork`, `top_cow`, `top_accounting`, `top_epochs`, `top_rings`, `top_resize`, `top_resize_pool`, `top_gaps`, `top_errors` and their parts | every test | one short test each (`<suite>_short`) | every test |
| The random suites | every test | one seed of the global mix (`top_random_short`) | every test |
| `top_perf` | every test | `test_kv_read_paths`, a load of two sequences whose rate is logged and not judged (`top_perf_short`) | every test |
| `top_local_long`, `top_perf_long`, `top_gaps_long`, `top_resize_long` | none | none | none (`make sim-<suite>` only) |

The four long suites run outside CI, each where CI keeps shorter tests of the
same feature: `top_local_long` (a window of 32,768 tokens sliding),
`top_perf_long` (the full read-rate case), `top_gaps_long` (the wrap of
`EPOCH`), and `top_resize_long` (`test_window_grow_shrink_four_rings`
and `test_pool_resize_under_traffic`, whose features `top_resize`, `top_gaps`
and `top_resize_pool` keep in CI with shorter tests).
`COCOTB_TEST_FILTER=<regex>` in the environment runs only the tests it matches.
`BUILD=<folder>` puts the build in another folder and `SEED=<n>` changes the
random seed. A failed cocotb test does not change the simulator's exit code, so
`make test` and `make regress` read each suite's results file and exit code,
print every test as PASS, FAIL or KNOWN ISSUE, and fail on any failure that `dv/known_issues.txt`
does not list.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | Package, common modules, units, top level and the file lists `arn.f` and `macros.f` |
| `dv/` | Top-level and unit testbenches, the reference model, the known-issues list |
| `doc/` | Interface specification and design review |
| `syn/` | Timing constraints and the layout flow settings |
| `sw/` | C register header |
| `model/` | Protocol models of the page lifecycle |
| `lint/` | Lint waivers |
| `formal/` | Formal harnesses, SymbiYosys files and the proof runner |
| `tools/` | Everything that names a particular tool of the flow |

## Known issues

Failing tests (also in `dv/known_issues.txt`, where they do not fail CI):

- `test_latency_cold` and `test_local_latency_cold`: the cold BF16 cases miss
  the 1,500-cycle target (global job of 161 keys 1,711 cycles, the
  requirement's local case 1,600). A cold case evicts the job's block-table
  lines first and checks that the table read is seen on `m_axi_sys`. The table
  read now leads the job's query and new K and V reads, which took about 80
  cycles off the local case and 30 off the global one. Behind it the descriptor
  and table round trips, the first page read latency, about 66 KB of pages at
  128 B/cycle, 128 output beats and the output's B response add up to about
  1,480 cycles before the compute tail, as the interface specification's section
  on performance sets out, so BF16 cannot meet the target cold without removing
  another round trip. The FP8 cold cases pass.
- `test_cow_other_sequences_run`: while a copy-on-write waits 2,000 cycles for
  its source, the jobs of other sequences are translated and dispatched and
  their page data lands on time, but compute runs jobs in dispatch order by
  design, so a job whose reads are late holds back the records of later jobs
  (here about 3,300 and 3,700 cycles).

Missed targets, and checks not met or not run on this release:

- No negative path before the synthesis estimate's repair: missed after two
  attempts in `arn_pv` and `arn_mrg` and one in `arn_alloc`. `make synth` shows -163.6 ps at worst (the accumulators of
  `arn_pv`), and the unit runs `arn_pv` -213 ps, `arn_alloc` -171 ps and
  `arn_mrg` -73 ps. The estimate meets 400 MHz in every run.
- The layout rule's 40,000 cells a block: `arn_fch`, `arn_mrg`, `arn_bt` and
  `arn_smx` are laid out past it (see Synthesis and layout). Every unit passes
  every layout check at both corners and has an equivalence proof.
- `make regress`, the four long suites and a two-core rehearsal of `.ci/run`
  were not run on this release's RTL. By the processor time of the 8-core
  rehearsal (201 minutes), CI on two cores needs at least about 100 minutes,
  which leaves little of the 120-minute limit. The allocator's `reserve` cover task was
  stopped unfinished (see the weaknesses below).

Verification gaps:

- The page monitor starts a copied page's use at the first write into its copy
  range after the copying job's doorbell, because it does not see when the job
  was admitted. A write of the page's previous owner into those rows between
  the doorbell and the admission would start the use too early and give a false
  fault, not hide one. `test_fork`'s own check of copy starts still scans the
  whole page over the doorbell-to-record window.
- The two KV read port models draw their latencies from one random generator,
  in the order in which their coroutines take the ARs of a cycle. Verilator's
  random initial values of `clk_i` and `rst_ni` change that order, so a seed's
  run on Verilator from a random start follows other timing than on the
  simulator or from zeros (seed 404 ended at 62,000 cycles with a random fill
  and 48,500 with zeros). The engine's outputs were compared cycle by cycle
  between the two fills up to the first read data and did not differ, and no
  register that is not reset was found to steer control. Each run is still
  repeatable, because the Makefile fixes both seeds.
- `test_gap_epoch_wrap` (the wrap of `EPOCH` at 2^16) runs only in the long
  suite `top_gaps_long`, outside CI, because no shorter test can reach the wrap.
  It passed once (`make sim-top_gaps_long`, 4.78 ms simulated, 29.1 cycles an
  epoch change, 6,904 s of wall time on a loaded machine).
- The sliding window of 32,768 tokens runs only in `make sim-top_local_long`
  (about 130,000 cycles a job). `top_local` checks the OPEN and CLOSE of such a
  window. With the simulation pools of 2,048 pages only one sequence of W =
  32,768 can be open, so the bubble of a shrink is judged on W = 8,192 to 128
  (`test_s5_shrink_bubble`) and the shrink from 32,768 only logs its timings.
- The arrival-order tests show right results under out-of-order landing and that
  landing was out of order, but not that partials were merged in arrival order.
  The FP8 row-pair gate test relies on timing to see a read wait.
- No directed test runs a later job of the same table while a copy-on-write is
  in flight (its reads must wait for the copy), an ABORT of a copying job, a
  copy whose source page has appends of a sharer in flight, or a copy that
  meets a full tracker. The random mix and the FORK tests pass on the RTL that
  runs the copy beside its job. Copy-on-write pages are checked through later
  outputs and the tables, not byte for byte.
- The random mix requires each of its cases (a window COMMIT that ends in
  RETRY, a shrink that releases ring pages, FORK and CLOSE of busy sequences,
  append, block-table, descriptor and record errors, and the ABORT outcomes) of
  its full seeds together, not of each seed, because the design's timing decides
  which seed reaches which case. The cases that the mix posts on purpose at the
  end of each full seed (a FORK of a faulted parent, a job rung after its
  sequence's ABORT record, a busy CLOSE, a POOL_RESIZE and a busy FORK on every
  ring, an error job of each layer kind on every ring) are still reached by
  some seeds only, where the seed's state leaves no room for them.
  `test_random_union_of_seeds` checks every command on every ring over the
  seeds together.
- The random mix predicts an OPEN's or FORK's reservation outcome when it posts
  the command, while the engine decides at dispatch, so the mix posts no CLOSE
  or ABORT while a command that it predicts refused is in flight. After each
  control command, once every command has its record and no remap is pending,
  it compares `POOL_LOCAL_COMMITTED` with the model.
- The OPEN undo after a refused page (design review A3) has no test. A refusal
  needs more than `HZ_ENTRIES` local pages outside every reservation, which the
  reservation rule leaves only if a job writes its record before its page reads
  land. A probe of that case (an ABORT of a sequence with 65 ring pages under
  20,000-cycle page reads) stalled and its cause was not found.
- A CLOSE that comes after a window shrink's flip but before the walker reaches
  a table with an invalid header returns the old ring length. That order depends
  on timing and no test reaches it.
- The host's check that no read of a row is issued before its append starts at
  the append that began the page's current use, because reads of the page's
  previous use may still be in flight. An early read of a job's own row before
  that append would show only as a wrong output.
- The register view of a `POOL_RESIZE` is checked in `top_errors` through
  register reads, which are slower than the few-cycle gap that the fix closed,
  so that test passed before the fix too. The test of the same name in
  `top_local` samples the registers every cycle and fails without the fix.

Weaknesses found by reasoning or probes, with no failing test:

- CLOSE reads a local table up to the largest ring length that its layer has
  had since reset, so after a large shrink every CLOSE reads entries that are
  all zero. An entry written into a translation-cache line while the line
  fills reads back as a read error if its own beat of the fill fails, until the
  line is read again.
- A table with an invalid header whose remap failed is not counted exactly
  after a later window change the other way: a valid header left at the old
  length followed by a grow over-counts the committed count by the grow, and a
  failed grow remap followed by a shrink keeps the extra pages counted. The
  reservation invariant in the interface specification's section on the
  protocol models still reads max(`RING_LEN`, R), as the models checked it.
- A remap clears each kept ring page that moves before it writes the page into
  its new slot, so a step writes up to `R_old` + `R_new` entries, about twice as
  many as a remap that writes each slot once. After a failed clear it releases
  the kept pages that it had already taken out of the table.
- During a remap, every job of a layer being remapped and every control
  command waits for the whole walker step, and each such job first waits for the
  block-table stage to empty. Only jobs of other layers run inside a paused
  step. A 1,025-entry shrink step took 6,554 cycles before the pause was added.
- A shrink returns its reservation at the end of the table's step, not at its
  start. A failed remap write is reported but not retried.
- A COMMIT taken within about 68 cycles of a write of a layer's kind, head
  count or window, or of `NUM_LAYERS`, waits for the grow sum before its check.
- The pool mover carries single IDs only in cycles with no allocation, and an
  allocation borrows owed IDs only when enough are owed for all of it.
- A slide or a ring page copy whose local-page allocation is refused waits in
  the block-table stage and asks again until a page returns, as the specification's
  section "Reservations" describes, and the jobs behind it in that stage wait with
  it. The reservation rule does not rule the refusal out: a slide holds one page
  more than `R` until its entry write is answered, and a cover trace of the
  allocator and tracker (`formal/alloc_hz`, task `reserve`) refuses a local
  allocation within the committed count while freed pages are still in the
  allocator's free queue, its update stage and the tracker's output queue, which
  the spare of `HZ_ENTRIES` pages does not cover. That trace was found on the
  allocator before its request stage gained a register. On this release's
  allocator the task, with its clients narrowed to reservations, decrements and
  local allocations, was stopped unfinished after about 25 minutes at step 28
  of its 34, so the refusal is not shown again there. Assertions in `arn_bt_emit`
  check that a refused request is asked again for the same job with its status,
  release and copy unchanged, and that a slide or copy maps only the page of a
  granted response (`a_refused_waits`, `a_refused_stays`, `a_copy_granted`,
  `a_slide_granted`). No test of the suites reaches the refusal. The wait ran
  only in a probe on a copy of the tree whose allocator refused every other
  local allocation of the block-table stage. On it `make sim-top_fork` passed all
  12 tests, with the ring copy of `test_fork_local_copy` refused once and then
  granted, and `test_local_positions` and `test_local_slide_reuse` of
  `top_local` passed with each of their 21 slides refused once and then granted.
  By reasoning, not by a test or proof, the refusal cannot be reached at the
  top level with the specification's sizes. Beyond what the reservations leave
  free, the pool can lack only one page for each slide still in flight (its
  displaced page before the entry write is answered, or a page it released that
  reads of an earlier job still pin), so at most `JOB_SLOTS` - 1 = 31 pages, where
  a refusal needs `HZ_ENTRIES` + 1 = 65. Pages freed by CLOSE, ABORT or a shrink
  are matched by the reservation they give up. The reasoning assumes that every
  read of a job lands before the job's record, and records are written in
  dispatch order.
  The OPEN walker's allocation of ring pages for a history still ends the OPEN in
  `ST_RETRY` when it is refused, which the specification allows for an OPEN.
- Admission takes one descriptor at a time (about 4 cycles a NOP), and OPEN waits
  up to about 67 cycles after each COMMIT while the per-sequence need is summed
  again.
- The score unit caps a rescale step at 255 and the merge caps its sum shift at
  63. The error that this leaves is below 2^-234 of the largest |V| by
  reasoning, and no test reaches it.
- A copy issues all of its reads within one read latency, K rows on
  `m_axi_kv0` and V rows on `m_axi_kv1`, but its 1 KB write bursts go out one
  at a time after the B responses of the job's own append, so a BF16 copy of 31
  rows still adds 632 cycles to its job and an FP8 copy 412 (`make
  sim-top_cow`).
- A copy-on-write no longer holds up the block-table stage, but records of jobs
  are still written in dispatch order. A job dispatched after a copying job
  writes its record only after the copying job's record, so a slow copy source
  delays the records of other sequences' later jobs, and dispatch stops at the
  latest when the merge unit's 16 job entries are taken. In a probe with
  copy-source reads 2,000 cycles late, the first job of each of two other
  sequences wrote its record about 3,300 and 3,700 cycles later than without the
  copy, while their new K reads came 72 cycles later and an OPEN and a CLOSE of
  a third sequence took 72 and 0 cycles longer. Their page data landed 134 to
  150 cycles later than without the copy, so only the in-order compute and
  records hold them back (`test_cow_other_sequences_run`, a known issue). The
  append of a copying job can wait for one burst of its own copy, and the
  appends queued behind it wait with it.
- Reads of different words of the reference counts run at half rate, because
  the count RAM is single-port.
- Before the synthesis estimate's repair, `make synth` still shows negative
  paths, -163.6 ps at worst, almost all of them in the accumulators and
  products of `arn_pv`, and the unit runs show `arn_pv` -213 ps, `arn_alloc`
  -171 ps and `arn_mrg` -73 ps. These stay listed misses of the timing target
  (see Synthesis and layout). The read hold from
  the block-table stage into the sys read arbiter is combinational, and
  registering it let a new K or V read pass a cold job's table reads (the cold
  local case went from 1,600 to 1,602 cycles and `test_cold_table_reads_lead`
  failed), so it was taken back. The estimate meets the clock in every run.
- A job's hold of the sys reads also applies to warm jobs, which need no table
  read, so the warm FP8 cases take up to about 20 cycles longer than before
  (1,291 and 1,302 cycles).
- The proofs of `arn_cmd`, `arn_bt`, `arn_app`, `arn_pv` and `arn_mrg` let the
  netlist give any value where the reference holds an x from a read past the
  end of an array, at their reduced configurations. They do not show what those
  reads give.
- `arn_fch`, `arn_mrg`, `arn_bt` and `arn_smx` are laid out past the layout
  rule's 40,000 cells (157,939, 65,757, 64,664 and 161,234 cells), because
  the fetch unit's store write queues and the merge unit's output lanes and job
  tables do not scale with the configuration struct, no smaller layout
  configuration of `arn_bt` was tried, and `arn_smx` passes whole.
- The port delays use one clock latency (240 ps, the slow corner's tree) at
  both corners, while the fast corner's trees reach about 110 to 170 ps, so
  hold at the fast corner is pessimistic on outputs and optimistic on inputs.
  Seven units repair hold to 40 or 45 ps instead of 20 ps to pass, and
  `arn_app`, `arn_smx` and `arn_pv` keep under 7 ps of hold slack there.
- The router's final database still holds the via blockages over the macros,
  and the router leaves the supply vias that meet them out of its violation
  count. A separate check of the final layouts of `arn_app` and `arn_fch` with
  the blockages deleted found no violation. The other units with macros were
  not checked that way.
- Mutant 19 (the length of the table cache's line fills) survives the
  top-level smoke tests: a fill of six beats where four are due passes
  `test_long_history` and the smoke set, and only the interleaved-beat tests
  `test_s2_interleaved_read_beats` and `test_s2_interleaved_sys_beats` see the
  wrong table entries that follow.
- Widths and fields are named in the compute and merge units, and table
  headers and lookup tags are built through their package structs. Some
  arithmetic still concatenates literal zeros for a shift or a zero extension
  (`arn_app_copy`, `arn_app_cvt`, `arn_cmd_heads`), and the register images in
  `arn_csr` and `arn_fch_port` are built by concatenation. Of the compute and
  merge modules whose widths were renamed, `arn_fp_round`, `arn_qk_fp8`,
  `arn_fp_mul`, `arn_smx_exp2`, `arn_smx_head` and `arn_mrg_sum` were proved
  equal to their earlier RTL by eqy; `arn_smx`, `arn_qk_dot` and the other
  merge submodules were not, and rest on the tests.
- Counted without the port list, the assertion block, blank lines and
  comments, two modules are past 600 lines of logic: the control-command
  sequencer `arn_cmd_ctl` (617) and `arn_bt` (606). `arn_top` holds 653 such
  lines, almost all of them unit instances with one port a line.
- The protocol models are small (one local table per sequence, one token a page,
  resizes of one page). The interface specification's section "Protocol
  models" lists what they leave out.

Features specified but not built are listed above and in the interface
specification's "Implementation status".
