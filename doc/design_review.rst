=============
Design review
=============

An independent review checked the architecture against the requirements. It worked
concrete cases through the architecture, recomputed its budgets, and reported only
faults that it could show with a failing case. Every fix below is part of the
architecture and of the interface specification. A second review of the
architecture settled five more cases (S1 to S5), which the interface specification
states as rules. S6 was found in the RTL by the test of R2.

The last column names the test or run that covers each finding. Unless the entry
says otherwise, a named test belongs to the top-level testbench and, except the
long variants, runs with ``make test``. Current results are in the README and in
the known-issues list.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - R1
     - A global job at ``t`` = 41 on an idle engine. The page list reaches the
       read side while the new K and V are still being read, so nothing gates the
       tail page, and row 9 is read before token 41 is written.
     - Data corruption
     - The append request enters the gate table when it is accepted, and the tail
       page is handed to the read side only after that. The entry clears on the
       last B response or when the append is dropped.
     - ``test_r1_slow_sys_fast_kv`` (slow ``m_axi_sys``, fast KV ports) with the
       KV-port monitor that fails on a read of row ``t`` before its B response
   * - R2
     - After a fork that shares tail page X, one sharer's job drops its reference
       and registers X as a copy source only about 240 cycles later. The sibling
       closes in between, X is freed and reused by another sequence, and the copy
       carries foreign data. The late registration can also find the in-flight
       tracker full of later pages and hang.
     - Data corruption, hang
     - The copy source is registered in job order before its count is touched.
       An atomic release-if-shared decides the copy, and the copy's last read
       retires the registration.
     - ``test_fork_append_sides`` and ``test_fork_of_fork`` (appends from both
       sides, pages conserved), the page-lifecycle model (``make model``), and
       ``test_r2_close_during_copy`` (copy-source reads 20,000 cycles late, the
       sibling's CLOSE and an OPEN that takes all but one free page while they
       are in flight, page monitor). The hang case is not tested
   * - R3
     - A commit shrinks a window while an old-epoch job of the same ring waits
       behind a full in-flight tracker. The walker remaps the ring and frees
       pages, which are reused. The old job then remaps the ring back and reads
       reused pages, and the committed count ends low.
     - Data corruption, hang
     - A flip marker travels with the job stream. The walker starts on a layer
       only after the marker has passed and the old epoch has drained. A ring is
       remapped only forward. S5 refines this.
     - ``test_r3_shrink_old_jobs_queued`` (eight 16-head jobs of the table
       queued ahead of a shrink of ``W`` = 128 to 32 on its ring, KV reads 300 to
       600 cycles, reads of the released pages in flight at the COMMIT, OPENs of
       another sequence until a released page is reused, under the page monitor,
       with tables, pool counters and the committed count checked) and
       ``test_shrink_reads_in_flight`` (the same with the jobs on another ring)
   * - R4
     - A job of 4 query heads whose outputs are packed 1 KB apart writes 2 KB and
       overwrites the next job's heads.
     - Data corruption
     - The engine writes exactly 256 B per head of the pass.
     - ``test_r4_packed_four_head_outputs`` and ``test_head_counts_adjacent``
       (1, 4, 8, 12 and 16 heads back to back, guard bytes checked)
   * - R5
     - The tail and the interrupt move when the record's W beat is accepted. On a
       real interconnect the host then reads the previous lap's record.
     - Data corruption seen by software
     - ``CQ_TAIL`` and ``irq_ring`` move only after the record's B response. The
       latency target is still measured to the last W beat, and the time to the
       interrupt is reported beside it.
     - ``test_r5_slow_write_response`` (write responses 400 to 600 cycles late,
       ``CQ_TAIL`` polled against each record's B response)
   * - R6
     - ABORT of a sequence on ring 0 drains its jobs while ring 2 admits another
       job of it, which reads pages the close has freed or leaks a new page. FORK
       has the same race and can be starved.
     - Data corruption, leak
     - CLOSE and ABORT set a closing flag, and FORK a forking flag, at dispatch.
       Until the command completes, the sequence's jobs from every ring complete
       at once with ``ST_ABORTED`` or ``ST_RETRY``.
     - ``test_r6_abort_races_close`` (ABORT on ring 1 and CLOSE on ring 2 while
       ring 0 streams jobs of the sequence, pages conserved) and
       ``test_abort_in_flight``. The FORK case: ``test_fork_holds_parent_and_child``
       (jobs of the parent complete with ``ST_RETRY`` while the FORK waits)
   * - R7
     - A copy-source read returns SLVERR. The job fails, but the sequence is not
       faulted, and later jobs read the uncopied rows of the new tail page.
     - Data corruption
     - A read error on a copy source faults the sequence. The specification goes
       further and faults it on any read or write error of its jobs.
     - ``test_r7_copy_source_read_error``, and ``test_copy_write_error`` for a
       write error on the copy
   * - R8
     - Both KV ports land a 64 B beat in the same single-port lane in one cycle,
       about one cycle in eight, with nowhere to hold the second. Landing priority
       leaves reads about 1.1 (FP8) and 1.0 (BF16) times the data rate.
     - Data error, or a miss of the 85% target
     - Each port collects four beats into a 256 B landing word and writes whole
       words. Compute reads whole words, and bursts sit on 256 B boundaries.
     - ``test_kv_rate_short`` (``make test``) and ``test_kv_rate_full`` (``make
       sim-top_perf_long``), the read-rate target with FP8 decode of local and
       global sequences, and the staging store's assertions on the landing queue
   * - R9
     - The latency budget left out the cold block-table read ahead of the new K and
       V read, the query read queued ahead of it, and the gate holding the whole
       tail page. Worked through, a cold FP8 job takes about 1,680 cycles.
     - Target miss
     - The new K and V are read at dispatch, block-table and K and V reads go ahead
       of query reads, and only the burst that holds the written row is gated. The
       cold BF16 case (about 1,590 cycles) is a predicted miss and stays on the
       known-issues list with its measured figure.
     - The local case: ``test_local_latency_warm`` and
       ``test_local_latency_cold`` (BF16), ``test_fp8_latency_local_warm`` and
       ``test_fp8_latency_local_cold`` (FP8). A global job of the same size:
       ``test_latency_warm`` and ``test_latency_cold`` (BF16),
       ``test_fp8_latency_warm`` and ``test_fp8_latency_cold`` (FP8). The two
       cold BF16 tests fail against the 1,500-cycle target and are listed as
       known issues
   * - R10
     - The architecture flushed subnormals. With V drawn from N(0, 1), about 1%
       of E4M3 values are subnormal, and zeroing them misses the accuracy target
       about 12 times over.
     - Data error
     - FP8 subnormals are decoded exactly and BF16 subnormals are kept.
     - BF16 subnormal V and a late page whose scores exceed the running maximum
       by about 2^7: ``test_numerics_corners``. Subnormal and FP8-decoded operands
       in the score unit: the ``unit_qk_smx`` suite. FP8 keys and values stored
       mostly as subnormals at the top level: ``test_fp8_subnormal_kv``, which
       also shows that flushing them would fail the rule. An FP8 late page:
       ``test_late_page_fp8``
   * - R11
     - A commit with nothing in flight copies about 68 Kbit of shadow before the
       flip, which delays the acknowledgement about 1,100 cycles against 256. The
       acknowledgement can also wait behind 256 output beats.
     - Target miss
     - The inactive bank is the shadow, so a commit only checks and flips, and
       changed entries are copied after the flip. Records pass output bursts at
       burst boundaries, and output bursts are at most 64 beats.
     - ``test_commit_ack_idle`` and ``test_commit_ack_output_traffic``, each
       measured at the ports against 256 cycles. ``test_r11_ack_every_change``
       measures a softmax-scale COMMIT, POOL_RESIZE both ways, a window grow
       and a window shrink, each behind old-epoch jobs on three rings
   * - R12
     - The accumulator loop as first designed is a shift of 0 to 45 bits and a
       46-bit add in one cycle, about 2.45 to 2.6 ns against 2.5 ns at the slow
       corner.
     - Timing closure fails
     - The loop either shifts or adds in a cycle, never both, and the value array
       stalls one token per shift.
     - ``make synth`` of the whole top at the slow corner met 400 MHz by the
       synthesis estimate, with 129 ps to spare, and ``make pnr`` of ``arn_pv``
       passes at its layout configuration (see the README's layout table).
       ``test_many_rescales`` forces up to 149 rises of the running maximum per
       head

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - S1
     - An FP8 sequence holds 100 keys stored as ``k`` / 0.5. A commit changes
       ``K_SCALE`` to 0.25, which the architecture allowed at any time, and every
       later job dequantizes the old keys with the new scale.
     - Data error
     - ``K_SCALE`` and ``V_SCALE`` may change only while no sequence is open, else
       the commit completes with ``ST_CONFIG_INVALID``. The softmax scale may
       change at any time.
     - ``test_s1_scale_commit`` (an FP8 layer in the table, a sequence open, no
       FP8 job). FP8 jobs with scales other than 1 run in ``test_fp8_scale_values``
   * - S2
     - The interconnect interleaves the R beats of two bursts with different ARIDs,
       as AXI allows. A landing path that expects each burst whole puts a beat of
       one burst into the other's word.
     - Data corruption
     - Read data may interleave between IDs on every manager. The engine
       assembles each landing word by burst tag.
     - ``test_s2_interleaved_read_beats`` (KV ports) and
       ``test_s2_interleaved_sys_beats`` (all three managers)
   * - S3
     - Sequence 5 has a job in flight. FORK of 5 on ring 0 passes its checks and
       waits for the drain, and CLOSE of 5 on ring 1 does the same, because the
       flags only turn jobs away. When the job retires, the close walk frees the
       unshared pages and the fork walk then copies the old entries into the
       child and raises their counts. Those pages are free and referenced at once.
     - Data corruption
     - A control command is held at its ring head, setting no flag, while its
       sequence (parent or child for FORK) has another control command in
       progress. It checks the sequence's state again before it starts.
     - ``test_s3_two_closes`` and ``test_s3_two_opens`` cover the hold for two
       commands of one sequence. The FORK case: ``test_s3_fork_and_close`` (FORK
       and CLOSE of one parent on two rings, both orders seen) and
       ``test_fork_holds_parent_and_child``
   * - S4
     - A commit grows a window from ``R`` = 9 to 17 while an OPEN on another ring
       has reserved 9 pages per local table but has not completed. The grow counts
       only the sequences open at the flip, and the new sequence later releases 17
       per table at its close. The committed count falls below the pages promised,
       and a ring can find the pool empty.
     - Hang, data corruption
     - A window-changing commit that passes its check holds its flip until no
       OPEN, FORK, CLOSE or ABORT is in progress (from its dispatch to its
       record) and ``REMAP_BUSY`` is clear, and none is dispatched in between.
       The interface specification states the rule in its section "Window
       resize".
     - ``test_s4_commit_during_open`` (a grow on ring 0 rung 0, 40 and 200
       cycles after an OPEN of 1,500 tokens in eight tables on ring 1; the
       committed count, tables and pool counters checked against the order that
       the OPEN's epoch shows, and the test fails unless the COMMIT reached the
       engine while the OPEN was in progress at least once), and
       ``test_gap_s4_fork_close_abort`` (the same for a FORK, a CLOSE and an
       ABORT, each rung 0 and 60 cycles ahead of a grow on another ring, which
       fails unless the COMMIT reached the engine while each was in progress)
   * - S5
     - After a shrink, the first job of each ring remaps the ring itself, which
       takes several block-table round trips. Because the block-table stage works
       in job order, every job behind it waits, a dispatch bubble for other
       sequences that the requirements rule out.
     - Target miss
     - After a shrink, jobs use the ring length in the table header with their new
       ``W``, which needs no page outside the old ring. The background walker does
       the remap and the page releases one table a step, in the background, and
       jobs of other tables take the translation cache and the allocator ahead of
       the step's accesses while it runs. The step keeps to walker lines of its
       own in the translation cache, so it never evicts or holds the lines of
       those jobs, and its reads wait apart from theirs.
     - ``test_s5_large_shrink`` (``W`` = 32,768 to 128 on a sequence of 32,830
       tokens, other sequences opened behind the COMMIT), ``test_s5_shrink_bubble``
       (``W`` = 8,192 to 128 while three open sequences stream jobs, dispatch
       and job latency against the same stream before the COMMIT), ``test_resize_no_bubble`` (doorbell to new K
       or V read on three rings with a window shrink and with a POOL_RESIZE
       waiting on ring 0, against a NOP, at most 8 cycles more), and
       ``test_shrink_remap_no_bubble_other_layers``,
       ``test_shrink_remap_no_bubble_under_load`` and
       ``test_shrink_remap_no_bubble_shared_lines`` (the same bound against a NOP
       for jobs of layers 0 and 1 while the walker remaps four rings of 22 pages
       in layer 2, the last with the walker's table lines on the jobs' cache
       lines)
   * - S6
     - A job of a shared sequence copies its tail page, and the reads of the copy
       source are slow. The block-table stage waits for the copy to finish, so
       the jobs and control commands of every other sequence wait as long, and a
       sibling's CLOSE cannot complete while the copy reads are in flight.
     - Target miss
     - The append request with its copy is taken at once, and the copy runs
       beside the job. The gate entry of the append also holds the copied rows
       until the copy's writes have their B responses, so only reads of the new
       page wait. Copy reads pass page reads that wait in the gate, so the copy
       always finishes, and a page read that waits goes to the back of its port's
       queue once the parking places are taken, so reads of other pages go on.
     - ``test_r2_close_during_copy`` (the sibling's CLOSE and an OPEN complete
       while the copy-source reads are in flight, and the copy job completes
       after them)

Block-table errors
==================

These faults were found by reasoning after the second review and listed as
weaknesses. The interface specification now states the rules that fix them, and
the tests named in the last column belong to the errors suite (``make
sim-top_errors``).

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - E1
     - A slide releases the page displaced from entry 3 + (``p`` mod ``R``) and
       then writes the entry. The write answers SLVERR, so the entry still names
       the released page, and the CLOSE releases it a second time.
     - Data corruption
     - The slide takes its new page, writes the entry and releases the displaced
       page only after an OKAY response. On an error the new page is released, the
       header keeps its ``NEWEST``, and the job completes with ``ST_WRITE_ERR``.
     - ``test_slide_entry_write_error``
   * - E2
     - An entry write answers SLVERR while its translation-cache line is still
       filling, or the write is the walker's. The line keeps the written value,
       and a later CLOSE reads a page that memory does not name.
     - Data corruption
     - Every failed entry write marks its line, and the next access to the line
       reads it from memory again once the line's pins and writes have drained.
     - ``test_table_write_error_reread`` (a job's failed write into a line
       that is already cached, then a CLOSE and an ABORT that must read the
       entry from memory). A failed write of the walker runs in
       ``test_remap_entry_write_error`` (row E3). A failed write while its line
       is still filling is not tested
   * - E3
     - The walker cannot read a header or an old ring entry, or a remap write
       fails. Pages are released during the scan, so the table and the pool
       disagree, and nothing reports the error.
     - Data corruption
     - A remap reads the header and the whole old ring before it writes. It then
       clears the entries that change, writes each kept page to its new entry and
       writes the header last. Each write's response decides whether its page is
       released, so a stop at any write leaves a table that CLOSE accounts
       exactly. The walker sets ``ERR_STATUS`` bit 18 and faults the sequence. A
       job that remaps its own table reports the error in its record, and the
       walker then leaves that table as it is.
     - ``test_remap_header_read_error``, ``test_remap_entry_read_error``,
       ``test_remap_entry_write_error``, ``test_remap_header_write_error``,
       ``test_grow_remap_read_error`` and ``test_remap_other_table_errors``
   * - E4
     - A ring maps logical pages from 16,384 on. The walker rebuilds ``N`` from the
       14-bit ``LPAGE`` of the newest entry, so it keeps the wrong pages.
     - Data corruption
     - The header holds bits [15:14] of ``N`` in ``NEWEST_HI``, which OPEN, every
       job that moves ``NEWEST`` and the remap all write.
     - ``test_window_change_high_pages``

Protocol models
===============

The page-lifecycle models (``make model``) found these cases in the architecture
and in rules that it left open. M2 to M5 come from the pool model, which was added
with window resize and POOL_RESIZE.

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - M1
     - FORK of sequence 3 into sequence 7 is dispatched while 7 is closed and
       waits for 3 to drain. OPEN of 7 on another ring then maps pages for 7. The
       fork walker overwrites 7's tables with 3's entries, and the pages of the
       OPEN are never freed.
     - Leak, data corruption
     - The FORK reserves the child at dispatch. A command naming the child is
       held at its ring head until the FORK completes.
     - ``make model`` (message model, and its planted check that removes the
       reservation), and ``test_m1_open_of_child_during_fork``
   * - M2
     - Every global page is in use. POOL_RESIZE from local to global is
       acknowledged while its IDs still move, and POOL_RESIZE from global to local
       follows. One ID is owed each way and the global stack is empty, so the ID
       owed to the local pool cannot move and a local allocation that borrows it
       finds no page.
     - Hang
     - A resize first cancels IDs still owed in the other direction and owes
       only the rest.
     - ``make model`` (pool model, planted bug 20), the allocator's unit test
       ``test_move_back_while_owed`` and ``test_m2_resize_back_and_forth``
   * - M3
     - Two jobs of one local table are in flight and the tracker is full. The
       second job's slide releases a page that the first has listed but not yet
       registered, and the page is taken again at once.
     - Data corruption
     - Every page of a job is registered with the tracker before a page is
       released for a later job.
     - ``make model`` (pool model, planted bug 17) and
       ``test_m3_slides_tracker_full``
   * - M4
     - The walker reads a table for its remap after a shrink, the CLOSE of the
       sequence walks the same table, and the walker then writes it back. Both
       return the shrink's reservation, and a ring is written into a closed
       sequence's table.
     - Leak, data corruption
     - The walk of a CLOSE, ABORT or FORK waits for a walker step on a table of
       its sequence, and the walker skips sequences that have closed.
     - ``make model`` (pool model, planted bug 24), ``test_close_behind_shrink``
       and the assertions of ``arn_bt`` that a step never runs beside a command
       walk or on a closed sequence
   * - M5
     - An OPEN checks its global pages, and a POOL_RESIZE from global to local
       flips before the OPEN maps them and moves them away. The OPEN walker then
       finds no free page.
     - Hang
     - An OPEN holds its global pages from its check until it maps them, and a
       resize counts only pages that are not held.
     - ``make model`` (pool model, planted bug 22) and the allocator's unit test
       ``test_move_refused``

Faults found in the RTL
=======================

These faults were found in the RTL after the reviews, by reasoning about the
allocator's accounting and the register view, and by the formal proofs.

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - H1
     - An OPEN's walk draws fewer global pages than admission held for it, or
       fails after drawing part of its hold. The undrawn pages stay held until the
       next ``POOL_INIT``, or the failed OPEN returns its whole hold and takes part
       of another OPEN's hold with it.
     - Leak
     - The walker reports how many pages it drew from the hold, and the OPEN
       returns exactly the rest when it completes, whatever its status. FORK
       holds no global page.
     - ``test_open_fork_holds_returned`` (``top_local``), with an OPEN whose
       hold is raised above what its walk draws, and the assertion of
       ``arn_cmd`` that no walk draws more than its hold
   * - H2
     - A POOL_RESIZE moves its pages in the allocator a few cycles before
       ``EPOCH`` and the size registers change at its flip. A read of a free
       count in that gap returns the new value while ``EPOCH`` still holds the
       old one.
     - Wrong register value
     - The register view keeps the free counts of the cycle before the move until
       the flip, so every register changes in the flip's cycle.
     - ``test_pool_resize_register_view`` (``top_local``), which checks the
       register values every cycle and through back-to-back reads
   * - F1
     - The tracker is full and entry 0 holds a deferred free of a global page. A
       free of a local page reaches the tracker while the registration bus, idle,
       still shows that page. The tracker takes the free as deferred into the
       entry a registration would take, entry 0, and overwrites its pool, so the
       global page later returns to the local stack.
     - Page accounting
     - A free is deferred into a new entry only together with the registration
       that allocates that entry in the same cycle.
     - ``make formal`` (``alloc_hz_prove``, page conservation by k-induction,
       with no assumption on the idle registration bus)

Failed table accesses, copies and the table read
================================================

These faults were found by reading the walker, the translation cache, the copy
and the order of the sys reads, and the walk case of A4 by the per-beat read
responses of the memory model. Each test below was written before its fix and failed
on the RTL before it, except ``test_close_ring_after_header_write_error_and_grow``,
which came with the fix of A2 and was not run on the RTL before it. The test of
A3 does not reach its refusal. The tests are in ``make test`` (suites ``top_accounting``, ``top_fork``
and ``top_cow``), and those of ``top_accounting`` end with the
page-conservation check of the pools and the tables.

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - A1
     - The write of a global entry fails and a later entry write of the same
       table succeeds. CLOSE and ABORT stop at the invalid entry, so the pages
       above it stay allocated until ``POOL_INIT``.
     - Leak
     - CLOSE and ABORT read a global table up to the largest page count that
       any OPEN, FORK or job has given the sequence, past invalid entries.
     - ``test_close_abort_past_failed_entry``
   * - A2
     - The header write of a local table fails and the window later shrinks.
       The ring pages above entry 2 + R stay allocated after CLOSE, and the
       shrink, which skips the table, never returns its share of the
       reservation.
     - Leak
     - CLOSE reads a ring up to the largest ring length its layer has had. The
       remap returns the shrink share of a ring whose header is invalid, and a
       CLOSE that comes before the remap returns the old length.
     - ``test_close_ring_after_header_write_error``,
       ``test_close_ring_after_header_write_error_and_grow``
   * - A3
     - An OPEN is refused a page after one of its entry writes failed. Its undo
       stops at the failed entry and leaves the pages above it allocated.
     - Leak
     - The undo reads past invalid entries and releases every page the OPEN
       mapped.
     - ``test_open_entry_error_after_abort_under_slow_reads`` runs the
       stimulus (an ABORT of a job that reads an 81-page ring under slow page
       reads, then an OPEN of 81 ring pages whose entry write fails). The
       cancelled job reads every page before its record, so the ABORT leaves no
       page pinned, the OPEN completes with ``ST_WRITE_ERR``, and the refusal
       and the undo after it are not reached. The fix was read, not run.
   * - A4
     - A table read fails in one 16 B beat that holds none of the entries an
       OPEN, FORK, CLOSE or ABORT needs. The command completes with
       ``ST_READ_ERR`` or leaves the entries of the other beats in place.
     - Wrong status, leak
     - A command reports the status of the accesses it needs. The cache keeps
       the failed beats of a fill, and no write ever carries bytes of a beat
       that was not read.
     - ``test_fill_error_outside_entries``, ``test_walk_error_beat``, with the
       memory model answering each read beat with its own response
   * - A5
     - Two jobs of one table back to back, and the first job's entry write
       fails. The second job's lookup is answered from the cache line before
       the write's response, with the page that the failed write then frees.
     - Data corruption
     - A failed write makes the lookups waiting on its line read the line
       again from memory. The issue side marks each job's first access, and a
       lookup of a line that held an unanswered entry write when its job
       started waits until every write sent before that start is answered, so
       a failed write has made the line stale and the lookup reads memory. A
       job's own writes do not hold its own lookups.
     - ``test_lookup_after_failed_write``
   * - A6
     - A BF16 copy gives the K and V chunks of one index one buffer slot, so
       the V reads wait for the K writes and the copy takes two read
       latencies, all on ``m_axi_kv0``.
     - Performance
     - Each chunk has its own buffer slot, K rows are read on ``m_axi_kv0``
       and V rows on ``m_axi_kv1``, and every read of a copy is issued within
       one read latency.
     - ``test_copy_reads_in_one_latency`` (``top_fork``), ``test_cow_timing_bf16``
       and ``test_cow_timing_fp8`` (``top_cow``)
   * - A7
     - In the cold latency case the job's block-table read waits on
       ``m_axi_sys`` behind its 2 KB query read and its new K and V reads.
     - Target miss
     - The sys read arbiter holds the query and new K and V reads of a job
       that the block-table stage starts at once, until its first table
       lookups have been taken.
     - ``test_cold_table_reads_lead``, and the latency tests of ``top``,
       ``top_local`` and ``top_fp8``
   * - A8
     - A two-pass job's entry write fails while its second-pass lookup of that
       entry waits in the cache, or arrives after the response. The line is
       read again, the entry reads invalid, and the record gives
       ``ST_BT_INVALID`` with ``pages_new`` 1.
     - Wrong status
     - The emission side gives ``ST_WRITE_ERR`` for a second-pass lookup that
       reads the job's own new entry back wrong without a read error.
     - ``test_own_lookup_after_failed_write``, which failed on the RTL with
       only the cache hold of A5

Chunked prefill
===============

An independent review of chunked prefill read the requirements and the
architecture with its chunk rules, and worked concrete cases through them:
ordinary chunks on both layer kinds, chunks across page boundaries, chunks longer
than ``W``, and window changes with a chunk queued. It found five faults, and each
fix below is part of the architecture and of the interface specification. The
tests in the last column were named before the RTL of the feature was written.
They belong to the suites ``top_chunk`` and ``top_chunk_errors``, and the README
and its known issues give their current state.

.. list-table::
   :header-rows: 1
   :widths: 5 33 11 28 23

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - P1
     - A chunk of 64 tokens at ``t`` = 0 on a local layer with ``S`` = 4.
       Logical page 0 keeps tokens 0 to 3 in its sink page and tokens 4 to 31 in
       ring page 0. An append per logical page can name only one of the two, so
       either the sinks are never written or the window tokens land in the sink
       page. With ``S`` = 40 logical page 1 fails the same way.
     - Data corruption
     - A chunk appends by segment, a run of positions stored in one page, so a
       logical page is split at ``S`` as well as at its bounds. Every append of
       a logical page is taken before the page lists of its passes are built.
       Only the first segment can go into a shared page, so one copy spare is
       enough.
     - ``test_chunk_crosses_sinks`` (local chunks from ``t`` = 0 across ``S`` =
       4 and ``S`` = 40, then a one-token job at ``t`` + ``C``, against the
       model) and ``test_chunk_after_fork`` (a FORK, then a chunk into the
       shared partial tail, local at ``n`` = 2 and ``n`` = 35 with ``S`` = 40,
       global at ``n`` = 41)
   * - P2
     - A global chunk of 64 tokens at 4 heads has a read error in its first
       pass. If the later passes drop their reads after registering their pages
       with the tracker, those entries never retire, and a few such jobs hang
       the engine. If they drop them before registering, the record can be
       written while page 1 is still being appended. A CLOSE behind the chunk
       frees page 1, another sequence takes it, and the late append lands in
       that sequence's page.
     - Hang, or data corruption across sequences
     - A failed pass still makes every read of its page list and only withholds
       its output. The merge unit writes a job's record only after the append
       unit reports the B responses of the job's last append, whatever the
       job's status.
     - ``test_p2_read_error_first_pass`` (``top_chunk_errors``, the read error
       with 400-cycle KV write latency, a CLOSE queued behind the chunk and a
       job of another sequence on another ring, with the outputs and page
       conservation checked). The tracker is not visible at the ports, so its
       drain is shown only by the engine going idle and later jobs running
   * - P3
     - A global chunk of 64 tokens gets a read error on new K rows 40 to 47.
       Every append is still made and the sequence is not faulted, so page 1
       lacks those rows and later jobs complete with ``ST_OK`` and wrong
       attention. A resubmission of the chunk at ``t`` = 0 would map fresh
       pages over the old ones and leak them.
     - Data corruption, leak
     - In a chunk of more than one token, a read error on new K or V faults the
       sequence. The interface specification faults a sequence on every read
       error of its jobs, which covers this case.
     - ``test_p3_new_k_read_error`` (``top_chunk_errors``, the read error, then
       a job at ``t`` + ``C`` that must complete with ``ST_SEQ_FAULTED``, then a
       CLOSE with the free counts checked)
   * - P4
     - The global stack holds 9 pages. A chunk of 256 tokens sets 8 of them
       aside for later instead of taking them, and a POOL_RESIZE of 9 pages to
       the local pool then passes its check. The chunk finds the global stack
       empty at its third page and stalls the block-table stage, which also
       runs the close walks.
     - Hang
     - Admission takes every global page that the chunk starts, with the copy
       spare, in one request or not at all. Other admissions and resizes see
       only what remains on the stack.
     - ``test_p4_admission_retry`` (``top_chunk_errors``, a chunk refused for
       want of global pages completes with ``ST_RETRY`` and changes nothing)
       and ``test_p4_resize_race`` (the case above with a completion time-out
       and the page totals checked)
   * - P5
     - A chunk of 128 tokens at ``t`` = 0 with 8 heads on a local layer with
       ``W`` = 64 (``R`` = 3) and ``S`` = 0, while the tracker is full. The pass
       of position 94 has looked up ring page 0 but not yet registered it. The
       slide to logical page 3 frees page 0, the same ID is taken again as page
       3, the append writes position 127 into its row 31, and the pass reads
       that row as key 31.
     - Data corruption
     - A slide releases its displaced page only after every page reference
       looked up for the table, in earlier passes and earlier jobs, has been
       registered with the tracker.
     - ``test_p5_slides_tracker_full`` (``top_chunk_errors``, the case above
       with slow reads meant to fill the tracker, against the model), and the
       block-table unit's assertion that a slide posts the entry write that
       displaces its page only when no looked-up reference waits for
       registration, which runs in every simulation. The formal property
       belongs to the closure of the feature and has not been run
