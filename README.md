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
without draining the batch.

The ports, registers, memory formats and rules are given in the Arneb-ATTN
interface specification, and the design review lists each finding with the test
that covers it. The verification guide tells how the block is tested, and the
implementation guide how it is synthesized and laid out. Software sees the block
through the register header `sw/arn_regs.h`.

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

- Register access with byte strobes, a shadow configuration bank, and COMMIT
  with its acknowledgement record
- Four submission rings with weighted round-robin fetch, admission with RETRY,
  and completion records written only after their data's write responses
- OPEN with an initial length, JOB, CLOSE, ABORT that cancels jobs in flight,
  and FORK with copy-on-write of a shared tail page
- Global and local (sliding-window) layers with sink tokens, ring block tables
  indexed by page number modulo the ring length, the window slide with deferred
  frees, and local-page reservations with the committed count
- BF16 and FP8 E4M3 KV pages side by side, with per-KV-head scales, FP8
  conversion of the new K and V on append, and exact FP8 subnormals
- One or two passes for 1 to 16 query heads, a 512-entry translation cache,
  page reads on both KV ports with interleaved read beats, and staging slots
  handed to compute, and page partials merged, in the order their data lands
- Error statuses, faulted sequences, the error log and interrupts, and the ring
  halt on a descriptor read or record write error, with `RING_CTRL.RESET`
- Window changes in operation, which reserve a grow for every open sequence
  (or complete with RETRY) and remap each ring to its new length, a grow by the
  first job that meets it and a shrink by a background walker
- POOL_RESIZE, which moves free pages between the pools at its flip and their
  IDs in the background
- Chunked prefill: a JOB of up to `MAX_CHUNK` (256) tokens under a causal mask,
  run as passes of up to eight query rows, with its new K and V appended by
  segment, one completion record, and the tables and pages that the same tokens
  run one at a time would leave

Every feature of the interface specification is built. Where the RTL differs
from the specification, the difference is listed under Known issues.

## Release

This is release 1.0: every feature of the requirements is built and runs at the top level, no data corruption or hang is known, and `make pnr` passes for every unit. Its misses are listed under Known issues.

Chunked prefill, the first item of the requirements' later work, is built and
tested at the top level on this tree. Every unit and the sys glue block of this
tree passes `make pnr` and `make eqcheck`, `make synth` of the full top meets
400 MHz by the synthesis estimate, and `make gate` passes on its netlist. No
mutant has been drawn over the chunk lines, and the formal property of the
design review's P5 is not written.

## Results

Each figure below was measured by the make target named beside it, on the
simulation configuration (pools of 2,048 pages, every other size at its
default). The `make test` figures come from its Verilator runs in a rehearsal of
`.ci/run` on this tree. The `make sim-verilator-top_perf_long`
figure is that of release 1.0 and was not measured again. The requirement's latency case
is a local job with one sink page and 128 window tokens (S = 4, W = 128, t = 160
or 161, 8 heads) at 200-cycle read and write-response latency. A global job of
the same size (161 keys) is measured beside it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Latency of the local case, doorbell to the record's last W beat, BF16, warm and cold translation cache | at most 1,500 cycles | 1,385 warm, 1,595 cold (missed), 1,591 and 1,801 to the interrupt. The cold case evicts the job's table lines first and checks the table read on `m_axi_sys` | `make test` (`test_local_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,298 warm, 1,351 and 1,352 cold (in `top_fp8` and `top_local`) | `make test` (`test_fp8_latency_local_warm`, `_cold`) |
| Latency of a global job of 161 keys, BF16, warm and cold | at most 1,500 cycles | 1,494 warm, 1,706 cold (missed), 1,700 and 1,912 to the interrupt | `make test` (`test_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,287 warm, 1,402 cold | `make test` (`test_fp8_latency_warm`, `_cold`) |
| Outputs within 1 BF16 ulp or 2^-12 of max \|V\| | at least 99.9% | every checked job of `make test` meets it (a test fails on any job below 99.9% or with an output beyond 4 units), and every accuracy summary of the run gives 100% | `make test` |
| Worst output error | within 4 times the bound above, the largest \|V\| taken after `V_SCALE` | 0.50 ulp, the largest of every accuracy summary of the run | `make test` |
| KV read utilization, FP8 decode of 32 sequences (16 local with W = 1,024 and S = 4, 16 global up to t = 4,093), read latency 100 to 400 cycles, 10% backpressure | at least 85% of 128 B/cycle | 90.0% (115.2 B/cycle) | `make sim-verilator-top_perf_long` (`test_kv_rate_full`) |
| The same, 6 sequences and 12 jobs | at least 85% of 128 B/cycle | 89.9% (115.0 B/cycle) | `make test` (`test_kv_rate_short`) |
| KV read utilization of chunks, FP8, 4 sequences (2 local with W = 1,024 and S = 4, 2 global) running chunks of 16 tokens at 4 query heads, read latency 100 to 400 cycles, 10% backpressure | at least 85% of 128 B/cycle | 90.0% (115.1 B/cycle) | `make test` (`test_chunk_kv_rate_short`) |
| Commit acknowledgement after the last old-epoch job | at most 256 cycles | 18 cycles idle, 10 to 39 cycles behind old-epoch jobs and under output traffic on the other rings, and 10 to 34 cycles under load on rings 1 and 2 (random latency and 10% backpressure, two seeds at two write-response settings, 16 acknowledgements) | `make test` (`test_commit_ack_idle`, `test_commit_ack_output_traffic`, `test_commit_ack_under_load`, `_slow_writes`) |
| Acknowledgement of each kind of epoch change behind old-epoch jobs on three rings | at most 256 cycles | scale COMMIT 16, POOL_RESIZE to global 39 and to local 11, window grow 24, window shrink 10 cycles | `make test` (`test_r11_ack_every_change`) |
| Dispatch bubble of a commit for other sequences | none | 0 cycles against the same traffic with a NOP in place of the COMMIT | `make test` (`test_commit_no_bubble`) |
| Dispatch bubble of a window shrink and of a POOL_RESIZE | none | 0 cycles for both against a NOP, 18 of 21 jobs of the other rings dispatched while the change waited 3,961 cycles | `make test` (`test_resize_no_bubble`) |
| Dispatch bubble of a scale COMMIT, a POOL_RESIZE and a window shrink behind two 16-head jobs, for jobs of two other rings | at most 8 cycles more than with a NOP | 0, 0 and 0 cycles | `make test` (`test_epoch_change_no_bubble_under_load`) |
| Jobs of layers 0 and 1 on two other rings while a shrink of layer 2 (W = 1,024 to 32) remaps four rings of 22 pages, alone, behind two 16-head jobs, and with the walker's table lines on the jobs' translation-cache lines | at most 8 cycles more than with a NOP | 0 cycles alone (26 jobs during the remap's table traffic, 12 of 14 rounds with `REMAP_BUSY` set throughout), 0 behind the 16-head jobs, and at most +4 on shared cache lines (22 jobs, 11 of 14 rounds) | `make test` (`test_shrink_remap_no_bubble_other_layers`, `_under_load`, `_shared_lines`) |
| Other sequences' jobs while a shrink of W = 8,192 to 128 is remapped (S5) | no bubble | doorbell to the new K or V read at most 92 cycles during the remap against 95 before the COMMIT, doorbell to record at most 533 cycles against 493 | `make test` (`test_s5_shrink_bubble`) |
| Time a copy-on-write adds to its job (8 heads, 31-row tail page, 200-cycle latency) | no target | BF16 1,940 against 1,307 cycles without the FORK (+633), FP8 1,739 against 1,326 (+413); every copy read within 14 cycles of the first, on both KV ports | `make test` (`test_cow_timing_bf16`, `_fp8`) |

The interface specification's section "Performance targets" says how each
figure is measured. With 10% of cycles paused, the KV read ports carry at most
90% of 128 B/cycle, so the full read-rate case runs at that ceiling.

## Building and running

You need Verilator 5.052, slang, Yosys with eqy and SymbiYosys, rumur, Python 3
with the packages of `dv/requirements.txt`, and the simulator, synthesis, layout
and equivalence tools that `tools/README.rst` lists with the steps they run.

| Command | What it does |
|---|---|
| `make lint` | Verilator with all warnings and slang on the whole design, waivers in `lint/verilator.vlt` |
| `make elab` | Elaborates the whole design in synthesis and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make test` | Every CI suite on Verilator from a random start with assertions and coverage on, and the simulator's share (the smoke set and one short test of most top-level suites), then the result check of both against `dv/known_issues.txt` |
| `make coverage` | Judges the line, branch and cover-point coverage of the Verilator runs that `make test` left in the build folder, and runs no test |
| `make regress` | Every CI suite on the simulator, then the result check (outside CI, before each release) |
| `make mutants` | Applies each drawn mutant of `dv/mutants.tsv` to a copy of the tree and runs the test of its row. Every mutant must be killed, proved equivalent or waived |
| `make formal` | The formal proofs and cover checks of `formal/`, three at a time |
| `make model` | The page-lifecycle protocol models and their planted checks (outside CI) |
| `make sim-<suite>`, `make sim-verilator-<suite>` | One suite on the simulator or on Verilator |
| `make synth`, `make synth-<unit>` | Synthesis of the whole top, or of one unit at its layout configuration, at the ASAP7 slow corner (outside CI) |
| `make pnr PNR_UNIT=<unit>` | Synthesis and layout of one unit, with the routed result checked at both corners (outside CI) |
| `make eqcheck PNR_UNIT=<unit>` | Proves the routed netlist of that unit equal to its RTL (outside CI) |
| `make gate` | Synthesizes `arn_top` at `CFG_SIM` when no netlist is in the build folder, checks the netlist against a recorded RTL run and from an unknown reset state, and judges both against `dv/known_issues.txt` (outside CI) |

`COCOTB_TEST_FILTER=<regex>` runs only the tests it matches, `BUILD=<folder>`
puts the build in another folder and `SEED=<n>` changes the random seed. A failed
cocotb test does not change the simulator's exit code, so the result check reads
each suite's results file and exit code, prints every test as PASS, FAIL or
KNOWN ISSUE, and fails on any failure that `dv/known_issues.txt` does not list.
The verification guide lists the suites and what each target runs.

CI runs `bash .ci/run`, which installs the Python packages and runs `make lint`,
then `make test` with one job per core while `make formal` and `make mutants`
(half as many jobs as cores) run beside it, then `make coverage` and `make
elab`. Every stage runs even when another one fails, and the run prints the time
of each stage and fails if any stage failed. `CI_JOBS=<n>` and
`CI_MUTANT_JOBS=<n>` in the environment set the job counts.

## Synthesis and layout

Each unit, and the glue block `arn_sys` that holds the `m_axi_sys`
multiplexer, is laid out on its own at the configuration of its row (see the
implementation guide, section "Configurations"), and its routed netlist is
proved equal to its RTL at that configuration. Every port has half the clock on
each side, and the reset input is timed, so recovery and removal are checked.
Slack is given at the slow (WC) and fast (BC) corners. Every run has no unrouted
net, no antenna violation and no macro pin off the grid, and passes every check
of the layout flow. Every row was run with `make pnr PNR_UNIT=<unit>
SYN_THREADS=2` and `make eqcheck PNR_UNIT=<unit> SYN_THREADS=2`, with
`EQ_WALL=1200` for `arn_bt` and `EQ_WALL=900` for `arn_pv` and `arn_mrg`, on RTL
of that block equal to this tree's. The `arn_bt` row comes from this tree, and
the other rows from the tree before its walker lines, which changed no other
block.

| Unit | Configuration | Cells (synthesis) | Cells placed, macros, area | Setup WC, BC | Hold WC, BC | Recovery WC, removal BC | Router DRC | Equivalence | Layout check |
|---|---|---|---|---|---|---|---|---|---|
| `arn_hz` | default | 15,563 | 17,471, none, 2,172 um^2 | 206.65 ps, 619.73 ps | 53.04 ps, 14.64 ps | 695.94 ps, 172.54 ps | 0 | proved | pass |
| `arn_alloc` | default | 13,310 | 49,287, 48, 165,904 um^2 | 368.14 ps, 719.50 ps | 83.17 ps, 9.14 ps | 368.14 ps, 222.70 ps | 0 | proved | pass |
| `arn_csr` | `CFG_LAYOUT_CSR` | 22,160 | 32,750, 2, 4,705 um^2 | 634.94 ps, 842.71 ps | 57.26 ps, 8.02 ps | 835.74 ps, 160.19 ps | 0 | proved | pass |
| `arn_cmd` | `CFG_LAYOUT` | 40,724 | 73,724, 15, 12,995 um^2 | 207.23 ps, 628.18 ps | 67.53 ps, 6.63 ps | 622.01 ps, 147.11 ps | 0 | proved, with an x of the reference taken as a don't-care | pass |
| `arn_bt` | `CFG_LAYOUT` | 87,702 | 102,937, 3, 18,104 um^2 | 140.58 ps, 738.26 ps | 65.76 ps, 12.71 ps | 517.87 ps, 165.50 ps | 0 | proved, with an x of the reference taken as a don't-care | pass |
| `arn_app` | `CFG_LAYOUT` | 87,712 | 120,429, 48, 28,615 um^2 | 228.29 ps, 672.82 ps | 63.60 ps, 15.02 ps | 559.08 ps, 169.79 ps | 0 | proved, with an x of the reference taken as a don't-care | pass |
| `arn_fch` | `CFG_LAYOUT_FCH` | 158,559 | 240,337, 80, 131,577 um^2 | 148.34 ps, 625.16 ps | 80.33 ps, 26.49 ps | 158.48 ps, 304.98 ps | 0 | proved | pass |
| `arn_qk` | `CFG_LAYOUT` | 46,147 | 56,052, none, 7,516 um^2 | 517.18 ps, 846.75 ps | 53.18 ps, 18.14 ps | 891.58 ps, 151.31 ps | 0 | proved | pass |
| `arn_smx` | default | 166,544 | 198,675, none, 26,081 um^2 | 387.31 ps, 736.33 ps | 74.06 ps, 7.92 ps | 552.47 ps, 208.57 ps | 0 | proved | pass |
| `arn_pv` | `CFG_LAYOUT` | 40,339 | 47,124, none, 5,958 um^2 | 524.67 ps, 798.55 ps | 45.67 ps, 0.83 ps | 868.80 ps, 149.24 ps | 0 | proved, with an x of the reference taken as a don't-care | pass |
| `arn_mrg` | `CFG_LAYOUT` | 67,206 | 81,382, none, 11,003 um^2 | 138.91 ps, 720.66 ps | 70.21 ps, 14.77 ps | 686.90 ps, 161.58 ps | 0 | proved, with an x of the reference taken as a don't-care | pass |
| `arn_sys` | default | 6,078 | 10,453, none, 1,216 um^2 | 466.50 ps, 816.72 ps | 33.32 ps, 14.26 ps | 1,120.57 ps, 131.85 ps | 0 | proved | pass |

The implementation guide gives the synthesis of the whole top, the timing work
of each unit and the constraints, and `tools/README.rst` describes the tools.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | Package, common modules, units, top level and the file lists `arn.f` and `macros.f` |
| `dv/` | Top-level and unit testbenches, the reference model, the mutant table and the known-issues list |
| `doc/` | Interface specification (`interface.rst`), design review (`design_review.rst`), verification guide (`verification.rst`) and implementation guide (`implementation.rst`) |
| `syn/` | Timing constraints and the layout flow settings |
| `sw/` | C register header |
| `model/` | Protocol models of the page lifecycle |
| `lint/` | Lint waivers |
| `formal/` | Formal harnesses, proof files and the proof runner |
| `tools/` | Everything that names a particular tool of the flow, described in `tools/README.rst` |

## Known issues

Failing tests, listed in `dv/known_issues.txt`, where they do not fail CI:

- `test_latency_cold` and `test_local_latency_cold` miss the 1,500-cycle target in BF16 (see Results), because the descriptor, block-table and first page-read round trips and the page and output transfers of a cold job come close to the target on their own, as the interface specification's section "Performance targets" sets out. The FP8 cold cases pass.
- `test_cow_other_sequences_run` fails because compute and records follow dispatch order by design, so while a copy-on-write waits for its source the records of other sequences' later jobs are held back, although their page data lands on time.

Missed targets, and checks not met or not run:

- The target of no negative path before the synthesis estimate's repair is missed, by the synthesis step of `make pnr PNR_UNIT=<unit>` on this tree (`near_paths.txt`, one attempt each), in `arn_mrg` (-282.4 ps, into its output converter), `arn_fch` (-255.9 ps, the K port's tag count from its registered read beat), `arn_alloc` (-209.8 ps, from its picked request into the request stage), `arn_app` (-94.1 ps, inside its FP8 conversion), `arn_bt` (-44.4 ps, the local lookup's tail slot from its slot unit's ring length) and `arn_cmd` (-9.9 ps, its control sequencer's state). `arn_hz`, `arn_csr`, `arn_qk`, `arn_smx`, `arn_pv` and `arn_sys` have none. The estimate meets 400 MHz in every unit, and every layout passes at both corners.
- `arn_fch`, `arn_mrg`, `arn_bt`, `arn_smx`, `arn_app` and `arn_cmd` are laid out past the layout rule's 40,000 cells a block. The fetch unit's store write queues and the merge unit's output lanes and job tables do not scale with the configuration struct, `arn_app` grew with the registers of its requests, job and settings that the port budgets need, no smaller layout configuration of `arn_bt` or `arn_cmd` was tried, and `arn_smx` passes whole. Every block passes every layout check at both corners and has an equivalence proof.
- The long suites outside CI (`top_local_long`, `top_perf_long`, `top_resize_long`, `top_gaps_long` and `top_chunk_perf_long`) were not run on this tree. On release 1.0, `top_local_long` and `top_perf_long` ran only on Verilator (`make sim-verilator-<suite>`), because the simulator took about 85 minutes for one 130,000-cycle job.
- No mutant has been drawn over the chunk lines, and the formal property of the design review's P5 is not written. The mutant table holds 28 rows, because the lines of rows 3 and 4 were rewritten for chunk passes (`dv/mutants_removed.tsv`).
- A rehearsal of `.ci/run` on a clean clone of this tree (before its last change, a clean-up of the translation cache's source that changes no logic) with an empty HOME and all 8 cores, with nothing else running, passed in 31 min 39 s: lint 33 s, `make test` 1,856 s (every test passed but for the three listed ones), `make formal` 235 s, `make mutants` 715 s, coverage 91.9% of lines and 94.9% of branches and all 332 cover-point bins. That misses the half-hour aim by 1 min 39 s (an earlier rehearsal of the same code, beside other runs, took 32 min 34 s). The test stage grew by about 150 s over the tree before the walker lines, with the new shared-lines test and the baseline run of mutant 37's local-layer test. No rehearsal on two cores was run on this tree. `make regress` (the simulator's run of every suite) was not run on this tree.
- No rehearsal of CI on all 8 cores was run on the release 1.0 tree. A two-core rehearsal passed in 41 min 28 s.
- The allocator's `reserve` cover task (`formal/alloc_hz`) was stopped unfinished, so the refused local allocation of the weaknesses below is not shown on this allocator.

Verification gaps:

- The page monitor starts a copied page's use at the first write into its copy range after the copying job's doorbell, because it does not see the admission, which can give a false fault but not hide one.
- The two KV read port models draw their latencies from one random generator in an order that Verilator's random initial values change, so a seed follows other timing on Verilator than on the simulator. Each run is still repeatable.
- `test_gap_epoch_wrap` runs only in `top_gaps_long`, outside CI, because no shorter test can reach the wrap of `EPOCH`.
- The window of 32,768 tokens slides only in `top_local_long`, because its jobs are too long for CI, and the bubble of a shrink is judged on W = 8,192 to 128, because the simulation pools hold only one open sequence of W = 32,768.
- The memory model accepts a KV write of whole 128 B rows at any 128 B offset, because an FP8 append of several rows can start on an odd row and the burst does not give the page's format. A BF16 append at a 128 B offset therefore shows only in the comparison of stored rows with the model.
- The arrival-order tests do not show that partials were merged in arrival order, and the FP8 row-pair gate test relies on timing to see a read wait.
- No directed test runs a later job of the table during a copy-on-write, an ABORT of a copying job, a copy whose source has a sharer's appends in flight, or a copy that meets a full tracker, and copied pages are checked through later outputs and the tables, not byte for byte.
- The random mix requires each of its cases of its full seeds together, not of each seed, because the design's timing decides which seed reaches which case. The cases that it posts on purpose at the end of a seed are reached by some seeds only.
- The random mix predicts an OPEN's or FORK's reservation outcome when it posts the command, while the engine decides at dispatch, so it posts no CLOSE or ABORT while a command that it predicts refused is in flight.
- The OPEN undo after a refused page (the design review's finding A3) is not reached. Its test, `test_open_entry_error_after_abort_under_slow_reads`, cannot get the OPEN refused, because a cancelled job reads every page before its record.
- No test fails an entry write while its translation-cache line is still filling (the design review's finding E2), so the read error that such a line then gives (see the weaknesses below) is not shown.
- A CLOSE after a window shrink's flip but before the walker reaches a table with an invalid header returns the old ring length, and no test reaches that order, which depends on timing.
- The host's check that no row is read before its append starts at the append that began the page's current use, so an early read of a job's own row before that append shows only as a wrong output.
- `top_errors` checks the register view of a POOL_RESIZE through register reads, which are too slow to see the gap, so only the `top_local` test of the same name, which samples every cycle, can fail on it.

Weaknesses found by reasoning or probes, with no failing test:

- CLOSE reads a local table up to the largest ring length that its layer has had since reset, so after a large shrink every CLOSE reads entries that are all zero.
- An entry written into a translation-cache line while the line fills reads back as a read error if its own beat of the fill fails, until the line is read again.
- A table with an invalid header whose remap failed is not counted exactly in the committed count after a later window change the other way.
- A remap clears each kept ring page that moves before it writes the page into its new slot, so a step writes up to `R_old` + `R_new` entries. After a failed clear it releases the kept pages that it had already taken out of the table.
- During a remap, every job of a layer being remapped and every control command waits for the whole walker step, and each such job first waits for the block-table stage to empty. Only jobs of other layers run beside a step.
- A walker step's table reads share `m_axi_sys` with the descriptor and query reads of jobs of other layers, so a job that runs beside a step can find its descriptor read data behind the step's fill beats. In probe runs of the input of `test_shrink_remap_no_bubble_shared_lines` with the rounds every 150, 200 or 250 cycles, at which the jobs fall further behind with each round even in the NOP run, jobs of the first rounds of the remap took up to 16, 20 and 12 cycles more than with the NOP. The measured jobs made the same table reads in both runs, so the translation cache is not the cause. By reasoning it is the step's own traffic on `m_axi_sys`, which every later job waits behind once the jobs queue. No test in the tree runs those rates.
- The walker lines of the translation cache take about 15,000 cells of `arn_bt` at its layout configuration (87,702 against 72,676 before them, by the synthesis step of `make pnr PNR_UNIT=bt`).
- A walker step starts only once the block-table stage has drained, and a job that arrives during that wait after the four that go first waits for the drain too. A step sends its entry writes only while the translation cache's write queue is empty, so a busy sys write port lengthens a remap. The total time of a remap beside such traffic was not measured.
- A shrink returns its reservation at the end of the table's step, not at its start, and a failed remap write is reported but not retried.
- A COMMIT taken within about 68 cycles of a write of a layer's kind, head count or window, or of `NUM_LAYERS`, waits for the grow sum before its check.
- The pool mover carries single IDs only in cycles with no allocation, and an allocation borrows owed IDs only when enough are owed for all of it.
- A slide or ring page copy whose local-page allocation is refused waits in the block-table stage, with the jobs behind it, until a page returns. By reasoning the refusal cannot be reached with the specification's sizes, and no test reaches it.
- Admission takes one descriptor at a time (about 4 cycles a NOP), and OPEN waits up to about 67 cycles after each COMMIT while the per-sequence need is summed again.
- The score unit caps a rescale step at 255 and the merge caps its sum shift at 63, which by reasoning leaves an error below 2^-234 of the largest \|V\| that no test reaches.
- A copy's 1 KB write bursts go out one at a time after the B responses of the job's own append, which is most of the time that a copy adds to its job (see Results).
- Records are written in dispatch order, so a slow copy source delays the records of other sequences' later jobs, and dispatch stops when the merge unit's 16 job entries are taken. The append of a copying job can wait for one burst of its own copy.
- Reads of different words of the reference counts run at half rate, because the count RAM is single-port.
- The sys read hold keeps a job's query and new K and V reads behind its table reads only for a job that the block-table stage starts at once, and not through a stall of the translation cache; the reads of other jobs may go first, which the interface specification leaves free.
- A job's hold of the sys reads also applies to warm jobs, which need no table read, so warm jobs take up to about 20 cycles longer than without it. The cache does not report hits early enough to skip it.
- A chunk whose new K or V read, or copy-source read, fails can still write output rows of its passes, which the interface specification allows (section "Errors"). No test looks at those outputs.
- Control commands (COMMIT, POOL_RESIZE, OPEN, CLOSE, FORK, ABORT) are taken from a ring head only while both the job and the control paths of the command unit are idle, so a COMMIT can wait in admission behind a job that waits for queue room. Its acknowledgement bound still holds, because that job runs in the old epoch.
- The equivalence proofs of `arn_cmd`, `arn_bt`, `arn_app`, `arn_pv` and `arn_mrg` let the netlist give any value where the reference holds an x from a read past the end of an array, so they do not show what those reads give.
- The port delays use one clock latency, the slow corner's tree, at both corners, so fast-corner hold is pessimistic on outputs and optimistic on inputs. Eight units repair hold to 40 or 45 ps to pass, and `arn_pv` keeps 0.83 ps, `arn_cmd` 6.63 ps and `arn_bt` 12.71 ps of hold slack there.
- The via blockages over the macros stay in the routed database that the layout check reads, so the router's violation count leaves out the supply vias that meet them. Only `arn_app` and `arn_fch` were checked with the blockages deleted, because the same check of `arn_bt` ran out of memory.
- Mutant 19 (the length of the table cache's line fills) survives the top-level smoke tests, because only the interleaved-beat tests see the wrong table entries that follow.
- Some arithmetic concatenates literal zeros for a shift or a zero extension (`arn_app_copy`, `arn_app_cvt`, `arn_cmd_heads`), and the register images in `arn_csr` and `arn_fch_port` are built by concatenation.
- Of the compute and merge modules whose widths were renamed, `arn_smx`, `arn_qk_dot` and the merge submodules other than `arn_mrg_sum` were not proved equal to their earlier RTL, so they rest on the tests.
- `arn_bt` is past 600 lines of logic (727, counted without the port list, the assertion block, blank lines and comments), and `arn_app` (629) and `arn_alloc` (607) are just past it, although the chunk passes, segments and table checks of the block-table stage, its translation cache's entry banks and writes, and the segment appends each have modules of their own. `arn_top` holds 650 such lines, almost all of them unit instances with one port a line.
- If the first page-list lookup of a chunk's shared first segment, appended in place, fails, the tracker registration of that page, which stands for the copy source, is never closed by a read. By reasoning this can hold a page in the tracker, and no test reaches it.
- A chunk keeps its row buffer in the append unit until its last segment is taken, so while it runs at most seven later jobs are dispatched into that unit.
- Each pass of a chunk looks up its whole page list through the translation cache again.
- The layout configurations hold one query row a pass, where a one-token job of several heads gets one pass a head in the score and merge units but the two passes of the block-table stage. These configurations are only synthesized and laid out, never simulated at the top.
- The chunk logic of the block-table, append and merge units is tested at the top level only. Unit testbenches were used while it was written and were not kept, because only the allocator with the tracker and the score path with the softmax keep testbenches of their own.
- The protocol models are small (one local table per sequence, one token a page, resizes of one page), and the interface specification's section "Protocol models" lists what they leave out.
