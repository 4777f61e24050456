# Arneb-ATTN

Arneb-ATTN is a decode-attention engine with a paged key-value cache for models
that mix sliding-window layers (with a few permanent sink tokens) and global
layers. It serves 256 sequences at head dimension 128, with 2,048 BF16/FP8
multiply-accumulators, local and global page pools of up to 65,536 pages each,
and 51.2 GB/s of KV read bandwidth at 400 MHz in the ASAP7 reference flow.

Each job is one decode step of one sequence, layer and KV head. The host posts
jobs and control commands on four submission rings in device memory, and the
engine writes BF16 outputs and completion records back to memory. Windows,
softmax scales and pool sizes change in operation through epoch-based commits,
without draining the batch.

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

### Runs now

- All eleven units at the top level, through the final ports and unit interfaces:
  register access with byte strobes, the shadow configuration bank and COMMIT with
  its acknowledgement record, four submission rings with weighted round-robin
  fetch, admission with RETRY, OPEN with an initial length, JOB, CLOSE, and
  completion records written only after their data's write responses
- Global layers in BF16, with one or two passes for 1 to 16 query heads, the
  512-entry translation cache, the append of the new token with the read gate,
  page reads on both KV ports with interleaved read beats, and in-order handoff to
  the compute pipeline
- Error statuses, faulted sequences, the error log and the interrupts, as the
  error tests exercise them (read and write error responses, a sequence that is
  not open, invalid block-table entries, bad parameters, RETRY)

### Specified, not yet built

- Local (sliding-window) layers, sink tokens, ring block tables and page
  reservations
- FP8 E4M3 KV pages with per-KV-head scales, and FP8 conversion on append
- FORK with copy-on-write of shared tail pages (FORK completes with
  `ST_BAD_OPCODE` in this release)
- POOL_RESIZE (completes with `ST_BAD_OPCODE` in this release)
- Window resize with ring remap by a background walker
- Merging of page partials in arrival order (pages are merged in page-list
  order)
- Cancelling of in-flight jobs by ABORT (ABORT waits for them and closes the
  sequence as CLOSE does)
- Ring halt on a completion-record write error

Each of these features is specified in full in the interface specification,
and its section "Implementation status" lists them.

## Results

Each figure below was measured by the make target named beside it, on the
simulation configuration (pools of 1,024 pages, every other size at its
default). The requirement's latency case is a local job with one sink page and
128 window tokens. Local layers are not built, so the figure is for a global BF16
job of the same size (t = 160, 161 keys, 8 heads) at 200-cycle read and
write-response latency.

| Target | Required | Measured | Make target |
|---|---|---|---|
| Job latency, doorbell to the record's last W beat, warm translation cache | at most 1,500 cycles | 1,499 cycles (1,704 to the interrupt) | `make test` (`test_latency_warm`) |
| Job latency, cold translation cache | at most 1,500 cycles | 1,503 cycles (1,708 to the interrupt), missed | `make test` (`test_latency_cold`) |
| Outputs within 1 BF16 ulp or 2^-12 of max \|V\| | at least 99.9% | 100% of 75,776 outputs over 31 top-level tests | `make test` |
| Worst output error | at most 4 ulps | 0.50 ulp | `make test` |
| KV read utilization, FP8 mixed decode | at least 85% of 128 B/cycle | not measured: FP8 and local layers are not built | |
| Commit acknowledgement after the last old-epoch job | at most 256 cycles | not measured: the test is not written yet | |

The top-level tests sample cover points of the test plan with cocotb-coverage
(opcodes, statuses, rings, head counts, positions in the page and page counts)
and write them to `coverage.xml` beside the results. They are reported, not yet
gated.

`make mutants` runs the drawn mutants of `dv/mutants.tsv` (deliberate test bugs,
each applied to a copy of the tree) for the units listed in the Makefile's
`MUTANT_UNITS`. Of the 30 rows, the 27 of `arn_alloc`, `arn_app`, `arn_bt`,
`arn_cmd`, `arn_mrg` and `arn_qk` run in CI: 21 are killed by their tests, four
survive and are proved equivalent by eqy (`dv/mutant_proofs/`), and two survive
and are waived with their reasons (`dv/mutant_waivers.txt`). The rows of
`arn_csr` and `arn_pv` are held out of CI because one mutant of each survives
(see Known issues). `arn_hz`, `arn_fch` and `arn_smx` drew no row. Two drawn
rows did not build and were moved to `dv/mutants_removed.tsv`, and two more
were drawn in their place.

Line and branch coverage of the RTL, from the top-level tests on Verilator
(`make sim-top-verilator`, `test_main` only, zero start): 91.6% of the line
points and 94.0% of the branch points in `rtl/units` and `rtl/common`. In that
run 24 of 26 tests passed: `test_latency_cold` failed as on the simulator, and
`test_reset_values` hung under a change to the testbench wrapper that has since
been taken back. Coverage is not yet a CI
gate, and no exclusion has been written.

`make synth` synthesizes the whole top at the ASAP7 slow corner. It ran once,
before the last pipelining of the score and softmax paths, and met 400 MHz by the
synthesis estimate with 40 ps to spare (2,954,389 cells). That estimate is not a
sign-off figure. `make pnr PNR_UNIT=hz` and `PNR_UNIT=alloc` reached a routed
layout with no router DRC violation and positive setup and hold slack at both
corners (alloc with six max-slew violations of at most 11.6 ps, which the check
reports but does not fail on). No other unit has been laid out, and no netlist has been checked for
equivalence yet.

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
| `make mutants` | Applies each drawn one-line mutant of `dv/mutants.tsv` to a copy of the tree and runs the test named in its row; every mutant must be killed |
| `make model` | Runs the page-lifecycle protocol models with rumur and their planted checks (outside CI) |
| `make sim-top-verilator` | The top-level tests on Verilator with line and branch coverage (outside CI) |
| `make synth` | Synthesis of the whole top at the ASAP7 slow corner (outside CI) |
| `make pnr PNR_UNIT=<unit>` | Synthesis and the OpenROAD flow for one unit, with the routed result checked (outside CI) |

`make sim-<suite>` runs one suite (`unit_alloc_hz`, `unit_qk_smx` or `top`).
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

- `test_latency_cold`: a cold BF16 job of 161 keys takes 1,503 cycles to its
  record's last W beat against the 1,500-cycle target. The plan's budget
  predicted this miss for cold BF16 jobs. The warm case passes at 1,499 cycles,
  so no stage can be added to the job path without a miss.

Mutants held out of CI:

- Mutant 31 (`arn_csr`, the reset value of the read-half flag) survives its
  tests and looks equivalent, because every read sets the flag before it is
  used, but its equivalence proof did not finish in the time given.
- Mutant 16 (`arn_pv`, the FP8 hidden bit) survives because no top-level test
  can run an FP8 job until FP8 appends are built.

Verification gaps:

- From a random start state on Verilator, concurrent assertions are sampled at
  the clock edge that Verilator sees at time 0, before reset reaches the logic,
  and several fail there. With the error limit raised, the tests passed from a
  random start (30 of 31, the cold latency case excepted). The simulator itself runs
  the tests from an all-X start.
- Cover points are reported, not gated, and no cover-point goal is set yet.
- The memory model interleaves read beats only in the S2 tests, and each race
  test ran in one order only.

Weaknesses found by reasoning or probes, with no failing test:

- The landing write queue of each staging store has no proven bound: reads win
  every conflict, so a long run of reads on one bank could fill it. An assertion
  fails if it overflows, and the worst case seen was 3 of 8 entries.
- Reads of different words of the reference counts run at half rate, because
  the count RAM is single-port.
- The translation cache keeps a 4-bit generation per sequence, which can alias
  after 16 OPEN and CLOSE rounds of one sequence if a line survives that long.
- A block-table write error on a job's new tail entry is not reported in that
  job's status. A read error during CLOSE leaves the rest of that table's pages
  referenced.
- OPEN that runs short of pages takes pages before it finds the pool short and
  returns them, so the free count can dip meanwhile.
- Timing margins by the synthesis estimate are small in several units (17 ps in
  `arn_cmd`, 19 ps in `arn_bt`), and the tracker's ready depends on a 64-way
  compare of its request (port to port at unit level, 20 ps short there).
- The page-lifecycle models leave out reservations, POOL_RESIZE, a window grow,
  several jobs of one table in flight, and AXI errors.

Features specified but not built are listed above and in the interface
specification's "Implementation status".
