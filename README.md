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
default). The requirement's latency case is a local job with one sink page and
128 window tokens (S = 4, W = 128, t = 160 or 161, 8 heads) at 200-cycle read
and write-response latency. A global job of the same size (161 keys) is measured
beside it.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Latency of the local case, doorbell to the record's last W beat, BF16, warm and cold translation cache | at most 1,500 cycles | 1,390 and 1,395 cycles (1,595 and 1,600 to the interrupt) | `make test` (`test_local_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,281 and 1,281 cycles (1,486 and 1,486 to the interrupt) | `make test` (`test_local_latency_fp8_warm`, `_cold`) |
| Latency of a global job of 161 keys, BF16, warm and cold | at most 1,500 cycles | 1,499 and 1,503 cycles (1,704 and 1,708 to the interrupt), cold missed | `make test` (`test_latency_warm`, `_cold`) |
| The same in FP8 | at most 1,500 cycles | 1,281 and 1,285 cycles | `make test` (`test_fp8_latency_warm`, `_cold`) |
| Outputs within 1 BF16 ulp or 2^-12 of max \|V\| | at least 99.9% | every checked job of `make test` meets it (a test fails on any job below 99.9% or with an output beyond 4 units). Over the FP8 suite, 100% of 168,448 outputs | `make test` (`test_fp8_accuracy_summary`) |
| Worst output error | at most 4 ulps | 0.50 ulp (FP8 suite, rescale and read-rate tests) | `make test` |
| KV read utilization, FP8 decode of 32 sequences (16 local with W = 1,024 and S = 4, 16 global up to t = 4,093), read latency 100 to 400 cycles, 10% backpressure | at least 85% of 128 B/cycle | 90.0% (115.2 B/cycle) | `make sim-top_perf_long` (`test_kv_rate_full`) |
| The same, 6 sequences and 12 jobs | at least 85% of 128 B/cycle | 89.9% (115.0 B/cycle) | `make test` (`test_kv_rate_short`) |
| Commit acknowledgement after the last old-epoch job | at most 256 cycles | 17 cycles idle, 9 to 55 cycles under output traffic on the other rings | `make test` (`test_commit_ack_idle`, `test_commit_ack_output_traffic`) |
| Acknowledgement of each kind of epoch change behind old-epoch jobs on three rings | at most 256 cycles | scale COMMIT 9, POOL_RESIZE to global 22 and to local 21, window grow 12, window shrink 9 cycles (53 to 72 cycles to the record's B response) | `make test` (`test_r11_ack_every_change`) |
| Dispatch bubble of a commit for other sequences | none | 0 cycles against the same traffic with a NOP in place of the COMMIT | `make test` (`test_commit_no_bubble`) |
| Dispatch bubble of a window shrink and of a POOL_RESIZE | none | 0 cycles for both against a NOP, 18 of 21 jobs of the other rings dispatched while the change waited 4,030 cycles | `make test` (`test_resize_no_bubble`) |
| Other sequences' jobs while a shrink of W = 8,192 to 128 is remapped (S5) | no bubble | doorbell to the new K or V read at most 79 cycles during the remap against 83 before the COMMIT, doorbell to record at most 625 cycles against 505 | `make test` (`test_s5_shrink_bubble`) |

The specification's section "Performance targets" says how each figure is
measured at the ports. With 10% of cycles paused on the KV read ports, the ports
themselves carry at most 115.2 B/cycle, so the read-rate figure is at that
ceiling.

The random suite (`top_random`, in `make test`) runs three fixed seeds of a
global BF16 mix and five of the full mix over all four rings: global and local
layers in BF16 and FP8, OPEN with and without history, JOB, CLOSE, ABORT with
jobs in flight, FORK with copy-on-write, scale, FP8 and window COMMITs,
POOL_RESIZE and injected error responses, under random latency, pauses and
interleaved read beats. Every record and output is checked against the
reference model, and page conservation through the registers and the tables at
the end.

The top-level tests sample cover points of the test plan with cocotb-coverage
(opcodes, statuses, rings, head counts, positions in the page, page counts, FP8
head counts, passes and landing order) and write them to `coverage.xml` beside
the results. They are reported, not yet gated.

`make mutants` runs the drawn mutants of `dv/mutants.tsv` (deliberate test bugs,
each applied to a copy of the tree) for the units listed in the Makefile's
`MUTANT_UNITS`. The table has 30 rows. Two rows whose lines an earlier release
rewrote, and two rows that did not build, were moved to
`dv/mutants_removed.tsv`, and rows were drawn in their place. All 30 rows run in
CI. In the last run (`make mutants`, 1,507 s with 6 jobs on a loaded machine) 22
are killed by their tests, seven survive and are proved equivalent (four by eqy,
three that change only a reset value by the sequential miter of
`dv/scripts/reset_miter.py`, because eqy's proof treats two reset values as
equal, with the proof files in `dv/mutant_proofs/`), and one survives and is
waived with its reason (`dv/mutant_waivers.txt`): mutant 34 of `arn_csr` only
changes the order in which changed scale entries are copied into the new shadow,
which the specification leaves free. `arn_hz`, `arn_fch` and `arn_smx` drew no
row. The eqy proof of mutant 32 takes about 19 minutes of the run.

Line and branch coverage of the RTL comes from every suite of `make test` run
on Verilator from a random start with assertions on (`make sim-verilator`, then
`make coverage-verilator`): 94.7% of the line points and 97.3% of the branch
points in `rtl/units` and `rtl/common`, with no exclusion. In that run, on the
final RTL of this release and the testbench before the last fixes of the random
suite, 155 tests passed, none failed, and the two known issues failed as on the
simulator. Coverage is not a CI gate yet.

`make synth` synthesizes the whole top at the ASAP7 slow corner. Its last run,
on the final tree of this release, met 400 MHz by the synthesis estimate with
66 ps to spare (2,967,121 cells), with a path into the value array's products as
the latest one. Before the estimate's repair of wires and buffers, the same run
reports its worst slack as -557 ps, on a path of `arn_alloc` from the count of
held global pages through the free-page check into the address of the count
RAM. Neither is a sign-off figure. Unit by unit (`make synth-<unit>`, synthesis
estimate, on the merged resize work) the margins are 60 ps (`csr`), 36 ps
(`bt`), 10 ps (`hz`), 9 ps (`alloc`) and 0 ps (`cmd`, a path of the descriptor
fetch), and from the earlier release 27 ps (`qk`), 24 ps (`fch`), 14 ps
(`app`), and 1 ps each for `pv` and `mrg`; `smx` was not rerun. `make pnr PNR_UNIT=hz`, run on the `arn_hz` of the earlier release
(before its deferred frees carried a pool bit), reached a routed layout with no router DRC violation, 168 ps of setup
slack and 37 ps of hold slack. `arn_alloc` was laid out in an earlier release,
before this release's changes to it. No other unit has been laid out, and no
netlist has been checked for equivalence yet.

## Running

You need Verilator 5.052, slang, Python 3 with the packages in
`dv/requirements.txt`, and the simulator, synthesis and equivalence-checking
tools that `tools/README.rst` lists with their versions and the steps they run.
The tool commands themselves are in `tools/flow.mk` and `tools/synth.mk`.
CI runs `bash .ci/run`, which installs the Python packages and runs `make lint`,
`make test`, `make elab` and `make mutants`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design, waivers in `lint/verilator.vlt` |
| `make test` | All cocotb suites on the simulator (unit suites and the top level), then the result check against `dv/known_issues.txt` |
| `make elab` | Elaborates the whole design in synthesis and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `make mutants` | Applies each drawn one-line mutant of `dv/mutants.tsv` to a copy of the tree and runs the test named in its row; every mutant must be killed, proved equivalent or waived |
| `make model` | Runs the page-lifecycle protocol models with rumur and their planted checks (outside CI) |
| `make sim-verilator` | Every suite on Verilator from a random start, with assertions and line and branch coverage (outside CI) |
| `make coverage-verilator` | The line and branch coverage of `rtl/units` and `rtl/common` from those runs |
| `make synth` | Synthesis of the whole top at the ASAP7 slow corner (outside CI) |
| `make pnr PNR_UNIT=<unit>` | Synthesis and the OpenROAD flow for one unit, with the routed result checked (outside CI) |

`make sim-<suite>` runs one suite: `unit_alloc_hz` and `unit_qk_smx` (the unit
testbenches), and the top-level suites `top` (main path and second-review
cases), `top_local` (local layers, reservations, ABORT and the ring halt),
`top_fp8` (FP8 and arrival order), `top_fork` (FORK and copy-on-write),
`top_epochs` (commits and acknowledgements), `top_rings` (ring shares),
`top_resize` (window grow and shrink, the remap and the design-review cases of
reconfiguration), `top_resize_pool` (POOL_RESIZE, acknowledgements and dispatch
bubbles of every epoch change), `top_random` (random command mix) and
`top_perf` (read rate). Two long suites
run outside CI: `top_local_long` (a window of 32,768 tokens sliding) and
`top_perf_long` (the full read-rate case).
`COCOTB_TEST_FILTER=<regex>` in the environment runs only the tests it matches.
`BUILD=<folder>` puts the build in another folder and `SEED=<n>` changes the
random seed. A failed cocotb test does not change the simulator's exit code, so
`make test` reads each suite's results file and exit code, prints every test as
PASS, FAIL or KNOWN ISSUE, and fails on any failure that `dv/known_issues.txt`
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
| `tools/` | Everything that names a particular tool of the flow |

## Known issues

Failing tests (also in `dv/known_issues.txt`, where they do not fail CI):

- `test_latency_cold`: a cold BF16 global job of 161 keys takes 1,503 cycles to
  its record's last W beat against the 1,500-cycle target. The plan's budget
  predicted this miss for cold BF16 jobs. The requirement's own case, a local
  job with one sink page and 128 window tokens, meets the target in both
  formats, warm and cold. The warm global case passes at 1,499 cycles, so no
  stage can be added to the job path without a miss.
- `test_r2_close_during_copy`: the block-table stage waits for a copy-on-write
  to finish, so the sibling's CLOSE completes only after the copying job, and
  the test cannot reach the race window of design-review row R2. No data error
  is seen. A slow copy source also holds back the jobs and commands of every
  other sequence while it lasts.

Verification gaps:

- Cover points are reported, not gated, and no cover-point goal is set yet.
- The FORK tests check FORK records and tables themselves, because the host's
  record check expects zero page counts on a FORK record and its table read-back
  refuses a page that two tables share.
- The page monitor that fails on a read of a reused page knows BF16 pages only,
  so it is not attached in the FP8 and ABORT tests. The ring-halt test halts a
  ring that carries only NOPs.
- The sliding window of 32,768 tokens runs only in `make sim-top_local_long`
  (about 130,000 cycles a job). `top_local` checks the OPEN and CLOSE of such a
  window.
- The arrival-order tests show right results under out-of-order landing and that
  landing was out of order, but not that partials were merged in arrival order.
  The FP8 row-pair gate test relies on timing to see a read wait.
- A FORK that meets a read error on the parent's table, ``ST_RETRY`` for want of
  a spare page of a shared sequence, and the epoch counter's wrap are not tested.
- Resize is not tested with FP8 layers, with an ABORT or a block-table error
  during a remap, or with windows at logical pages of 16,384 or more. S4 is
  covered for an OPEN in progress at the flip, not for a FORK, CLOSE or ABORT.
  With the simulation pools of 2,048 pages only one sequence of W = 32,768 can
  be open, so the bubble of a shrink is judged on W = 8,192 to 128
  (`test_s5_shrink_bubble`) and the shrink from 32,768 only logs its timings.
- The random mix posts one to four window COMMITs and POOL_RESIZEs per full
  seed. On its fixed seeds no window COMMIT ends in RETRY and no shrink releases
  a ring page, so those paths are covered by `top_resize` alone. It forks only
  idle parents, closes only idle sequences, and injects no append, block-table,
  descriptor or record error.
  Copy-on-write pages are checked through later outputs and the tables, not
  byte for byte.
- The host's check that no read of a row is issued before its append starts at
  the append that began the page's current use, because reads of the page's
  previous use may still be in flight. An early read of a job's own row before
  that append would show only as a wrong output.

Weaknesses found by reasoning or probes, with no failing test:

- A failed block-table entry write during a window slide leaves the entry naming
  the page that the slide released, so a later CLOSE could release it a second
  time. A failed write on a translation-cache line that is still filling is not
  re-read, and the walker's own write errors keep their values in the cache.
- The background walker takes the bits of a ring's newest logical page above
  its 14-bit `LPAGE` as 0, so a window change is supported only while the
  changed layers' rings map logical pages below 16,384 (positions below
  524,288), as the specification says. A job's own remap uses its position and
  has no such limit.
- During a remap, every job of a layer being remapped and every control
  command waits for the whole walker step, and each such job first waits for the
  block-table stage to empty. Only jobs of other layers run inside a paused
  step. A 1,025-entry shrink step took 6,554 cycles before the pause was added.
- A shrink returns its reservation at the end of the table's step, not at its
  start. A table whose header cannot be read stays at its old layout after
  `REMAP_BUSY` clears, and a failed remap write is not retried or reported.
- A COMMIT taken within about 68 cycles of a write of a layer's kind, head
  count or window, or of `NUM_LAYERS`, waits for the grow sum before its check.
  POOL_RESIZE changes the free counts and sizes a few cycles before `EPOCH`
  increments, so a register read can see the gap.
- The pool mover carries single IDs only in cycles with no allocation, and an
  allocation borrows owed IDs only when enough are owed for all of it.
- A local-page allocation that fails during a ring copy is only asserted, not
  handled. The reservation rule makes it unreachable.
- If the OPEN walker maps fewer global pages than admission held for it, the rest
  stay held until the next `POOL_INIT`. A failed OPEN or FORK that returns its
  whole hold after the walker drew part of it fires an assertion.
- Admission takes one descriptor at a time (about 4 cycles a NOP), and OPEN waits
  up to about 67 cycles after each COMMIT while the per-sequence need is summed
  again.
- The score unit caps a rescale step at 255 and the merge caps its sum shift at
  63. The error that this leaves is below 2^-234 of the largest |V| by
  reasoning, and no test reaches it.
- Copy reads wait for any append to their page and always use `m_axi_kv0`.
- Reads of different words of the reference counts run at half rate, because
  the count RAM is single-port.
- Timing margins by the synthesis estimate are 0 ps in `arn_cmd` and 1 ps in
  `arn_pv` and `arn_mrg`, and the allocator's path from the held-page count to
  the count RAM's address is 557 ps short before the estimate's repair (see
  Results).
- `arn_cmd.sv` is about 1,400 lines and `arn_bt.sv` about 1,010, and
  `arn_bt_emit.sv`, `arn_bt_walk.sv`, `arn_alloc.sv`, `arn_csr.sv` and
  `arn_csr_epoch.sv` have 710 to 760 lines each, past the 600-line guide for
  splitting a module.
- The protocol models are small (one local table per sequence, one token a page,
  resizes of one page). The interface specification's section "Protocol
  models" lists what they leave out.

Features specified but not built are listed above and in the interface
specification's "Implementation status".
