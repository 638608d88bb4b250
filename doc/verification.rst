Top-level error, reset and counter tests
========================================

The top-level testbench replays each case of ``dv/tests/cases`` against the
files that the reference model writes for it. A case that ends in a fault is
checked in four steps:

* The interrupt arrives, BUSY is clear and no AXI burst is left open.
* ``STATUS``, ``IRQ_STATUS``, ``FAULT_INDEX`` and ``RING_HEAD`` equal the
  model's values, and ``RING_HEAD`` holds the faulting entry.
* The interrupt is still high, and ``STATUS``, ``IRQ_STATUS`` and
  ``FAULT_INDEX`` read the same 20 cycles later.
* ``STATUS`` is cleared, the job registers return to their reset values and
  ``dma_roundtrip`` runs as a new job without a reset, with its memory and
  counters checked. A case can name a follow-up job of its own instead (see
  Restart after a fault).

Memory written by an aborted job is not compared, because the specification
leaves it unspecified. Every case below runs at 60 cycles of memory latency
with backpressure seed 2 and at 400 cycles with seed 3 (the short runs of
``make test-top-cases``), so a reported status or index that depended on
latency would fail one of the two runs.

Errors
------

.. list-table::
   :header-rows: 1

   * - Item
     - Cases
   * - SLVERR and DECERR on an instruction fetch
     - ``fetch_slverr_decoded``, ``fetch_error_decoded``, and
       ``fetch_error_after_end`` (an error on entries that are never decoded
       is not reported)
   * - SLVERR and DECERR on a DMA load and store
     - ``dma_read_slverr``, ``dma_read_decerr``, ``dma_write_slverr``,
       ``dma_write_decerr``, ``mx_wsync_load_decerr`` (a ring load)
   * - SLVERR and DECERR on a tap-cache fill
     - ``fill_slverr``, ``fill_decerr``
   * - SLVERR and DECERR on a record write
     - ``emit_write_error``, ``emit_write_decerr``
   * - Illegal instruction of each class
     - ``illegal_conv``, ``illegal_gemm``, ``illegal_norm``,
       ``illegal_activation``, ``illegal_reduce``, ``illegal_bilinear``,
       ``illegal_dma_load``, ``illegal_dma_store``, ``illegal_path_begin``,
       ``illegal_path_gather``, ``illegal_path_decide``,
       ``illegal_path_emit``, ``illegal_fence``, ``illegal_opcode``
   * - Illegal instruction by a common decode rule
     - ``illegal_npix``, ``illegal_range_end``, ``lag_violation``
   * - W range overlapping RA or RB
     - the ``overlap_*`` cases, described below
   * - Illegal job parameters at START
     - ``bad_params``, ``bad_params_lag``, ``minimal_rejects_sh2``,
       ``minimal_rejects_sh3``
   * - Range violation in each unit
     - ``dma_range_fault`` and ``dma_spm_range_fault`` (DMA),
       ``gemm_range`` (MAC array), ``activation_range`` (vector unit),
       ``bilinear_range`` (sampler), ``gather_range`` and
       ``gather_batch_range`` (tile scheduler), ``emit_range`` (Gaussian
       unit, raw rows)
   * - Degenerate quaternion
     - ``quat_zero``, ``quat_zero_thresh0``, ``quat_nan``, ``quat_inf``,
       ``quat_neg_inf``, and ``quat_at_thresh`` (a norm exactly at
       ``QUAT_THRESH``, added after the results below, see the sweep)
   * - Two faults in one operation
     - ``two_faults_one_op`` (SLVERR and DECERR on one load),
       ``two_faults_one_store``, ``two_faults_range_axi``,
       ``emit_quat_slverr`` (a zero quaternion and an SLVERR in one EMIT),
       ``emit_range_decerr`` (a short raw range and a DECERR on the pixel
       table)
   * - Faults in two adjacent operations
     - ``faults_adjacent_ops``, ``faults_adjacent_range_first``,
       ``faults_adjacent_bilinear_first``, ``faults_store_then_load``
   * - A fault pending while a ring CONV waits for chunks or streams
     - ``mx_wsync_cut_load`` (an ordinary load right after the CONV, illegal
       by the ring rules), ``mx_wsync_cut_opcode`` (an illegal opcode after
       two ring loads), ``mx_wsync_cut_parts`` (an illegal opcode before the
       second CONV, while the first still reads), ``mx_wsync_cut_before`` (an
       illegal opcode before the CONV), ``mx_wsync_cold_decerr`` (DECERR on
       the first ring load of a cold ring), ``mx_wsync_reject_cold`` (a cold
       ring CONV that the MAC array rejects while its ring loads run)
   * - A sampler retire in the first cycle of the abort
     - ``abort_smp_retire`` (a DMA load that faults while skipped BILINEARs
       retire every few cycles)

A unit can retire an operation in the first cycle of ``abort``, because its
retire register is loaded in the cycle before. The command processor ignores
that retire, and the sampler and DMA checkers allow it. ``abort_smp_retire``
places a sampler retire in that cycle at 60 cycles of latency with every
backpressure seed, and it passes at all nine memory timings of the sweep
(latency 60, 200 and 400, each with backpressure seeds 1 to 3).

The other 37 error cases, apart from the six weight-ring cases, also ran at
those nine timings, and all 333 runs passed on the default build. The 17 of them that use the
sampler, REDUCE or the tile scheduler were built again for the minimal build,
and all 153 runs passed.

The FENCE fields that the specification ignores are exercised by
``fence_fields_ignored``, which sets every one of them and must complete.
Two FRAME fences in a row are run by ``frame_twice``, an encoder program
with the depth cache whose frames start with two FRAME fences. Its records
and counters must equal the model's, and the model itself checks that the
same program with one FRAME fence per frame writes the same records
(``make test-model``). In ``frame_twice_lag`` a REDUCE commits 32 depths, two
FRAME fences follow, and a BILINEAR then asks for 32 lookups with ``LAG`` at
16. Counted from zero after the fences, its last lookup needs a commit that
no operation makes, so it must fault as an illegal instruction. Without the
FRAME bits the same program is legal, which the model checks.

The overlap cases each run three operations of one class (CONV, GEMM, NORM,
ACTIVATION, REDUCE, BILINEAR or PATH.GATHER) and then a FENCE with END. The
first and last have ranges of their own, and the middle one takes the ranges
of the case, so an illegal middle operation must fault with ``FAULT_INDEX``
and ``RING_HEAD`` at its entry. In the case names, ``<class>`` is ``conv``,
``gemm``, ``norm``, ``activation``, ``reduce``, ``bilinear`` or ``gather``,
and ranges are in words:

.. list-table::
   :header-rows: 1

   * - Cases
     - Middle operation
     - Outcome
   * - ``overlap_<class>_w_eq_ra``, also on the minimal build (``_minimal``)
     - W starts at ``RA_BASE``
     - illegal
   * - ``overlap_<class>_w_low_end``, ``overlap_<class>_w_high_end``
     - the last word of W is the first of RA, or the first word of W the
       last of RA
     - illegal
   * - ``overlap_norm_w_in_rb``, ``overlap_gemm_w_in_rb``,
       ``overlap_conv_w_in_rb``
     - W overlaps RB only (BatchNorm RA 0 to 1, RB 10 to 17, W 12 to 13)
     - illegal
   * - ``overlap_gemm_w_past_ra``
     - RA 20 to 51, RB 0 to 31, W 40 to 71 (W meets RA in words 40 to 51)
     - illegal
   * - ``overlap_reduce_sum_word``
     - a sum over RA 0 to 15 into word 8
     - illegal
   * - ``overlap_activation_skipped``
     - W overlaps RA, and ``PMASK`` skips the operation on the Full path
     - illegal, because the rule is checked at decode
   * - ``overlap_<class>_adjacent``
     - W ends exactly where RA begins
     - done
   * - ``overlap_activation_w_len_zero``, ``overlap_bilinear_ra_len_zero``
     - a range of length zero whose base lies in the other range (a skipped
       ACTIVATION, a BILINEAR in sample mode)
     - done
   * - ``overlap_activation_w_len_zero_runs``
     - as above, but the ACTIVATION runs
     - range violation, not an illegal instruction
   * - ``overlap_decide_w_on_ra``
     - a PATH.DECIDE whose W range covers its statistics word
     - done, because the rule does not cover DECIDE

On the RTL of release 1.0 every illegal overlap case ends with DONE, so the
34 of them are listed in the known failures. The 11 legal cases pass at both
short runs.

The depth cache has no address of its own, so it has no range violation.
Its table is loaded by the DMA, whose faults are listed above.

Commit rule
~~~~~~~~~~~

The ``commit_*`` cases run ``commit_steps``, a program of REDUCEs in
expectation mode with ``SEQF`` (64 pixels of one-hot probabilities, each
REDUCE writing its own four words) and BILINEARs in sample mode with ``SEQF``
(64 pixels each), in a given order, followed by a store of every result.
``HYPS`` is 16 and ``SIG_K`` is 8. The last legal commit of a REDUCE is
``255 + max(0, lookups - LAG)``.

.. list-table::
   :header-rows: 1

   * - Cases
     - Program
     - Outcome
   * - ``commit_queue_full``, ``_lag1``, ``_lag128``, ``_minimal``
     - four REDUCEs (commits 0 to 255) before any lookup
     - DONE
   * - ``commit_queue_full_frame``, ``commit_frame_restart``
     - the same followed by a FRAME fence, and in the second case by four
       more REDUCEs
     - DONE
   * - ``commit_over_257``, ``commit_over_320_lag1``,
       ``commit_over_320_minimal``, ``commit_over_skipped``
     - a fifth REDUCE of 1 or 64 pixels, skipped by its predicate in the
       last case
     - illegal at the fifth REDUCE
   * - ``commit_over_lookups``
     - seven REDUCEs, the table load and seven BILINEARs at ``LAG`` 128
     - illegal at the fifth REDUCE
   * - ``commit_over_opcode``, ``commit_over_activation``
     - five REDUCEs, then an unknown opcode or an ACTIVATION with ``FUNC`` 6
     - illegal at the fifth REDUCE
   * - ``commit_ahead_lag1``, ``_lag64``, ``_lag128``, ``commit_ahead_lag1_minimal``
     - lookups, then REDUCEs up to the last legal commit, then BILINEARs
       that catch up
     - DONE
   * - ``commit_ahead_over_lag1``, ``commit_ahead_over_lag1_minimal``
     - the same with one commit more
     - illegal at that REDUCE
   * - ``commit_queue_255``
     - REDUCEs of 64, 64, 64 and 63 commits before any lookup
     - DONE
   * - ``commit_queued_opcode``, ``commit_queue_255_opcode``,
       ``commit_queue_full_opcode``
     - REDUCEs of 64, 255 or 256 commits that wait in the queue, then an
       unknown opcode
     - illegal at the opcode
   * - ``commit_fault_bilinear_lag8``
     - a REDUCE and a cost BILINEAR at ``LAG`` 8, then a BILINEAR with a
       reserved sampler bit set
     - illegal at the second BILINEAR
   * - ``commit_fault_reduce_lag1``
     - a REDUCE and a sample BILINEAR at ``LAG`` 1, then a REDUCE with a
       reserved vector-unit bit set and a second BILINEAR
     - illegal at the second REDUCE
   * - ``commit_fault_overlap_lag8``
     - a REDUCE and a cost BILINEAR at ``LAG`` 8, then a REDUCE whose W
       starts at its RA
     - illegal at the second REDUCE
   * - ``commit_fault_slverr_lag1``
     - a REDUCE and a cost BILINEAR at ``LAG`` 1, then a DMA load answered
       with SLVERR
     - SLVERR at the load
   * - ``commit_fault_decerr_sample``
     - a REDUCE, a DMA load answered with DECERR, then sample BILINEARs and
       a REDUCE at ``LAG`` 1
     - DECERR at the load
   * - ``commit_fault_opcode_lag128``
     - two REDUCEs and three cost BILINEARs at ``LAG`` 128, then an unknown
       opcode
     - illegal at the opcode
   * - ``commit_fault_queue_full_lag128``
     - four REDUCEs, four cost BILINEARs and three REDUCEs at ``LAG`` 128,
       the last one past the commit rule
     - illegal at the last REDUCE
   * - ``commit_fault_queued_lag1``
     - four REDUCEs, a cost BILINEAR, a REDUCE of 63 and a second BILINEAR
       at ``LAG`` 1, then an unknown opcode
     - illegal at the opcode

Note that the lag rule forbids lookups before the commits they wait for, so
each ``commit_ahead`` case starts with REDUCEs. At ``LAG`` 1 the program is
a REDUCE of 64 pixels, a BILINEAR of 64, REDUCEs up to commit 318 and four
BILINEARs. The model checks the boundary itself for ``LAG`` 1, 64 and 128,
with and without earlier lookups, after a FRAME fence, for skipped REDUCEs
and in the minimal build (``make test-model``).

The depth cache drops the commits that arrive while a fault is pending. Only
the memory of the aborted job can tell, and it is not compared. The next job
(``dma_roundtrip``) starts with the cache invalidated.

The ``commit_dropped_*`` cases run ``dropped_commits``, in which a REDUCE
never makes the commits that later lookups wait for. The program loads the
table and runs a cost-mode BILINEAR with ``SEQF``, a REDUCE in expectation
mode with ``SEQF`` and reserved bit 127 set, and a second cost-mode BILINEAR
with its own W range. The REDUCE passes decode and takes its commit numbers,
and the vector unit then rejects it without a commit. The job registers stay
at reset apart from ``MAP_SIZE``, ``SIG_K`` (8) and ``LAG``, and from the
view 1 homography and the inverse-depth registers in the cases that sample
their map. Every case must end with the illegal-instruction fault at the
REDUCE with no failed assertion, and the following ``dma_roundtrip`` must
pass.

.. list-table::
   :header-rows: 1

   * - Case
     - Program
     - Lookups left without their commits
   * - ``commit_dropped_lookups``
     - 8 by 2 map, ``NPIX`` 8, ``LAG`` 8
     - 8 to 15
   * - ``commit_dropped_lookups_shared``
     - the same, with the second BILINEAR on the parameter slot of the
       first, so that it follows the REDUCE in the ring
     - 8 to 15
   * - ``commit_dropped_lookups_scores``
     - 16 by 16 map sampled through an identity homography, the REDUCE
       reading the scores of the first BILINEAR
     - 8 to 15, if the second BILINEAR starts before the fault
   * - ``commit_dropped_lookups_lag64``
     - 16 by 16 map sampled through an identity homography, ``NPIX`` 64,
       ``LAG`` 64
     - 64 to 127
   * - ``commit_dropped_lookups_minimal``
     - ``commit_dropped_lookups`` in the minimal build, where every lookup
       misses and the fault and the next job are checked
     - 8 to 15

The model checks that the programs of ``commit_dropped_lookups`` and
``commit_dropped_lookups_lag64`` complete when the reserved bit is clear
(``make test-model``).

The ``commit_fault_*`` cases run ``fault_lookups``, which loads its inputs,
waits at a FENCE and then starts REDUCEs with ``SEQF`` and BILINEARs with
``SEQF`` together, so that lookups wait for commits that the vector unit is
still making when the fault becomes pending. A REDUCE reads 16 probability
words a pixel (``CW`` 15), which makes its commits slower than the lookups.
In the first six cases the fault arrives while lookups still wait for
commits. In the last two it arrives while commits made before it wait in the
queue, which the lookups must still see, with a full queue at ``LAG`` 128 and
with over 300 commits outstanding at ``LAG`` 1.

Restart after a fault
~~~~~~~~~~~~~~~~~~~~~

The ``restart_*`` cases check that the job after an aborted one uses the
depth cache correctly. A case file can hold a whole follow-up case in its
``after`` field. The model writes it into the ``after`` folder of the case,
and the testbench runs it after the first job without a reset, in the same
steps as ``dma_roundtrip``. A follow-up can have a follow-up of its own.

The cases run ``restart_steps``, which has the REDUCEs and BILINEARs of
``commit_steps`` in either BILINEAR mode, a REDUCE with a reserved bit set
(retired as illegal by the vector unit, so it makes no commits) and a ReLU
over 1,536 words. The first job of every case is at ``LAG`` 8:

#. the table load and a REDUCE of 64 commits;
#. a sample-mode BILINEAR of 64 lookups;
#. the ReLU, which keeps the vector unit busy;
#. the illegal REDUCE (commits 64 to 127);
#. a second sample-mode BILINEAR, whose lookups 72 to 127 wait for commits
   that never come.

Because the ReLU is ahead of it in the vector unit, the illegal REDUCE
retires only after the second BILINEAR has been issued. The job ends with the
illegal-instruction fault at the REDUCE (``FAULT_INDEX`` 23).

.. list-table::
   :header-rows: 1

   * - Case
     - Follow-up jobs
     - Outcome
   * - ``restart_dropped_lag1``, ``restart_dropped_lag64``
     - three pairs of a REDUCE of 64 and a cost-mode BILINEAR of 64, at
       ``LAG`` 1 or 64
     - DONE
   * - ``restart_dropped_frame``
     - two pairs, a FRAME fence and two more pairs, at ``LAG`` 8
     - DONE
   * - ``restart_two_faults``
     - the first job again at ``LAG`` 1, where lookup 65 waits for the
       illegal REDUCE, then the three pairs at ``LAG`` 64
     - fault at the REDUCE, then DONE

Every job of a case has the same seed, and so the same table, features and
probabilities. An entry that the aborted job left in the cache would
therefore hit in the next job and change its windows and costs. The model
checks that for every case (``make test-model``).

Resets
------

``make test-top-reset`` asserts ``rst_n`` between clock edges at a point
chosen by watching the AXI ports, releases it 3 to 12 cycles later, and
drives the setup phase of an APB read of ``STATUS`` in the first cycle with
``rst_n`` high. That read must complete without ``pslverr`` and return zero.
While ``rst_n`` is low the testbench checks every cycle that ``pready``,
``rready``, ``bready``, every valid and ``irq`` are low. The memory model
completes write bursts cut by the reset and drops responses to requests made
before it. After the reset the whole case runs again and must pass.

.. list-table::
   :header-rows: 1

   * - Reset point
     - Case and latency
   * - Instruction fetch with reads outstanding
     - a 64-entry ring of FENCEs at 400 cycles
   * - A write burst cut with reads outstanding
     - ``dma_roundtrip``, reads at 200 and writes at 400 cycles
   * - A DMA load in flight
     - ``dma_roundtrip`` at 200 cycles
   * - A record burst cut
     - ``gaussian_directed`` at 60 cycles
   * - Gaussian pipelines busy (a few cycles after the first record address)
     - ``gaussian_directed`` at 60 cycles

STATUS around START and the job end
-----------------------------------

The runs ``status_default`` (default build, 60 cycles of memory latency) and
``status_minimal`` (minimal build, 100 cycles) of ``make test-top-jobs`` check
what software sees of ``STATUS`` in the cycles next to START and to the end of
a job. Their APB transfers can follow each other back to back, with the setup
phase of one in the cycle after the access phase of the one before. Each job
is one of three short programs:

* a FENCE with END,
* three SETs and a FENCE with END,
* three SETs and an unknown opcode, which faults at the fourth entry.

.. list-table::
   :header-rows: 1

   * - Item
     - Check
   * - Read after START
     - ``STATUS`` is read after 0, 1, 2 and 3 idle cycles following the START
       write and must read BUSY alone. The fetch alone takes the memory
       latency, so the job is still running.
   * - Reads to the end
     - ``STATUS`` is read back to back from the START write until the end bit
       shows, for each program under ``IRQ_ENABLE`` values 3, 1 and 2. Every
       read must be BUSY alone or the final value, BUSY clear with DONE or the
       fault bit.
   * - Registers at the end
     - ``FAULT_INDEX`` and ``IRQ_STATUS`` are read back to back after the read
       that shows the end and must already hold the final values. After each
       of the three reads ``irq`` must equal the OR of ``IRQ_STATUS &
       IRQ_ENABLE``. The same values and ``RING_HEAD`` are read again 20
       cycles later.
   * - START after the end
     - A faulting job placed after a FENCE with END is started with the setup
       phase of its START in the first cycle with ``irq`` high, and in a
       second run right after the reads that show the end. It must read BUSY
       (with the first job's DONE) at once and end with its own fault.
   * - START while busy
     - A second START follows the first back to back, in the first cycle of
       BUSY. The busy-cycle count read right after it and the retired count at
       the end must equal those of a job whose START is followed by an
       ``IRQ_ENABLE`` write.
   * - START at the end edge
     - Without backpressure, a second START is written so that its access
       phase ends from 2 cycles before to 2 cycles after the clock edge at
       which ``irq`` rises, aimed from a first job of the same ring. It must
       be ignored before that edge and taken after it, and a later START is
       never ignored when an earlier one was taken. At the edge itself either
       outcome passes, because ``irq`` may be registered after
       ``IRQ_STATUS``.

A wrong value that lasts one cycle is seen only by a read whose setup phase
falls in that cycle, so we run the reads to the end twice, the second time
with the first read one cycle later. Both runs fail on this RTL, and are
listed in the known failures. The read right after the START write returns
zero, and at the end of each program one back-to-back read returns zero
between BUSY and DONE or the fault bit. Reads after 1 to 3 idle cycles show
BUSY. In the sweep a START that ends at the ``irq`` edge is taken, and the
others follow the rule above.

Counters
--------

The testbench reads every counter after each clean job. The model counts the
events of every counter that the program alone decides, and ``mkcase``
writes them to ``expect_regs.txt`` or ``expect_perf.txt``. The last column
names short-list cases in which the expected count is not zero.

.. list-table::
   :header-rows: 1

   * - Counter
     - Checked against
     - Cases with a nonzero count
   * - instructions retired
     - the model, exactly, on every clean case
     - every clean case of the short list
   * - MAC array active cycles
     - the model's count for the array side of the build, exactly, on
       every clean case
     - ``compute_mix``, ``hazard_mix_1``, ``e2e_small``, every ``mx_*``
       case and the encoder grid cases
   * - sampler 32-channel slices
     - the model, exactly, on every clean case
     - ``e2e_small``, ``grid_small_k24``, ``frame_twice`` and the
       ``grid_minimal_*`` cases
   * - Gaussians converted, records written
     - the model, exactly, on every clean case
     - ``gaussian_directed``, ``e2e_small``, ``frame_twice``, the
       ``sh_near_zero*`` and ``sparse_*`` cases and the grid cases
   * - depth-cache lookups
     - the model, exactly, on every clean case
     - ``e2e_small``, ``grid_small_k24``, ``frame_twice`` and the
       ``grid_minimal_*`` cases
   * - depth-cache hits
     - the model, exactly, on every clean case
     - ``e2e_small``, ``frame_twice``
   * - tiles decided L0
     - the model, exactly, on every clean case
     - ``decide_paths``, ``e2e_small``, ``sparse_l0``, ``frame_twice``
   * - tiles decided L1
     - the model, exactly, on every clean case
     - ``decide_paths``, ``e2e_small``, ``sparse_l1``
   * - tiles decided Full
     - the model, exactly, on every clean case
     - ``decide_paths``, ``e2e_small``, ``frame_twice``
   * - AXI read and write beats
     - the beats seen on the AXI ports on every case, and the model's count
       on every clean case without a BILINEAR or an EMIT
     - 25 short-list cases against the model, among them ``fence_only``,
       ``dma_roundtrip``, ``store_then_load``, ``stall_free`` and every
       ``mx_*`` case (``fence_only`` writes nothing)
   * - issue stall cycles
     - zero where no two operations between FENCEs share a resource, and a
       lower bound set by unavoidable waits
     - zero on ``fence_only`` and ``stall_free``, at least one wait on
       ``dma_roundtrip``, ``ring_wrap`` and ``store_then_load``
   * - busy cycles
     - the cycles from the START write to the check, less at most 48
     - every case

The model counts the fetch as one beat for every ring beat that holds an
entry between the head and the tail, and a DMA run as every beat it touches.
Tap-cache fills and record bursts depend on timing, so jobs with them are
checked against the ports only. The busy and stall counts depend on timing
in general, so the model gives a stall count only where the program fixes
it, and the busy count only through the bound above.

Of the 127 cases in ``dv/tests/cases``, 71 end without a fault. Each of
them carries the model's exact count of the nine counters of the
``expect_regs.txt`` file and of the MAC-active cycles at ``MX_DIM=8``, and
32 of them also carry the exact AXI read and write beats. Every counter
but two therefore has an exact model count that is not zero on at least 13
cases (tiles decided L1) and up to 71 (instructions retired). The two
exceptions are the stall counter, checked exactly only as zero on
``fence_only`` and ``stall_free`` and against a lower bound on three cases,
and the busy counter, which has no model count. The record stream
``perf_records`` also printed every counter in ``make perf-records-top``,
and its retired instructions, Gaussians and records equal the model's. At
full size the measurement cases check the MAC-active cycles of ``perf_mx``
(294,912) and ``perf_mx_ring`` (147,456) and the slices of ``perf_smp``
(393,216) against the model, so the numerator of each throughput figure is
the model's count.

After the counter checks of every job the testbench reads all 14 counters,
waits 64 cycles and reads them again, and each must hold its value, because
the counters count only while BUSY. Without this a counter that went on
counting after the job would pass, since the busy bound is taken at the first
read. We checked that it fails by calling it while a job runs
(``dma_roundtrip``: the busy, retired, read-beat and stall counters moved),
and it passed on ``dma_roundtrip`` at 60 cycles with seed 2 and on
``dma_read_slverr`` followed by ``dma_roundtrip`` at 400 cycles with seed 3.
It was added after the sweep runs below, which ran without it.

Results
-------

The cases above ran with the settings of the short runs of ``make
test-top-cases`` (60 cycles with seed 2 and 400 cycles with seed 3), and the
reset runs are those of ``make test-top-reset`` plus the records, Gaussian and
load points again at the other latency. The counts are those of the run
summary, in which a clean case passes once more when the memory it wrote is
the same at both latencies.

.. list-table::
   :header-rows: 1

   * - Group
     - Runs
     - Result
   * - Every case of the Errors table except those of the next row, with
       ``fence_only``
     - 47 fault cases at both latencies, each followed by a clean job, and
       2 clean cases
     - 100 passed, 0 failed
   * - ``quat_inf``, ``quat_neg_inf``, ``gather_range``,
       ``gather_batch_range``, ``illegal_fence``, ``illegal_npix``,
       ``illegal_range_end``, ``frame_twice``
     - 8 cases at both latencies
     - 17 passed, 0 failed
   * - Reset points
     - 8 runs
     - 8 passed, 0 failed
   * - Cases with a model count of AXI beats or stall cycles (``fence_only``,
       ``ring_wrap``, ``dma_roundtrip``, ``store_then_load``,
       ``compute_mix``, ``hazard_mix_1``, ``hazard_mix_2``,
       ``stall_free``, ``fence_fields_ignored``, ``mx_weight_ring``,
       ``frame_twice``)
     - 11 cases at both latencies
     - 33 passed, 0 failed
   * - ``mx_*`` cases of the short list with a model count of AXI beats
     - 15 cases at both latencies
     - 30 runs passed, 0 failed
   * - ``frame_twice_lag``, and ``mx_wsync_cold`` with ``mx_weight_ring``
     - 3 cases at both latencies
     - 6 runs passed, 0 failed

Taps outside the map and short tiles
------------------------------------

Each ``smp_outside_*`` case samples pixel (0, 0) of an 8 x 8 map with 64
channels through three views, once in sample mode (hypotheses 0 to 15) and
once in cost mode. Only ``M02``, ``M12``, ``M22`` and ``HOMO_B`` are nonzero,
and the inverse depth is the hypothesis index, so ``u = M02 + B0 k`` and
``w = M12 + B1 k``. View 1 walks inside the map (``u`` from 1.25 to 6.875)
and carries the score. Views 2 and 3 are probes whose every sample must be
+0, so their scores are those of view 1 alone. Every map holds random data,
so a coordinate that wraps into the map reads nonzero values. Cases whose
name ends in ``_minimal`` run on the minimal build. We spread the probes
over both builds to keep the short list small, because VIEWS of at most 4
leaves room for two probes a job.

.. list-table::
   :header-rows: 1

   * - Case
     - View 2
     - View 3
   * - ``smp_outside_pow2``
     - ``u = 2^17``
     - ``u = -2^17``
   * - ``smp_outside_far_minimal``
     - ``u = 2^20``
     - ``u = 2^23``
   * - ``smp_outside_step``
     - ``u = 1e9``
     - ``u = 0.75 + 2^20 k`` (in the map at k = 0 only)
   * - ``smp_outside_sweep_a_minimal``
     - ``u = 65,536.5``
     - ``u = 98,304``
   * - ``smp_outside_sweep_b``
     - ``u = 100,000.25``
     - ``u = 131,071.5``
   * - ``smp_outside_sweep_c_minimal``
     - ``u = 150,000.25``
     - ``u = 262,144``
   * - ``smp_outside_behind``
     - ``M22 = -0``
     - ``M22 = +0``
   * - ``smp_outside_overflow_minimal``
     - ``M22`` NaN
     - ``M02 = 0x7F7FFFFF`` with ``M22 = 0x00800000`` (``u`` overflows)
   * - ``smp_outside_inf``
     - ``u = +inf``
     - ``u = -inf``
   * - ``smp_outside_nan_minimal``
     - ``u`` NaN
     - ``w`` NaN

``w`` is 0.5 in every probe but the last. The model's self-tests check
these samples for +0, the in-map samples against
``scipy.ndimage.map_coordinates``, and the scores against the sum of the
written samples bit for bit.

``tile_cut`` and ``tile_emit_twice`` (and their ``_minimal`` forms) run
Full-path tiles of an 8 x 8 map at T = 4. In ``tile_cut`` tile (1, 1) ends
after one EMIT of five pixels with ``LAST``, and tile (0, 0) follows whole.
The tile table must count 5 and 16 records, and the pixel table keeps its
initial contents for the eleven pixels that were not converted. In
``tile_emit_twice`` tile (1, 0) emits batch 0 twice, so it counts 32 records
and its pixel entries name the second conversions. Both tables are filled
with random data before the job and compared whole.

``tile_begin_skipped`` checks the path before the first BEGIN. A store
predicated on Full runs and one predicated on L0 and L1 is skipped, and a
BEGIN of tile (5, 0), outside the map and predicated on L0, is skipped
without a fault. After each real BEGIN a skipped BEGIN of another tile must
leave the tile as it was, so both tiles count 16 records in their own
entries.

On the RTL of release 1.0 every probe at ``|u| >= 2^17``, behind the camera
or with a non-finite coordinate samples 0x7E00, and its job's scores are NaN
(0x7FC00000). The probes below ``2^17`` sample +0, so the two sweep cases
with them pass. The tile cases write every byte as the model does, but the
tile checker reports "tile end after 0 pixel entries, want 16" at the first
tile end.

.. list-table::
   :header-rows: 1

   * - Cases
     - Runs
     - Result
   * - ``smp_outside_sweep_a_minimal``, ``smp_outside_sweep_b``
     - 2 cases at both latencies
     - 6 passed, 0 failed
   * - ``tile_begin_skipped``
     - 1 case at both latencies
     - 3 passed, 0 failed
   * - the other eight ``smp_outside_*`` cases and the four tile cases
     - 12 cases at both latencies
     - 0 passed, 36 failed

Concurrency stress cases
------------------------

The ``stress_*`` cases drive the places where units meet at run time: the
scratchpad banks and lanes, the probe read-out of the tile scheduler, the
vector chain and the sampler with the depth cache. Their expected memory and
counters come from the model as for every other case, so they check that
no result depends on how requests meet. A register stage added on one of
these paths may change the cycle counts below, but never a written byte or
a counter.

.. list-table::
   :header-rows: 1

   * - Cases
     - Program
     - What meets
   * - ``stress_spm_a``, ``stress_spm_b``
     - ``spm_contention``: every input is loaded before a FENCE, then four
       rounds of nine operations that share no range, then a FENCE and a
       store of every result
     - requests on every one of the fifteen lanes in the same stretch of
       cycles. A round holds a DMA load of 979 to 1,000
       bytes from an unaligned address (a partial last word), a DMA store,
       a GEMM of 24 to 40 rows, a LayerNorm of 16 pixels of 64 channels, a
       sample-mode BILINEAR of 16 pixels, a softmax of 8 pixels at D = 64
       with -inf entries, a REDUCE with five results in a loaded word (a
       partial write), and a PATH.GATHER and a Full-path PATH.EMIT of one
       batch of a 16 x 16 tile. The ranges of a round start at one word
       offset within 32 words (the same bank in step), on nine different
       feature banks, or at random offsets.
   * - ``stress_vec_now``, ``stress_vec_full``
     - ``vec_chain``: 27 vector operations on ranges of their own
     - softmax at D = 128, 256, 16 and 64, each followed by its depth
       expectation, LayerNorm at 256 and 128 channels and BatchNorm at 32,
       each followed by GELU or sigmoid of its output, a sum, maximum or
       mean over channels into a loaded partial word and a mean over pixels, ReLU, GELU and
       sigmoid in FP16 and FP32 on zeros, infinities, a NaN and the FP16
       extremes, and tile statistics of 24 probes. The D = 16 softmax has
       windows of eight scores, a pixel with every score at -inf, a flat
       pixel, a NaN and an infinity. In ``_now`` the store of a result
       follows its operation at once. In ``_full`` it follows four
       operations later, so up to five vector operations are in flight.
   * - ``stress_smp_block``, ``stress_smp_lag64``, ``stress_smp_overlap``
     - ``smp_busy``: cost-mode BILINEARs of 64 listed pixels with ``SEQF``,
       each followed by its softmax and its depth expectation with commits,
       and a store of every cost volume and depth word
     - the sampler channels over every sampled view, with lookups that hit
       and miss. Half of each batch (60 percent in ``_overlap``) repeats
       pixels whose commits the lag already lets its lookups see, and the
       rest are new pixels, from one 10 x 10 block in ``_block`` and from
       the whole map otherwise. In ``_overlap`` BILINEAR b + 1 comes before
       the softmax of batch b, at ``LAG`` 128.
   * - ``stress_tile_t8``, ``stress_tile_t4``, ``stress_tile_t16``,
       ``stress_tile_t32``
     - ``encoder`` with host features and side traffic: after each
       PATH.GATHER, DECIDE and EMIT, a load from an unaligned address, an
       ACTIVATION (ReLU, GELU or sigmoid, FP16 or FP32, with infinities and
       -0), a REDUCE over pixels and two stores, on six sets of ranges in
       words 0x900 to 0xBFF
     - the tile's scratchpad lane and its probe read-out with the DMA and
       vector lanes on the same banks, on L0, L1 and Full tiles, border
       tiles and tiles whose pixels are all probes

The sampler cases:

.. list-table::
   :header-rows: 1

   * - Case
     - C, views, D
     - R, K, ``HAM_THRESH``, ``LAG``
     - Batches
     - Lookups, hits
   * - ``stress_smp_block``
     - 32, 3, 16
     - 2, 8, 1, 64
     - 3
     - 192, 122
   * - ``stress_smp_lag64``
     - 64, 4, 32
     - 4, 16, 2, 64
     - 4
     - 256, 163
   * - ``stress_smp_overlap``
     - 96, 4, 32
     - 8, 24, 3, 128
     - 5
     - 320, 154

The tile cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Map, T, C, views, D
     - Tiles L0, L1, Full
     - Records
     - Note
   * - ``stress_tile_t8``
     - 18 x 10, 8, 32, 2, 16
     - 1, 2, 3
     - 160
     - a 2 x 10 border column, and a 2 x 2 corner tile of four probes on L0
   * - ``stress_tile_t4``
     - 22 x 18, 4, 32, 2, 16
     - 11, 8, 11
     - 244
     - 30 tiles, a border column and a border row two pixels wide
   * - ``stress_tile_t16``
     - 40 x 36, 16, 64, 3, 32
     - 2, 3, 4
     - 872
     - SH degree 3, border tiles 8 wide and 4 high
   * - ``stress_tile_t32``
     - 32 x 32, 32, 32, 2, 16
     - 1, 0, 0
     - 10
     - one tile of 1,024 pixels in 16 batches, ten probes absorbing 1,014
       pixels

The model checks that the operations of a contention round share no range
apart from the tile state that BEGIN, GATHER and EMIT pass on, that the
sampler cases both hit and miss, that ``stress_tile_t4`` takes every path,
and that the stress cases write the same memory from a random scratchpad
(``make test-model``).

``stress_spm_a``, ``stress_vec_now``, ``stress_smp_block`` and
``stress_tile_t8`` are on the short list, one for each place. ``make
test-top-stress`` runs all eleven at 60 cycles of latency with seed 1, 200
with seed 2 and 400 with seed 3 (``TOP_STRESS_RUNS``), in a folder of its
own, so it can run beside ``make test-top-cases``.

Long cases
----------

Three encoder cases are too long for the short list and run in ``make
test-top-long``, one simulation per run with a cycle budget of its own. The
model's MAC-active count at the layout size bounds each job from below, and
the budgets lie far above it, so a run that reaches its budget is stuck
rather than slow. A run is given as case, latency, seed and budget, for
example ``make test-top-long TOP_LONG_RUNS=e2e_medium:200:2:200000000``, and
runs started by separate make calls leave each other's summaries alone.

On the final RTL of this release every run passes, with no failed check and
every expected byte equal to the model. We ran ``e2e_medium`` two at a time
and the other two cases four at a time, in the simulator with its default
threads:

.. list-table::
   :header-rows: 1

   * - Case
     - Latency, seed
     - MAC-active cycles (model)
     - Cycles
     - Checks
   * - ``e2e_medium``
     - 200, 2
     - 10,747,904
     - 13,558,112
     - 235
   * - ``e2e_medium``
     - 400, 3
     - 10,747,904
     - 13,912,439
     - 235
   * - ``big_map``
     - 200, 1
     - 3,942,400
     - 4,387,713
     - 187
   * - ``big_map``
     - 400, 3
     - 3,942,400
     - 4,445,735
     - 187
   * - ``t32_c256_d256``
     - 200, 2
     - 524,288
     - 6,377,196
     - 189
   * - ``t32_c256_d256``
     - 400, 3
     - 524,288
     - 6,830,252
     - 189

Each case wrote the same memory at both latencies, and ``e2e_medium`` (49,159
read and 5,564 write bursts) the same as its two runs on the RTL before the
last three changes below. Every case gave the same cycle counts on both
trees. ``e2e_medium`` ran at about 5,700 cycles a second, and with four runs
at once ``big_map`` at about 3,600 and ``t32_c256_d256`` at about 3,000.

The last three RTL changes of the release rewrite an adder in place and keep
every register and every result: the exponent difference of ``bw_fp32_fma``
and the sum stage of ``bw_ggu_mul`` are written out as a 3:2 tree and a
prefix add, and ``bw_int32_to_fp32`` with its count stage counts leading
zeros on the differences of neighbouring bits and forms the complement
behind the count register. We checked each against the RTL before it with
Yosys's equivalence passes (``equiv_make``, ``equiv_simple``,
``equiv_induct``). ``bw_fp32_fma``, ``bw_int32_to_fp32`` without the count
stage and ``bw_ggu_mul`` at five of its six parameter sets in the block are
proved equal. The set of ``bw_ggu_local`` (50 by 49 bits in pieces of 17)
was still open after 50 minutes and was stopped. ``bw_int32_to_fp32`` with
the count stage keeps the complement in another form, so its registers do
not match by name, and a bounded check of ten cycles from equal start
states found no difference. The check has no make target. Apart from the
CI short list, ``e2e_medium`` and the runs of the table, the top-level runs
outside CI in this release ran on the RTL before these changes.

Earlier trees ran these cases on a shared machine that often ran out of
memory. The simulator then restarted runs from cycle 0 after a fault of its
own ("starting anew", quoted in ``tools/README.rst``), and a run of several
million cycles could not be counted on to end. No run restarted in this
release. With one simulator thread (``SIM_THREADS=1``) ``e2e_small`` did not
reach its first 100,000 cycles in 8.5 minutes, against 3 minutes with the
default threads, so one thread is no remedy.

Start states and ``a_idle_quiet``
---------------------------------

The ``bw_mx`` check ``a_idle_quiet`` (no scratchpad request while the array
reports idle) fired once in an earlier Verilator run of ``e2e_small`` whose
seed was not recorded. We ran ``e2e_small`` in the simulator, on the
same RTL as the long runs above, from six random start states of ``bw_top``, each with its own latency and
backpressure seed, for example ``SIM_START_SEED=2 make test-top-cases
TOP_CASES=e2e_small TOP_SHORT_RUNS=200:2``. Each run took 3 to 8 minutes,
and the six wrote the same memory:

.. list-table::
   :header-rows: 1

   * - Start seed
     - Latency, seed
     - Cycles
     - Result
   * - 1
     - 60, 1
     - 591,603
     - passed, 188,480 bytes equal to the model, no assertion fired
   * - 2
     - 200, 2
     - 618,994
     - passed, 188,480 bytes equal to the model, no assertion fired
   * - 3
     - 400, 3
     - 659,236
     - passed, 188,480 bytes equal to the model, no assertion fired
   * - 4
     - 60, 4
     - 597,456
     - passed, 188,480 bytes equal to the model, no assertion fired
   * - 5
     - 200, 5
     - 622,779
     - passed, 188,480 bytes equal to the model, no assertion fired
   * - 6
     - 60, 6
     - 597,226
     - passed, 188,480 bytes equal to the model, no assertion fired

No Verilator run of ``e2e_small`` was made (see below), so the
check was not watched again in Verilator, where registers without a reset
start from ``+verilator+rand+reset+2`` values rather than from the
simulator's two-state draw.

Verilator build of the top level
--------------------------------

We built the layout size of the same RTL with the settings of
``dv/top/top.mk`` (``-fno-inline``, ``--assert``, ``--timing``,
``OPT_FAST=-O1``) and one job. The front end took 9.5 minutes on the loaded machine and 3.9 GB of memory,
and wrote 404 MB of C++ in 1,476 files, 244 MB of it on the fast path. With
one job Verilator put every fast-path file into a single compile unit, and
that one compiler process was stopped by the out-of-memory killer. No
top-level Verilator binary was built, so the speed of a few
hundred cycles a second was neither measured again nor profiled, and
``e2e_small`` was not run in Verilator.

The generated C++ shows where the size comes from. The model has 4,819
instances, and each of the 256 ``bw_fp16_mac`` instances has 0.29 to
0.34 MB of C++ of its own (78 MB in all), so they share almost nothing. The
135 ``bw_fp32_fma`` instances take 53 MB and the 242 ``bw_fp32_add``
instances 14 MB. Each instance's functions reach the signals of its children
through absolute paths of the symbol table, so ``-fno-inline`` saves little
code while it keeps Verilator from optimizing across module boundaries. Every
rising clock edge calls about 15,600 functions in the active region and
6,400 in the NBA region. A fast path this far beyond the processor's caches
would be bound by instruction fetch, which fits the speed seen, but this is
an inference from the code and not a measurement. Two changes follow from
it and were not tried: ``--output-groups`` with more units than jobs, which
bounds the memory of each compile, and hierarchical Verilation of the
repeated blocks (``bw_mx_pe``, ``bw_ggu_pipe``), so that one copy of their
code serves every instance.

Sweep and throughput runs
-------------------------

``make test-top-sweep`` runs every case except the four measurement cases
(123 cases) at 60, 200 and 400 cycles of memory latency, each with three
backpressure seeds:

.. list-table::
   :header-rows: 1

   * - Seed
     - AR, AW and W ready low
     - R and B held back
     - Other settings
   * - 1
     - 10 percent of cycles
     - 5 percent
     -
   * - 2
     - 35 percent
     - 17 percent
     -
   * - 3
     - 50 percent
     - 25 percent
     - read bursts of different IDs interleaved, 64 reads and 16 writes
       accepted by the memory model

Requirement 1 asks for identical outputs at every latency and seed. The
model has no notion of latency, so every run of a case is compared with the
same expected file. Each run compares every byte the model writes, and the
chunks next to them, and fails on a write to any other chunk, so a passing
run has written exactly the model's bytes. The case runner also checks it
directly. It keeps the memory written by each run (bytes and byte enables)
and compares it with ``cmp`` between the passing runs of every completed
case, both within one call and against the passing runs of earlier calls on
the same case files (a kept file older than the case's ``meta.txt`` is left
out). A difference fails the case. Memory written by a faulted job is not
compared, because the specification leaves it unspecified.

One simulation runs a list of cases, and the case runner splits its log into
one log per case. A run passes only when the testbench wrote a pass result
for the case and the case's own log is readable, reaches the line that ends
the case with no failed check, and holds no error line. Assertions report
only in the log, so a lost or cut log fails the run. Every call of the
runner keeps its lists and batch logs in a folder of its own under
``batches/``, so calls in one build folder can run side by side. Two calls
must still not run the same case at the same latency and seed, because they
write the same result files.

The grid check runs first and fails the target when a value of a run-time
parameter has no encoder case. A value counts only in a build that uses it,
so the window ratio and the signature length count only with the depth
cache, and the thresholds and bandwidths only with the sparsification. It
passed (21 encoder cases, no gap) with every value the requirements name:
2, 3 and 4 views, maps from 32x32 to 256x256 with non-square maps and maps
that are not a multiple of T, 32 to 256 channels, 16 to 256 hypotheses, R of
2, 4 and 8, T of 4 to 32, K of 8 to 32, SH degrees 0 to 3, and at least three
settings of each threshold and bandwidth.

A threshold that is met exactly cannot be seen in a case file, because it
depends on the statistics the model computes, so we read them from the model
and keep them by a model test (``make test-model``, test
``test_cases_with_statistics_at_the_thresholds``). The specification has four
comparisons with a job register:

.. list-table::
   :header-rows: 1

   * - Comparison
     - Met exactly in
     - Result at equality
   * - feature variance < ``TAU_F``
     - ``grid_small_k24`` and ``grid_small_tau_d_met``, tile 19 (variance
       0.15852627)
     - not L0 (the tile takes L1)
   * - depth deviation < ``TAU_D``
     - ``grid_small_tau_d_met``, tile 11 (deviation 0.47789672 with a
       variance above ``TAU_F``)
     - not L1 (the tile takes Full)
   * - smallest Hamming distance <= ``HAM_THRESH``
     - ``e2e_small`` (249 lookups at the threshold, 111 one above it),
       ``frame_twice`` (15 at it), ``dcache_hits`` (12 at it)
     - a hit
   * - rnd32(n) <= ``QUAT_THRESH``
     - ``quat_at_thresh``, a quaternion (2^-12, 0, 0, 0) whose n is the
       reset threshold 2^-24
     - degenerate, so the job faults

``grid_small_tau_d_met`` is ``grid_small_k24`` with ``TAU_D`` set to the
depth deviation of tile 11, so its four tiles take all three paths: L0
(tile 4), L1 below ``TAU_D`` (tile 0), L1 at ``TAU_F`` (tile 19) and Full at
``TAU_D`` (tile 11). The counts of L0, L1 and Full tiles are checked
exactly, so a comparison that took equality as met would fail the case.
Before this case no tile of ``grid_small_k24`` or ``grid_t4_c256`` met
``TAU_D`` exactly, and the other encoder cases were not examined. The zero-quaternion cases are degenerate through n = 0
whatever the threshold, so only ``quat_at_thresh`` reaches the equality of
``QUAT_THRESH``.

The sweep was not run in full on this RTL. Each simulation ran at about
2,000 cycles a second on the shared machine (a load of 20 to 30 on eight
cores), and the simulator stopped four runs on an internal fault of its own
(see below). An earlier call at 200 cycles with seed 1 ran the short list
and ten of the sweep-only cases:

.. list-table::
   :header-rows: 1

   * - Cases
     - Cycles of the run
     - Result
   * - ``grid_minimal_sh1`` (minimal build)
     - 216,256
     - passed, every byte equal to the model
   * - ``grid_wide_d256``
     - 566,986
     - passed, every byte equal to the model
   * - ``grid_256``
     - 331,234
     - passed, every byte equal to the model
   * - the 36 fault cases of the Errors table that the short list names, each
       followed by ``dma_roundtrip``
     - 2,231 to 157,949 a case, with the job after the fault
     - 36 passed, 0 failed
   * - the 25 mode cases of the short list (SH near zero, sparse paths,
       deconvolution, INT8, attention and weight-ring cases)
     - 1,719 to 219,360 a case
     - 25 passed, every byte equal to the model
   * - the other 42 cases of the short list, among them ``e2e_small``
       (616,293 cycles)
     - 323 to 616,293 a case
     - 42 passed, every byte of the 23 clean cases equal to the model
   * - ``hazard_mix_2``, ``hazard_mix_3``, ``bilinear_cost``,
       ``bilinear_sample``, ``dcache_hits``, ``grid_v4_c64_d64`` and
       ``e2e_small_minimal`` (minimal build), which only the sweep runs
     - 3,051 to 868,231 a case
     - 7 passed, every byte equal to the model

We then ran the other sweep-only cases at 200 cycles with seed 1, and the
sweep-only cases outside the long ones at the two extreme points, 60 cycles
with seed 1 and 400 cycles with seed 3. Each call was ``make test-top-sweep
TOP_JOBS=1`` with ``TOP_CASES`` and ``TOP_SWEEP_RUNS`` set, and two ran at
once. The last two calls held the simulator to one thread, and neither met
the internal fault in its 27 and 35 minutes. Cycles are those of the case alone:

.. list-table::
   :header-rows: 1

   * - Latency, seed
     - Cases and cycles
     - Result
   * - 200, 1
     - ``e2e_t16_predicated`` (1,198,789), ``e2e_t32`` (1,379,855),
       ``grid_t4_c256`` (1,501,900)
     - 3 passed, every byte equal to the model
   * - 200, 1
     - ``e2e_medium_part``, ``grid_v3_c128_d128``
     - stopped by the simulator's internal fault, not completed
   * - 60, 1
     - ``bilinear_sample`` (2,393), ``bilinear_cost`` (5,978),
       ``hazard_mix_2`` (11,458), ``hazard_mix_3`` (11,857),
       ``grid_wide_d256`` (198,675), ``grid_256`` (277,359), ``dcache_hits``
       (599,581), ``grid_minimal_sh1`` (83,591, minimal build),
       ``e2e_small_minimal`` (565,851, minimal build), ``grid_v4_c64_d64``
       (753,192), ``e2e_t16_predicated`` (1,186,016), ``grid_t4_c256``
       (1,471,625)
     - 12 passed, every byte equal to the model
   * - 400, 3
     - ``bilinear_sample`` (4,874), ``bilinear_cost`` (7,972),
       ``hazard_mix_2`` (16,520), ``hazard_mix_3`` (18,066),
       ``grid_minimal_sh1`` (90,518, minimal build), ``grid_wide_d256``
       (206,793), ``grid_256`` (311,508), ``e2e_small_minimal`` (634,129,
       minimal build), ``dcache_hits`` (664,863), ``grid_v4_c64_d64``
       (937,315), ``e2e_t16_predicated`` (1,230,414), ``grid_t4_c256``
       (1,569,053)
     - 12 passed, every byte equal to the model
   * - 400, 3
     - ``e2e_t32``
     - stopped by the simulator's internal fault, not completed

The memory written was the same in every passing run of the twelve cases
that passed at more than one point (``e2e_t16_predicated`` and
``grid_t4_c256`` at all three). The 60-cycle call (twelve cases, 2,092 s of
wall time for 5.17 million cycles) found the memory of all twelve equal over
26 passing runs, its own and the earlier ones, and reported ``24 passed, 0
failed``. The last 400-cycle call (seven cases, 1,617 s for 2.86 million
cycles) reported ``14 passed, 0 failed``. The 400-cycle runs of the other
five cases came from a call stopped before its summary, and the 60-cycle
call compared their kept files. In a first 60-cycle call, stopped early, ``activation_range``,
``bilinear_projective_cost``, ``dma_read_decerr`` and ``dma_write_decerr``
of the short list also passed.

The simulator's internal fault restarted a run from cycle zero at a lower
optimisation level, after which it made little progress, so we stopped each
such run. It struck ``e2e_medium_part`` at 200 cycles after 7.8 million
cycles of the case, ``grid_v3_c128_d128`` at 200 cycles after more than a
million, ``e2e_t32`` at 400 cycles, and ``grid_t4_c256`` at 400 cycles, which
then passed in a new simulation. No mismatch or assertion was reported
before any of them stopped. ``e2e_medium_part`` needs about 10.5 million
MAC-active cycles at the layout size (from its expected counters), about as
many as ``e2e_medium``, so it is in effect a long case.

We then started the points 60:2, 200:2 and 400:1 on 119 cases, every sweep
case but ``e2e_medium_part`` and the three long cases, one call a point and
three calls at once, for example ``make test-top-sweep TOP_JOBS=1
TOP_SWEEP_RUNS=60:2 TOP_CASES=...``. The three calls were stopped from
outside after 12 minutes 44 seconds, before their summaries, and the shared
memory lease let the later calls run only the two threshold cases below. We counted
their runs by the runner's rule above. Nineteen runs of the list that each
call had under way had written a pass result but had no log of their own,
because the call stopped before it split its batch log. The old rule would
have counted them as passes. We split their logs from the batch logs
afterward, and each reached the end of its case with no failed check and no
error line.

.. list-table::
   :header-rows: 1

   * - Latency, seed
     - Cases run
     - Passed
     - Failed
     - Cycles of the cases
   * - 60, 2
     - 23 (12 clean), among them ``dcache_hits`` (602,253 cycles),
       ``grid_small_k24`` and ``mx_wsync_parts``
     - 23
     - 0
     - 825,115
   * - 200, 2
     - 20 (10 clean)
     - 20
     - 0
     - 813,600
   * - 400, 1
     - 18 (9 clean)
     - 18
     - 0
     - 870,672

Each call ran one simulation at a time, at about 1,100 cycles a second of
wall time with its compiles, on the machine at a load of about 19. The 19
pairs of passing runs of the 12 clean cases wrote the same memory, compared
with ``cmp`` on the kept files.

The two threshold cases ran later, in calls of their own at 60:2, 200:2,
400:1 and 400:3 (``make test-top-sweep TOP_JOBS=1 TOP_SWEEP_RUNS=400:3
TOP_CASES="grid_small_tau_d_met quat_at_thresh"``). All eight runs passed:

.. list-table::
   :header-rows: 1

   * - Latency, seed
     - ``grid_small_tau_d_met``
     - ``quat_at_thresh`` with ``dma_roundtrip``
     - Wall time of the call
   * - 60, 2
     - 42,386 cycles, 11,680 bytes equal to the model
     - fault status equal to the model, then ``dma_roundtrip`` passed
     - 36 s
   * - 200, 2
     - 43,803 cycles, the same
     - the same
     - 49 s
   * - 400, 1
     - 46,075 cycles, the same
     - the same
     - 41 s
   * - 400, 3
     - 46,809 cycles, the same
     - the same
     - 35 s

The tile counters of ``grid_small_tau_d_met`` (one L0, two L1 and one Full
tile) equal the model's in every run, so the RTL takes Full at a deviation
equal to ``TAU_D``, and ``quat_at_thresh`` faults on the quaternion whose
norm equals ``QUAT_THRESH``. The written memory was the same at all four
points. Each call, compile included, took under a minute, so both cases
joined the short list of ``make test-top-cases``.

Not run on this RTL:

* every case at 60 cycles with seeds 2 and 3, at 200 cycles with seeds 2 and
  3, and at 400 cycles with seeds 1 and 2, except 81 cases at 60 cycles with
  seed 3 and at 400 cycles with seed 2 (below);
* the short list at 60 cycles with seed 1, except the four cases above, and
  at 400 cycles with seed 3 in this target (the short runs of ``make
  test-top-cases`` take 60 cycles with seed 2 and 400 cycles with seed 3,
  and were not part of these runs);
* ``e2e_t32`` at 60 and 400 cycles;
* ``e2e_medium_part`` and ``grid_v3_c128_d128`` at every point;
* the long cases (``big_map``, ``e2e_medium``, ``t32_c256_d256``), which are
  in the sweep's list but were run only by ``make test-top-long``.

The last sweep on record before this RTL, at 200 cycles with seeds 1 and 2 on
the RTL before the fused multiply-add, passed 89 runs of 53 cases.

A throughput target fails when its simulation exits with an error, when its
log cannot be read or holds an error line, or when the log lacks the line
with no failed check, so a fired assertion fails the measurement too.
``make perf-records-top`` ran on this RTL at full size, before that rule:

.. list-table::
   :header-rows: 1

   * - Latency
     - Record write rate
     - Bound min(32, 4096 / (latency + 16))
     - Cycles of the run
   * - 60
     - 15.23 B per cycle (201,408 bytes in 13,226 cycles)
     - 32.00 B per cycle (48 percent)
     - 18,456
   * - 200
     - 11.51 B per cycle (201,408 bytes in 17,499 cycles)
     - 18.96 B per cycle (61 percent)
     - 22,931
   * - 400
     - 6.65 B per cycle (201,408 bytes in 30,299 cycles)
     - 9.85 B per cycle (68 percent)
     - 38,016

Each of the three jobs wrote 200,864 bytes equal to the model's and passed
all of its 163 checks. Every record phase took 30 cycles more than on the RTL
before the MAC-array elements deferred their rounding (15.26, 11.53 and 6.65
B per cycle), and the percentages of the bound are unchanged.

The MAC-array measurements ran on this RTL at full size at 200 cycles of
latency, each job with every byte equal to the model's and all 116 checks
passed:

.. list-table::
   :header-rows: 1

   * - Target
     - Requirement
     - Measured
   * - ``make perf-mx-top``
     - at least 0.90
     - 0.924 (294,912 MAC-active of 319,207 busy cycles)
   * - ``make perf-mx-ring-top``
     - at least 0.90
     - 0.915 (147,456 of 161,184, cold ring start)

Each took five cycles (``perf_mx``) or one cycle (``perf_mx_ring``) more than
on the RTL before the MAC-array elements deferred their rounding. ``make
perf-smp-top`` and the unit-level ``make perf-mx`` were not run again.

We also ran two of the missing points, 60 cycles with seed 3 and 400 cycles
with seed 2, on this RTL. Each call of ``make test-top-sweep`` took about 27
cases with ``TOP_JOBS=1``, because the machine's memory was shared with
synthesis and layout jobs. Only three calls a point ran before the release,
so each point holds 81 of the 117 cases outside the measurement cases,
``e2e_medium_part`` and the long cases:

.. list-table::
   :header-rows: 1

   * - Latency, seed
     - Cases
     - Result
     - Wall time
   * - 60, 3
     - 81
     - 81 passed, 0 failed, the memory of the 39 clean cases equal to that of
       their other passing runs
     - 1,020 s
   * - 400, 2
     - 81
     - 81 passed, 0 failed, the memory of the 39 clean cases equal to that of
       their other passing runs
     - 1,082 s

Not run at these two points are the 26 short cases of the fourth call
(``bilinear_cost``, ``compute_mix``, ``dma_read_decerr``,
``dma_write_decerr``, ``emit_range_decerr``, ``faults_adjacent_ops``,
``fence_only``, ``fill_decerr``, ``gather_batch_range``,
``grid_minimal_sh0``, ``grid_small_k24``, ``illegal_activation``,
``illegal_dma_store``, ``illegal_npix``, ``illegal_path_emit``,
``lag_violation``, ``mx_context_h8``, ``mx_deconv_k3``,
``mx_int8_conv_edge_sb``, ``mx_scores_h3``, ``mx_wsync_cold``, ``quat_nan``,
``ring_wrap``, ``sh_near_zero_d2``, ``sparse_l1_border`` and
``two_faults_one_op``) and the ten sweep-only cases ``grid_v4_c64_d64``,
``grid_wide_d256``, ``grid_256``, ``e2e_t16_predicated``, ``e2e_small``,
``grid_t4_c256``, ``dcache_hits``, ``e2e_t32``, ``e2e_small_minimal`` and
``grid_v3_c128_d128``. The point at 200 cycles with seed 3 was not run.

Cover points
------------

The top-level testbench samples five covergroups, which turn the tables above
into bins. They are counted in Verilator runs only, from the coverage data
file, and ``make coverage`` lists every bin with its count and then the bins
that no run hit.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Sampled
     - Bins
   * - ``cg_axi_response``
     - every R beat and every B response
     - access kind (fetch from the ring, any other read, a record write, any
       other write) crossed with OKAY, SLVERR and DECERR, 12 bins
   * - ``cg_fault``
     - every read of ``STATUS`` with a fault bit set
     - the fault code (lowest set bit) crossed with 60 and 400 cycles of
       latency, 10 bins
   * - ``cg_job``
     - every START
     - latency of 60, 200 and 400 cycles crossed with the backpressure
       (none, up to 20, 21 to 40 and above 40 percent of stalled cycles),
       12 bins
   * - ``cg_reset``
     - every reset after the first
     - a job running, reads open, a load open, a write burst cut and a
       record burst cut, 5 bins
   * - ``cg_counter``
     - every read of a counter that returns a nonzero value
     - one bin for each of the 14 counters

Continuous integration
----------------------

``.ci/run`` sizes every parallel step by ``nproc``, which counts only the
cores the run may use, so a run under ``taskset -c 0,1`` uses two jobs. Each
step prints its wall time and its CPU time, and the run ends with one line
that counts the steps passed and failed. The steps are:

.. list-table::
   :header-rows: 1

   * - Step
     - Make targets
   * - Lint
     - ``make -j1 lint``, the two builds one after the other, because
       Verilator takes about 10 GB for each at full size
   * - Tests and proofs
     - ``make test formal mutants-proof``, with at most four equivalence
       jobs
   * - Elaboration
     - ``make elab``
   * - Mutants
     - ``make mutants-ci``, each copy starting from the unit folders of the
       test step

Coverage is not part of CI. The flow that runs the unit tests once with
coverage in place of ``make test`` (``make coverage-units coverage-top
test-other``, then ``make coverage-report``) was run in a clean clone on
eight cores, with synthesis jobs running beside it. Its lint and unit-test parts finished in 9 and about
15 minutes, but the two top-level Verilator builds, which run one after the
other because each takes several gigabytes, took 28 minutes, and the
top-level runs in Verilator go one at a time at a few hundred cycles a
second. That run was stopped 53 minutes in, still in the top-level runs, so its
length to the end is not known. The step was left out of CI because it
already took longer than the old CI run (41.6 minutes) as a whole. The unit figures it gave
are in ``doc/coverage.rst``. The same run found that ``bw_tile_chk`` still
read the tile's fault register after the PATH sequencer had taken it, so
two range-fault cases at 60 and 400 cycles failed on the checker alone. The
checker now reads the register in the sequencer.

A mutant row listed in ``dv/mutants/waivers.txt`` is applied and built but
its test is not run, because either outcome passes. The only such row, M32,
is proved equal to the original by ``make formal-tile``, which runs in the
proof step. The reference model runs with one BLAS thread, because its
matrices are small and extra threads only spin on cores that make has
already filled.

Checks outside CI are ``make coverage`` (the same figures from a separate
run), ``make accuracy``, ``make test-top-sweep``, ``make test-top-full``,
``make test-top-stress``, the long top-level cases, the throughput targets, ``make synth``, ``make
pnr``, ``make gate-reset``, ``make gate-cells``, ``make gate-top`` and ``make mutants`` over every unit.
``make gate-top`` runs top-level cases on the stitched netlists of the
layout build under the synthesized glue, from unknown register contents, on
lean cell models that ``make gate-cells`` compares with the kit's own. On
the whole netlist ``fence_only``, ``dma_roundtrip``, ``gaussian_directed``
and ``stall_free`` passed in it at 60 cycles of latency with seed 1, and so
did ``make gate-reset-top`` (Implementation, section "Stitched layout build").

We measured CPU time (user plus system) on a machine shared with other jobs
at a load of 30 to 55 on eight cores and with little free memory, so every
figure is an upper bound:

.. list-table::
   :header-rows: 1

   * - Part
     - CPU time
     - Wall time
   * - ``make lint``, two jobs, in the CI run under ``taskset -c 0,1``
     - 813 seconds (235 user, 578 system), stopped when the minimal
       build's Verilator run was killed for lack of memory
     - 1,363 seconds
   * - ``test-cmd``, ``test-dcache``, ``test-common``, ``test-dma``,
       ``test-ggu``, ``test-reg``, ``test-mx``, ``test-spm`` and ``test-smp``
       with coverage, same run
     - 97, 129, 257, 89, 295, 61, 318, 61 and 329 seconds
     - 206, 1,012, 1,267, 101, 354, 85, 414, 62 and 258 seconds (the
       second and third include a pause of 13 minutes)
   * - ``test-ggu`` with coverage
     - 322 seconds
     - 547 seconds
   * - ``test-model`` (before the BLAS threads were limited)
     - 252 seconds (142 user, 111 system)
     - 1,751 seconds
   * - ``test-ggu-efma``
     - 19 seconds
     - 106 seconds
   * - One ``bw_tile`` mutant row on the two simulator runs of
       ``test-tile`` alone, six rows, each killed by the testbench
     - 8 to 24 seconds up to the first failed run
     - 143 to 235 seconds
   * - Top-level Verilator build with coverage, layout size, ``-j 2``
       (earlier measurement)
     - 7.0 minutes
     - 4.2 minutes on two idle cores

The two-core run of ``.ci/run`` was stopped in the test step, so whether
CI fits in 90 minutes on two cores has not been shown.
