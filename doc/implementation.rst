===============================
Arneb-ATTN implementation guide
===============================

Arneb-ATTN is written as eleven units under one top, ``arn_top``, and every size
of the design comes from one configuration struct, ``arn_pkg::cfg_t``, which is
the value parameter ``CFG`` of the top and of each unit. The whole top is
synthesized at the ASAP7 slow corner for a 400 MHz clock. Each unit is also
synthesized, placed and routed on its own, checked at the slow and fast corners,
and proved equal to its RTL after routing. The per-unit results are in the
README's section "Synthesis and layout", and the tools that run each step are
described in the tools folder's README.


Configurations
==============

The fields of the struct and their defaults are listed in the interface
specification's section "Sizes and conventions". The package defines five values
of it. ``CFG_DEFAULT`` is the product, and ``CFG_SIM`` is the simulation
configuration, which differs from it only in its pools of 2,048 pages. The three
layout configurations reduce the sizes of the units that would otherwise be
past the layout rule's 40,000 cells a block.

.. list-table::
   :header-rows: 1
   :widths: 16 14 16 18 14 22

   * - Configuration
     - Head dimension, heads a pass
     - Sequences, layers, KV heads
     - Staging slots, cache lines, tracker
     - KV reads a port, job slots
     - Units laid out at it
   * - ``CFG_DEFAULT``
     - 128, 8
     - 256, 64, 16
     - 32, 512, 64
     - 32, 32
     - ``arn_hz``, ``arn_alloc``, ``arn_smx``
   * - ``CFG_LAYOUT``
     - 16, 1
     - 16, 8, 4
     - 8, 64, 16
     - 8, 8
     - ``arn_cmd``, ``arn_bt``, ``arn_app``, ``arn_qk``, ``arn_pv``, ``arn_mrg``
   * - ``CFG_LAYOUT_CSR``
     - 16, 1
     - 16, 16, 8
     - 8, 64, 16
     - 8, 8
     - ``arn_csr`` (one register-file macro a scale bank, as at the default)
   * - ``CFG_LAYOUT_FCH``
     - 16, 1
     - 16, 8, 4
     - 4, 64, 16
     - 16, 8
     - ``arn_fch`` (its partial-word RAMs stay in macros)

Every configuration has 4 rings, and the three layout configurations have pools
of up to 2,048 pages, as the simulation configuration has. ``syn/units.mk``
names the configuration of each unit, and a unit left empty there is laid out at
the default. The units elaborate at each configuration.

Note that the reduced configurations are checked in simulation only in part.
``unit_qk_smx_small`` runs the score and softmax testbench at the head dimension
and heads a pass of ``CFG_LAYOUT``, ``unit_cmd`` runs ``arn_cmd`` at
``CFG_LAYOUT`` and ``unit_csr`` runs ``arn_csr`` at ``CFG_LAYOUT_CSR``. No
simulation runs the other units at a reduced configuration, so for them the
equivalence proof after routing ties the layout to RTL that has been simulated
at other sizes only.


Constraints
===========

Every unit, and the glue block ``arn_sys``, is timed against the same
constraints, ``syn/constraints.sdc``. The port budgets of two neighbouring
blocks add up to one clock, so a path that leaves one block and is captured in
the next fits in one period when both blocks pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constraint
     - Value
   * - Clock ``clk_i``
     - 2,500 ps (400 MHz)
   * - Clock latency before the tree is built
     - 240 ps, the insertion delay of the units' trees at the slow corner
   * - Reference of the port delays
     - A virtual clock 240 ps behind the clock edge, so that a port sees a
       neighbour's register behind the same tree
   * - Latest input delay
     - 50% of the clock, spent in the launching block
   * - Latest output delay
     - 50% of the clock, left to the capturing block
   * - Earliest input and output delay
     - 0
   * - ``rst_ni``
     - Timed like any other input, with recovery and removal checked at the
       registers' asynchronous clears

A block's ``rst_ni`` is the output of the reset synchronizer in ``arn_top``,
and it clears the block's registers directly. Its recovery check at the slow
corner and its removal check at the fast corner show that every register
leaves reset on the same edge. A path that starts and ends in one block has no
exception. A path from an input straight to an output has no budget at all, so
every such path is a failure to be removed from the RTL.

``make synth`` of the full top reads ``syn/constraints_top.sdc`` after the
common file. It holds the one exception of the design, a false path from the
top's ``rst_ni``, which reaches only the two flip-flops of the reset
synchronizer. No other block reads that file, because in every other block
``rst_ni`` is the synchronized reset.

The glue between the units is the ``m_axi_sys`` multiplexer, which ``arn_top``
holds as the block ``arn_sys``. Every client's AR, AW and W enter it through a
skid buffer, and R and B leave it through a register slice, so no path crosses
it from one unit to another or to the top's ports without a register. It is
synthesized and laid out like a unit (``make synth-sys``, ``make pnr
PNR_UNIT=sys``). Its registers add two cycles to a sys read (the client skid
and the R slice) and two to a write's response (the AW skid and the B slice). A
granted address goes out on the port in the cycle of its grant, and the first W
beat of a burst goes with it when no earlier burst still owes beats, so W adds
no cycle of its own.

The fast corner's trees are shorter (about 110 to 170 ps), so after routing the
outputs lose hold slack against the one latency of the virtual clock. To pass
at the fast corner, eight units repair hold to a larger margin than the 20 ps
of the common settings.

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Units
     - Hold margin
     - Set in
   * - ``arn_hz``, ``arn_csr``, ``arn_pv``, ``arn_sys``
     - 20 ps
     - ``syn/config.mk``
   * - ``arn_alloc``, ``arn_app``, ``arn_fch``, ``arn_qk``, ``arn_mrg``, ``arn_cmd``, ``arn_bt``
     - 40 ps
     - ``syn/arn_<unit>.mk``
   * - ``arn_smx``
     - 45 ps
     - ``syn/arn_smx.mk``


Layout flow
===========

The layout flow reads its settings from ``syn/`` and takes the netlist of the
unit's synthesis. Everything there uses the commands and variables of the
open layout flow, and the tool commands that run it are in the tools folder.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/config.mk``
     - Settings of every unit: the ASAP7 platform, the WC and BC corners, the
       macros of ``rtl/macros.f``, utilization, placement density, macro halo,
       the two macro hooks and the hold margin
   * - ``syn/units.mk``
     - The configuration of each unit
   * - ``syn/arn_<unit>.mk``
     - A unit's own settings (the hold margins above, and a lower placement
       density for ``arn_fch``)
   * - ``syn/constraints.sdc``
     - The constraints above, for every unit and for ``arn_sys``
   * - ``syn/constraints_top.sdc``
     - The false path on the top's ``rst_ni``, read for ``make synth`` only
   * - ``syn/place_macros.tcl``
     - Moves each register-file macro so that its M4 pins' inner edges lie on
       M5 tracks
   * - ``syn/macro_via_block.tcl``
     - Blocks M4 to M5 vias over the macros while the router works, so that it
       reaches their pins from outside
   * - ``syn/macro_grid.tcl``
     - The macro and track lookups that the two hooks and the corner report
       share
   * - ``syn/corner_slack.tcl``
     - Worst setup, hold, recovery and removal slack of the routed block at
       each corner

Synthesis leaves ``rst_ni`` unbuffered, one net to every asynchronous clear of
the block. The flow puts a buffer on the input port, and because the net is
timed its repair after placement builds a buffer tree on it (in ``arn_hz``, 666
clears behind a tree of more than 20 buffers). The recovery and removal
checks of the routed block then judge that tree at both corners.

You run the flow for one unit and then its equivalence check, for example::

   make pnr PNR_UNIT=fch SYN_THREADS=3
   make eqcheck PNR_UNIT=fch SYN_THREADS=3

``make pnr`` fails on negative setup, hold, recovery or removal slack at either
corner (setup and hold include the two reset checks), on any
router DRC or antenna violation, on an unrouted signal net, on a macro pin off
the M4 or M5 tracks, and on a missing or unparsed report line. The tools
folder's README lists every check. ``make eqcheck`` passes only on a proof. The
README's table gives the command of each unit with the thread count and time
limit (``EQ_WALL``) that it was run with. The unit runs of this tree took 1 min 46 s
(``arn_sys``) to 8 min 22 s (``arn_fch``) each, two at a time on a machine
loaded by other runs, and the proofs 2 s to 54 s.

Reading the layout results
--------------------------

Where the reference model of the RTL holds an x (a read past the end of an array
whose index is wider than the configuration needs), the equivalence check lets
the netlist give any value there, and its log says so. This is a weaker claim
than a proof with every reference bit defined. It applies to ``arn_cmd``,
``arn_bt``, ``arn_app``, ``arn_pv`` and ``arn_mrg`` at their reduced
configurations, and without it the proofs of ``arn_pv``, ``arn_mrg`` and
``arn_bt`` end without an answer.

Four units stay past 40,000 cells. The fetch unit's two store write queues
(32,768 of its 42,320 registers) and the merge unit's eight output lanes and job
tables do not scale with the configuration struct. No layout configuration of
``arn_bt`` below ``CFG_LAYOUT`` was tried, and ``arn_smx`` passes whole at the
default.

The via blockages over the macros stay in the routed database that the
layout check reads, and the router leaves the supply vias that meet them out of
its violation count. The flow deletes the blockages before it writes the final
DEF, from which the GDS is merged. A separate check of the final layouts of
``arn_app`` and ``arn_fch`` with the blockages deleted found no violation. The
other units with macros (``arn_alloc``, ``arn_csr``, ``arn_cmd`` and ``arn_bt``)
were not checked that way, because the open router's check of ``arn_bt`` ran out
of the machine's memory.


Timing work per unit
====================

The target is no negative path before the synthesis estimate's repair of wires
and buffers (ideal clocks, wires by fan-out). Five units were reworked in the
RTL for it, without a change of the clock or the constraints. ``make
synth-<unit>`` synthesizes a unit at its layout configuration, and
``SYN_CFG=CFG_DEFAULT`` at the default one, which is the one that the table
gives.

.. list-table::
   :header-rows: 1
   :widths: 10 42 14 8 10 16

   * - Unit
     - Change
     - Worst slack before repair
     - Estimate
     - Cells
     - Make target
   * - ``arn_alloc``
     - The picked request is registered ahead of the request stage, and the
       grant decision selects flags and sums that are already registered
     - -171.0 ps (the pop count into the stack's ``cache_q``)
     - 1 ps
     - 10,671
     - ``make synth-alloc``
   * - ``arn_cmd``
     - The doorbell is checked by pointer steps, the fetch pointer and burst
       address come off late selects, the oldest burst waits in a register,
       record slots are freed a cycle late, OPEN and grow products take two
       steps, and one job store serves the three job queues
     - +72.6 ps
     - 7 ps
     - 63,218
     - ``make synth-cmd SYN_CFG=CFG_DEFAULT``
   * - ``arn_csr``
     - The active layer count has its own register, and each layer's bank
       select its own copy
     - +128.6 ps
     - 176 ps
     - 73,707
     - ``make synth-csr SYN_CFG=CFG_DEFAULT``
   * - ``arn_pv``
     - Every accumulator lane has its own copies of the bank select, first
       flag, shift and modes, and magnitudes leave the shift stage complemented
     - -213 ps
     - 44 ps
     - 1,708,092
     - ``make synth-pv SYN_CFG=CFG_DEFAULT``
   * - ``arn_mrg``
     - Each output lane keeps its own scale registers, the scale and reciprocal
       products end in carry-save rows added a stage later, and record
       addresses come from registered ring settings
     - -73 ps
     - 27 ps
     - 78,370
     - ``make synth-mrg SYN_CFG=CFG_DEFAULT``

The remaining path of ``arn_alloc`` needs the free stack to defer its pushes.
The read hold into the sys read arbiter is driven from registers in the
block-table stage and registered again in the sys multiplexer, so no path runs
through either block from port to port. It is raised for a job that the stage
starts at once, and keeps that job's query and new K and V reads behind its
first table reads, which ``test_cold_table_reads_lead`` checks in the cold
latency case. The reads of a job that waits behind another request in the stage
are not held and may go first.


Translation cache
=================

The translation cache of ``arn_bt`` keeps ``TC_ENTRIES`` / 16 shared lines of
16 table entries. Table line k of the table of sequence s, layer l and KV head h
(entries 16k to 16k + 15) goes to shared line (k ^ s ^ (l << 1) ^ (h << 2))
modulo the line count, so the lines of different tables can take each other's
place. Entry writes go through to memory, and fill their line first where it is
not held.

A background walker step has six walker lines of its own beside the shared
lines, and never uses a shared line. Each access of a step takes the walker line
that holds its table line, or else an empty walker line, or else one that
nothing waits on, and drops a shared line that holds the same table line. That
shared line is always free to drop, because a step starts with the cache idle
and the jobs of its table wait for it. A step's write to a table line that no
walker line holds goes to memory alone, because a step reads nothing after its
first write. A step keeps at most 48 reads unanswered, of which any 47 span at
most five table lines (four, and the table's first line where the scan wraps
round the ring), so a new table line finds a walker line that nothing waits on,
or one whose fill is ending, which an assertion checks. The walker lines are
dropped as each step starts, because the jobs of the step's table may have
rewritten the table since the last step. A job's own grow step uses the shared
lines, which the job reads next.

A step's reads wait in a queue of their own and read the walker lines' own
banks, so a job's read never waits behind a step's line fill. A step's result
carries no user field. A step's read gives way to a job's read in that read's
first cycle in the access stage, and goes ahead of a job's read that has stayed
there, because such a read may be waiting for a fill slot or for its line. The
access stage looks at the shared line and at the picked walker line side by
side, so the walker lines put no second tag compare in series on its paths.
``test_shrink_remap_no_bubble_shared_lines`` places the tables so that the
walker's table lines fall on the measured jobs' shared lines at both the default
(32 lines) and the simulation configuration (4 lines).

Full-size synthesis
===================

``make synth`` synthesizes the whole top at the default configuration at the
ASAP7 slow corner, with the top's own exception of ``syn/constraints_top.sdc``.
It gives 3,555,724 cells (519,424 registers) and meets 400 MHz by the synthesis
estimate with 62 ps to spare, the latest path running in ``arn_bt`` from its
registered table settings to the address of the OPEN walker's child table.
Before the estimate's repair its worst slack is -162.5 ps and its total negative
slack -2,275 ps. Of the 213 endpoints with less than 100 ps of slack that
``near_paths.txt`` lists, 60 are in ``arn_mrg`` (-162.5 ps, the reciprocal's second stage),
60 in ``arn_pv`` (-72.5 ps, from the significand stage), 52 in ``arn_app``
(-40.9 ps, its FP8 conversion), 33 in ``arn_bt`` (-59.5 ps, the pass
generator), 7 in ``arn_qk`` (-39.6 ps, the query pass generator) and one in
``arn_cmd`` (+69.5 ps). The run took about 10 min 30 s with two threads, beside
other runs.

The netlist is written to ``<build>/syn/arn_top``. A run that misses the clock
fails unless you give ``SYN_ALLOW_MISS=1``, and ``SYN_CFG=<name>`` synthesizes
the top at another configuration.


Gate-level check
================

``make gate`` checks the synthesized netlist of the whole top at the simulation
configuration on the simulator, without timing, with the platform's cell models
and the project's macro models. The gate-level tests' own README in ``dv/gate``
tells you how to run it and how the two tests work. You must delete the netlist
in the build folder after a change of the RTL, because a netlist that is present
is used as it is.

At the simulation configuration the netlist of this tree has 3,548,422 cells
(519,202 registers) and meets the clock with 89 ps to spare by the synthesis
estimate. ``make gate`` on it gave:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Result
   * - ``test_gate_global_and_local``
     - On the RTL, every record, output, table and pool counter matched the
       reference model over 2,477 cycles, with every output within 1 ulp. On the
       netlist, driven with the recorded inputs, 2,091,337 output bits that the
       RTL held at 0 or 1 were compared over 2,478 cycles and none differed
       (73 s, 7.0 GB)
   * - Reset test
     - With every register unknown and reset held over 10 rising edges, none of
       the 25 control outputs (every VALID and READY, ``irq_ring`` and
       ``irq_error``) was unknown or out of its idle value at 1,016 samples
       through reset, 1,000 idle cycles and two register reads (13 s)

The run took about 13 min with two synthesis threads, most of it the synthesis,
beside other runs. The cocotb test does not run
on the netlist itself, because the simulator's build of the netlist with its VPI
grew past 17 GB without finishing, so the check against the model goes through
the RTL's recording. Note that the netlist carries none of the RTL's assertions.


Design limitations
==================

The README's known issues list every limitation in one line. The ones below need
more explanation to judge.

Refused local allocations
-------------------------

A slide or a ring page copy whose local-page allocation is refused waits in the
block-table stage and asks again until a page returns, as the interface
specification's section "Reservations" describes, and the jobs behind it in that
stage wait with it. The reservation rule does not rule the refusal out. A slide
holds one page more than ``R`` until its entry write is answered, and a cover
trace of the allocator and tracker (``formal/alloc_hz``, task ``reserve``)
refused a local allocation within the committed count while freed pages were
still in the allocator's free queue, its update stage and the tracker's output
queue, which the spare of ``HZ_ENTRIES`` pages does not cover. That trace was
found on the allocator before its request stage gained a register. On the
current allocator the task, with its clients narrowed to reservations,
decrements and local allocations, was stopped unfinished after about 25 minutes
at step 28 of its 34, so the refusal is not shown there.

Assertions in ``arn_bt_emit`` check that a refused request is asked again for
the same job with its status, release and copy unchanged, and that a slide or
copy maps only the page of a granted response (``a_refused_waits``,
``a_refused_stays``, ``a_copy_granted``, ``a_slide_granted``). No test of the
suites reaches the refusal. The wait ran only in a probe on a copy of the tree
whose allocator refused every other local allocation of the block-table stage.
On it ``make sim-top_fork`` passed all 12 tests, with the ring copy of
``test_fork_local_copy`` refused once and then granted, and
``test_local_positions`` and ``test_local_slide_reuse`` of ``top_local`` passed
with each of their 21 slides refused once and then granted.

By reasoning, not by a test or proof, the refusal cannot be reached at the top
level with the specification's sizes. Beyond what the reservations leave free,
the pool can lack only one page for each slide still in flight (its displaced
page before the entry write is answered, or a page it released that reads of an
earlier job still pin), so at most ``JOB_SLOTS`` - 1 = 31 pages, where a refusal
needs ``HZ_ENTRIES`` + 1 = 65. Pages freed by CLOSE, ABORT or a shrink are
matched by the reservation they give up. The reasoning assumes that every read
of a job lands before the job's record, and that records are written in
dispatch order. The OPEN walker's allocation of ring pages for a history still
ends the OPEN in ``ST_RETRY`` when it is refused, which the specification allows
for an OPEN.

Copy-on-write and record order
------------------------------

A copy issues all of its reads within one read latency, K rows on ``m_axi_kv0``
and V rows on ``m_axi_kv1``, but its 1 KB write bursts go out one at a time after
the B responses of the job's own append. A copy-on-write does not hold up the
block-table stage, but records are written in dispatch order. A job dispatched
after a copying job writes its record only after the copying job's record, so a
slow copy source delays the records of other sequences' later jobs, and
dispatch stops at the latest when the merge unit's 16 job entries are taken.

In a probe with copy-source reads 2,000 cycles late, the first job of each of
two other sequences wrote its record about 3,300 and 3,700 cycles later than
without the copy, while their new K reads came 72 cycles later and an OPEN and a
CLOSE of a third sequence took 72 and 0 cycles longer. Their page data landed 134
to 150 cycles later than without the copy, so only the in-order compute and
records hold them back. ``test_cow_other_sequences_run`` checks this case and is
a known issue. The append of a copying job can also wait for one burst of its
own copy, and the appends queued behind it wait with it.

Named widths
------------

Widths and fields are named in the compute and merge units, and table headers
and lookup tags are built through their package structs. After their widths
were renamed, ``arn_fp_round``, ``arn_qk_fp8``, ``arn_fp_mul``,
``arn_smx_exp2``, ``arn_smx_head`` and ``arn_mrg_sum`` were proved equal to
their earlier RTL by the open equivalence checker. ``arn_smx``, ``arn_qk_dot``
and the other merge submodules were not, and rest on the tests.

Remap accounting
----------------

A table with an invalid header whose remap failed is not counted exactly after a
later window change the other way. A valid header left at the old length
followed by a grow over-counts the committed count by the grow, and a failed grow
remap followed by a shrink keeps the extra pages counted. The reservation
invariant in the interface specification's section "Protocol models" still reads
max(``RING_LEN``, ``R``), as the models checked it.
