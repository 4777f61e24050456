=============================
Arneb-ATTN verification guide
=============================

Arneb-ATTN is verified mainly in simulation. cocotb testbenches drive the top
level and four groups of units, and a Python reference model predicts every
completion record, output, block table and pool counter. Every CI suite runs on
Verilator with assertions and coverage on, and a share of them also runs on the
event simulator (called the simulator below). Formal proofs at small sizes cover
the page accounting and a few unit invariants, one-line mutants applied to
copies of the RTL show that the tests can fail, and protocol models check the
page lifecycle of the architecture. The environment, host, reference model,
monitors and cover points of the top-level testbench, and the cases of each test
module, are described in the testbench's own README, "Top-level testbench", in
``dv/top``.


Suites
======

A suite is one testbench top with its test modules. You run one with ``make
sim-<suite>`` on the simulator or ``make sim-verilator-<suite>`` on Verilator.
``COCOTB_TEST_FILTER=<regex>`` in the environment runs only the tests that it
matches, ``BUILD=<folder>`` puts the build in another folder and ``SEED=<n>``
changes the random seed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Suite
     - What it covers
   * - ``unit_alloc_hz``, ``unit_qk_smx``, ``unit_csr``, ``unit_cmd``
     - The unit testbenches of the allocator with the tracker, the score array
       with softmax, the register unit and the command unit
   * - ``unit_qk_smx_small``
     - The score and softmax tests at the head dimension and heads a pass of
       ``CFG_LAYOUT``. ``unit_csr`` and ``unit_cmd`` run at reduced
       configurations too
   * - ``top``
     - The main path and the cases of the second review of the plan
   * - ``top_local``
     - Local layers, reservations, ABORT and the ring halt
   * - ``top_fp8``
     - FP8 layers and arrival order
   * - ``top_fork``, ``top_cow``
     - FORK and copy-on-write, and the time a copy-on-write adds to its job
   * - ``top_epochs``, ``top_rings``
     - Commits and acknowledgements, and ring shares
   * - ``top_resize``
     - Window grow and shrink, the remap and the design review's cases of
       reconfiguration
   * - ``top_resize_pool``
     - POOL_RESIZE, and the acknowledgements and dispatch bubbles of every
       epoch change
   * - ``top_gaps``, ``top_errors``
     - Further directed cases and the error paths
   * - ``top_accounting``
     - Page accounting after failed table accesses, lookups after a failed
       entry write and the order of a job's sys reads
   * - ``top_random_404`` to ``top_random_909``, ``top_random_global``,
       ``top_random_union``
     - The random command mix, one suite a full seed, the three seeds of the
       global BF16 mix, and the check that the seeds together reached every case
   * - ``top_epoch_load``
     - Acknowledgements of commits, and the dispatch bubble of a commit, a
       POOL_RESIZE and a window shrink while other rings run jobs under load,
       and of jobs of other layers while a shrink remaps four long rings
   * - ``top_perf``
     - The KV read rate on six sequences
   * - ``top_chunk``
     - Chunks against the same tokens run one at a time on a copy of the
       sequence, chunk positions, sinks, windows, FORK, lane masks and the
       model's row masks against the ONNX graph
   * - ``top_chunk_errors``
     - Read errors in a chunk's passes and on its new K, admission refusals,
       a race with POOL_RESIZE, slides behind a full tracker, ABORT, window
       shrinks, commits and the chunk length's limits
   * - ``top_chunk_perf``
     - The KV read rate of chunks on four sequences
   * - ``top_random_chunk_1``, ``top_random_chunk_2``
     - The random mix with chunks among one-token jobs

``make sim-top_random`` runs every random suite, and ``make sim-verilator``
runs every CI suite on Verilator with the result check only. The longest suites also run in
parts, so that no one suite holds up the end of a CI run. Part ``<suite>_<n>``
runs the tests that the Makefile's ``SPLIT_<suite>_<n>`` lists, and the suite of
the same name without the number runs the rest of its tests. The parts are
``top_1`` and ``_2``, ``top_local_1`` to ``_4``, ``top_fp8_1`` and ``_2``,
``top_resize_1`` to ``_3``, ``top_resize_pool_1`` and ``_2``, ``top_epochs_1``,
``top_gaps_1``, ``top_errors_1`` to ``_3``, ``top_chunk_1`` to ``_3`` and
``top_chunk_errors_1`` and ``_2``. A filter in the environment
overrides these lists, so ``COCOTB_TEST_FILTER=<regex> make sim-top`` runs the
matching tests of all of ``top``.

Five long suites run outside CI, each where CI keeps shorter tests of the same
feature. ``top_local_long`` slides a window of 32,768 tokens,
``top_perf_long`` and ``top_chunk_perf_long`` run the full read-rate cases of
decode jobs and of chunks, ``top_gaps_long`` runs the wrap
of ``EPOCH``, and ``top_resize_long`` runs
``test_window_grow_shrink_four_rings`` and ``test_pool_resize_under_traffic``,
whose features ``top_resize``, ``top_gaps`` and ``top_resize_pool`` keep in CI
with shorter tests. You run each with ``make sim-<suite>``.


Reading the results
===================

Every test is self-checking and stops on a cycle watchdog. A failed cocotb test
does not change the simulator's exit code, so every run writes its exit code
next to the suite's ``results.xml``, and the result check reads both. You can
judge a suite by hand::

   python3 dv/scripts/check_results.py <build>/sim dv/known_issues.txt <suite>

The check prints every test as PASS, FAIL or KNOWN ISSUE, and fails on a
failure that ``dv/known_issues.txt`` does not list, on a suite with no results
and on a non-zero exit code. Each line of that list names a test as
``<suite>.<test>`` followed by its reason. A name that starts with
``verilator:`` holds only for the Verilator runs of ``make coverage``, and a
cover-point bin listed as ``cover.POINT[BIN]`` with its reason is reported as a
known miss instead of failing ``make coverage``. A failed assertion of the
design does not fail its cocotb test, but the simulator then exits non-zero, and
the check reports that exit code as an assertion or error.


make test, make regress and CI
==============================

``make test`` runs every CI suite on Verilator from a random start, with
assertions and line, branch and cover-point coverage on. The simulator runs its
own share beside them: the smoke set of the mutant runs (``top_smoke``) and one
short test of most top-level suites (the ``<suite>_short`` suites, whose tests
the Makefile's ``EVENT_<suite>`` lists name). The unit suites, ``top_perf`` and
``top_resize_pool`` have no test that is short enough on the simulator, so they
run there only in ``make regress``, which runs every CI suite on the simulator
before each release, outside CI.

.. list-table::
   :header-rows: 1
   :widths: 34 18 30 18

   * - Suites
     - ``make test`` on Verilator
     - ``make test`` on the simulator
     - ``make regress``
   * - The unit suites
     - every test
     - none
     - every test
   * - ``top`` and its parts
     - every test
     - the smoke set (``top_smoke``) and ``top_short``
     - every test
   * - ``top_local``, ``top_fp8``, ``top_fork``, ``top_cow``,
       ``top_accounting``, ``top_epochs``, ``top_rings``, ``top_resize``,
       ``top_gaps``, ``top_errors`` and their parts
     - every test
     - one short test each (``<suite>_short``)
     - every test
   * - ``top_resize_pool``, ``top_perf`` and their parts
     - every test
     - none
     - every test
   * - The random suites
     - every test
     - one seed of the global mix (``top_random_short``)
     - every test
   * - The four long suites
     - none
     - none
     - none

The mutant runs of CI also run the tests that their rows name on the
simulator, among them some tests of ``unit_alloc_hz`` and ``unit_qk_smx``
(see Mutants).

CI runs ``make lint``, then ``make test`` with ``make formal`` and ``make
mutants`` beside it, then ``make coverage`` and ``make elab``, as the README's
section "Building and running" describes. A rehearsal of CI on a clean clone of
this release's final tree with an empty home folder, held to two cores of the
machine, took 41 min 28 s and used 80 minutes of processor time. No rehearsal
on all 8 cores was run on the final tree.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Stage
     - Time
     - Result
   * - ``make lint``
     - 17 s
     - passed
   * - ``make test``
     - 2,454 s
     - 214 Verilator tests passed and the three listed known issues failed as
       listed, and 19 simulator tests passed
   * - ``make formal``
     - 321 s
     - every proof and cover check passed
   * - ``make mutants``
     - 670 s, one job
     - all 30 rows passed: 22 mutants killed, seven proved equivalent and
       counted from their proof records, and one waived
   * - ``make coverage``
     - 3 s
     - passed (see Coverage)
   * - ``make elab``
     - 2 s
     - passed

``make regress`` on the final tree passed: 214 tests passed and the three
listed known issues failed as listed. It ran as two invocations, because a
first one at ``-j4`` lost 35 suites to a start-up error of the simulator ("cannot
read this file"), whose cause was not found; the second reran those suites at
``-j5`` in 37 min 7 s. ``top_resize_long`` (722 s) and ``top_gaps_long`` passed
on the simulator; ``test_gap_epoch_wrap`` made 65,538 epoch changes in 2,039,500
cycles (5.10 ms simulated, 1,045 s wall). ``top_local_long`` (471 s) and
``top_perf_long`` (383 s) passed on Verilator.


Random suites
=============

The random suites run three fixed seeds of a global BF16 mix and five of the
full mix over all four rings. The full mix posts global and local layers in BF16
and FP8, OPEN with and without history, JOB, CLOSE, ABORT with jobs in flight,
FORK with copy-on-write, scale, FP8 and window COMMITs, POOL_RESIZE and
injected error responses, under random latency, pauses and interleaved read
beats. Every record and output is checked against the reference model, and page
conservation through the registers and the tables at the end. Each seed logs the
commands it posted and the cases it reached, and ``test_random_union_of_seeds``
fails unless the seeds together posted every command of each mix and reached
every case. The testbench's section "Random tests" lists the cases and the
checks.


Coverage
========

``make coverage`` judges the Verilator runs that ``make test`` left in the build
folder and runs no test itself, so you run it after ``make test`` with the same
``BUILD``. It counts the shipped RTL in ``rtl/units``, ``rtl/common``,
``rtl/top`` and ``rtl/pkg``, and fails below 90% of the line points or of the
branch points, on any cover-point bin that no suite hit and on a suite with no
results. ``dv/coverage_exclusions.txt`` holds no exclusion, and ``make
coverage-verilator`` is the same target. The cover points
and where each is sampled are listed in the testbench's section "Cover points".

In the rehearsal of CI above, the runs reached 91.3% of the line points (3,232
of 3,540) and 94.7% of the branch points (4,533 of 4,786) of those four folders,
and hit all 310 cover-point bins, with none listed as a known miss. The random
mix reaches the bins that its draw alone misses through the commands that each
full seed posts on purpose at its end.


Mutants
=======

``make mutants`` runs the drawn mutants of ``dv/mutants.tsv``, which are
deliberate test bugs, each applied to a copy of the tree and never to the
product. It runs the rows of the units that the Makefile's ``MUTANT_UNITS``
lists, and ``MUTANT_IDS`` adds rows by id. The table has 28 rows, and all of
them run in CI. ``arn_hz``, ``arn_fch`` and ``arn_smx`` drew no row. Rows 3 and
4 left the table when chunked prefill rewrote their lines, and their
replacements have not been drawn yet. Row 12 left it when the merge unit's
write engine began to start its bursts back to back, and row 36 was drawn in
its place.

The table follows these rules.

* Each row names the test that kills its mutant, as a suite with a test filter
  where one test of the suite is enough (for example
  ``top_fp8:test_fp8_append_corners`` for mutant 35, which changes the exponent
  of a subnormal BF16 value in the append's FP8 conversion).
* The unmutated tree runs once a suite against the union of the rows' tests
  first, so that no mutant result counts if the design already fails one of
  them.
* Each row's ``simulator`` column names where its test runs (``event`` or
  ``verilator``). ``python3 dv/scripts/mutants.py measure --ids <id>,...`` times
  a row's test on both in an unmutated copy, counting the Verilator model build
  that a mutated copy pays for, and ``--write`` puts the faster one in the
  column.
* A row whose line is rewritten or moved to another file, or whose mutant does
  not build, is moved to ``dv/mutants_removed.tsv``, and ``python3
  dv/scripts/mutants.py draw`` draws a row in its place. Six rows have been
  replaced so.
* A mutant that survives its test must be proved equivalent or waived with its
  reason in ``dv/mutant_waivers.txt``. A row whose proof record matches runs no
  test, because no test can kill an equivalent mutant.

Seven rows survived their tests when they were drawn and are proved equivalent. Four are proved by the
open equivalence checker, and three that change only a reset value by the
sequential miter of ``dv/scripts/reset_miter.py``, because the equivalence
checker's proof treats two reset values as equal. The proof files are in
``dv/mutant_proofs/``. A surviving mutant counts only by its proof. Beside each
proof, ``m<id>.record`` holds the SHA-256 of every file that the proof reads
(the RTL files it names, the mutated copy, the proof file, the stubs and, for the
reset miters, ``dv/scripts/reset_miter.py``), the versions of the proof tools and
the result. A run counts the recorded result, and says so, only when every hash
matches, and reruns the test and then the proof on a mismatch or a missing
record. ``python3
dv/scripts/mutants.py record --ids <id>,...`` runs proofs and writes their
records. The proofs run their partitions side by side, one job a core. The proof
of mutant 32 has 6,427 partitions, and it is the longest.

One mutant survives and is waived. Mutant 34 of ``arn_csr`` only changes the
order in which changed scale entries are copied into the new shadow, which the
specification leaves free.

To run single rows, use ``python3 dv/scripts/mutants.py run --ids <id>``.
Mutant 19 (the fill length of the table cache's line reads) survives the smoke
set, so its row names ``test_s2_interleaved_sys_beats``, which kills it.


Formal proofs
=============

``make formal`` runs the SymbiYosys proofs and cover checks of ``formal/`` at
small sizes, three at a time, and prints each result as it finishes. Each must
end in a pass, so a failed or undecided proof, or a missing tool, fails the
target. It took 5 min 21 s in the two-core rehearsal of CI above. The proofs
are unbounded unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 13 22 45 20

   * - Proof
     - Unit and size
     - What it shows
     - Method
   * - ``alloc_hz_prove``
     - ``arn_alloc`` with ``arn_hz``, 8 pages (``POOL_PAGES`` = 8, pool sizes of
       any split up to 8 pages), 2 tracker entries, 2 sequences
     - Page conservation: every page is on a free stack, on its way back to one
       (free FIFO, deferred in the tracker, tracker output) or held by
       references, exactly once, its stored count is the number of references
       less one, and each pool's free count matches. No reuse in flight: an
       allocation pops only a page with no references and no registered read
       that has not retired.
     - k-induction, depth 1, with the 99 invariant assertions of
       ``formal/alloc_hz/arn_alloc_hz_fv_inv.svh``
   * - ``alloc_hz_cover``
     - the same
     - An allocation, a release of a deferred free, a local allocation under a
       reservation and a return to the local stack are reached
     - cover, 21 cycles
   * - ``wrr_prove``
     - ``arn_cmd_wrr``, 4 rings, any weights
     - While a ring requests and the weights in use stay unchanged, the other
       rings are granted at most twice the sum of their turns per round (a
       weight of 0 counts as 1) before it, so at most 90 grants with every
       weight at 15
     - k-induction, depth 4
   * - ``ready_prove``
     - ``arn_fch_ready``, 4 slots, 2 queued end markers, up to 3 words a slot
     - Each allocated slot is handed to compute exactly once, after all its
       words have landed and within its own pass. End markers leave in pass
       order and only after every slot of their pass.
     - PDR
   * - ``ready_cover``
     - the same
     - Two passes with slots are handed over
     - cover, 16 cycles
   * - ``freelist_prove``
     - ``arn_fch_freelist``, 4 slots
     - Exclusive ownership: a staging slot is handed out only while no owner
       holds it, and every slot is listed exactly once or held
     - k-induction, depth 1

The harnesses model the clients. The allocator's clients count references on a
page one operation at a time, only on pages they hold, and register reads only
while they hold the page and no count operation of it is in progress. Reset is
asserted in the first cycle only and the pools are initialized once. The
allocator proof does not cover ``POOL_RESIZE`` (no ``AL_MOVE`` is requested), a
second ``POOL_INIT``, or more than 3 references or 3 reads in flight on a page.
The registration bus may carry any page while it is idle, and the proof fails
there without the tracker fix of the design review's finding F1.

The allocator harness also holds the cover task ``reserve``, which is not part
of ``make formal``. It was stopped unfinished on the current allocator, as the
implementation guide's section "Refused local allocations" explains.

Each proved property is also checked in simulation by concurrent assertions of
its unit, which are the units' own forms of the proved statements, because a
unit cannot see the clients' references. They are ``a_pop_free``,
``a_pop_distinct``, ``a_push_held`` and ``a_freed_held`` in ``arn_alloc``,
``a_out_no_reads`` in ``arn_hz``, ``a_wait_bound`` in ``arn_cmd_wrr``,
``a_take_once``, ``a_take_in_pass`` and ``a_end_after_pass`` in
``arn_fch_ready``, and ``a_take_free`` and ``a_give_taken`` in
``arn_fch_freelist``. They are part of the RTL, so every simulation with
assertions on checks them.


Protocol models and gate-level check
====================================

``make model`` runs the page-lifecycle protocol models and their planted checks,
outside CI. The interface specification's section "Protocol models" describes
what the models contain, what they check and what they leave out.

``make gate`` runs the synthesized netlist of the whole top at the simulation
configuration on the simulator, outside CI. It replays the ports of a global
and a local job, recorded from the cocotb test on the RTL, on the netlist, runs
the reset test from an unknown start on it, and judges both against
``dv/known_issues.txt``. The gate-level tests' README in ``dv/gate`` tells you
how to run them, and the implementation guide's section "Gate-level check" gives
the results.


Limits of the checks
====================

The README's known issues list every gap of the verification in one line. The
ones below need more explanation to judge.

The two KV read port models draw their latencies from one random generator, in
the order in which their coroutines take the ARs of a cycle. Verilator's random
initial values of ``clk_i`` and ``rst_ni`` change that order, so a seed's run on
Verilator from a random start follows other timing than on the simulator or from
zeros (seed 404 ended at 62,000 cycles with a random fill and 48,500 with
zeros). The engine's outputs were compared cycle by cycle between the two fills
up to the first read data and did not differ, and no register that is not reset
was found to steer control. Each run is still repeatable, because the Makefile
fixes both seeds.

The page monitor starts a copied page's use at the first write into its copy
range after the copying job's doorbell, because it does not see when the job was
admitted. A write of the page's previous owner into those rows between the
doorbell and the admission would start the use too early and give a false
fault, not hide one. ``test_fork``'s own check of copy starts still scans the
whole page over the doorbell-to-record window.

The random mix requires its cases of its full seeds together, because the
design's timing decides which seed reaches which case. The cases that the mix
posts on purpose at the end of each full seed (a FORK of a faulted parent, a job
rung after its sequence's ABORT record, a busy CLOSE, a POOL_RESIZE, a window
COMMIT and a busy FORK on every ring, an error job of each layer kind on every
ring) are still
reached by some seeds only, where the seed's state leaves no room for them.
``test_random_union_of_seeds`` checks every command on every ring over the seeds
together. After each control command, once every command has its record and no
remap is pending, the mix compares ``POOL_LOCAL_COMMITTED`` with the model.

The OPEN undo after a refused page (the design review's finding A3) needs more
than ``HZ_ENTRIES`` local pages outside every reservation and not free. The
reservation rule leaves that only if a job writes its record before its page
reads land, and a job cancelled by ABORT still reads every page before its
record. ``test_open_entry_error_after_abort_under_slow_reads`` (``top_accounting``)
runs the case with an 81-page ring. The ABORT leaves the pool whole, so the
OPEN completes with ``ST_WRITE_ERR``, and the test logs that the refusal was not
reached. The engine keeps 64 page reads in flight, so a cancelled job of 1,026
page bursts under 20,000-cycle reads drains for about 340,000 cycles before its
record. That drain is the stall that an earlier probe with a shorter watchdog
reported.

The window of 32,768 tokens is opened and closed in ``top_local``. With the
simulation pools of 2,048 pages only one sequence of that window can be open, so
the bubble of a shrink is judged on ``W`` = 8,192 to 128
(``test_s5_shrink_bubble``), and the shrink from 32,768 only logs its timings.
