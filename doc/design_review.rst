Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. Each finding below
was shown with a failing case, and the plan was changed as stated. A second
reading of the plan added findings 12 to 15, and a review of the folded
units after the first synthesis added findings 16 to 20. A review of the
change to a fused FP32 multiply-add added findings 21 to 24. The last column
names the test or run that covers each case, or says plainly that none does
yet.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A DMA store and a later DMA load of the same system-memory buffer use
       disjoint scratchpad ranges, so both issue and the load returns old or
       new data depending on latency.
     - high
     - The scoreboard tracks system-memory ranges, and a store stays in flight
       until its last write response.
     - ``make test-cmd`` (store then load with the store held in flight) and the top-level case ``store_then_load`` at 60 and 400 cycles (``make test-top-cases``)
   * - 2
     - Three 64x64x128 target maps need 3 MiB against a 256 KB feature
       region, so maps up to 256x256x256 cannot be sampled.
     - high
     - Sampled maps stay in system memory in the parity-split layout and are
       read through a tap cache in the feature region.
     - case ``big_map`` in ``make test-top-sweep``, whose job budget is raised above the 5,000,000 cycles of the short cases, because at the layout size it is slow rather than stuck (at 60 cycles of latency it completed in 7,758,541 cycles on an earlier RTL), and ``make test-top-long``, where it passes at 200 and 400 cycles of latency (4,387,713 and 4,445,735 cycles, every byte equal to the model); the sampler measurement ``make perf-smp`` goes through the tap cache
   * - 3
     - T = 32 at 128 channels needs about 660 KB of scratchpad at once.
     - high
     - Every per-pixel operation runs on batches of at most 64 pixels, and the
       tile scheduler keeps its state across a tile's batches.
     - case ``t32_c256_d256`` in ``make test-top-sweep`` (started at 60 cycles of latency, not run to completion in this release); ``make test-tile`` covers batches of T = 32 on the Full, L0 and L1 paths at 32 channels, an L0 tile of T = 32 at 64 channels and an L1 tile of T = 16 at 128 channels, whose batches the engine streams back to back
   * - 4
     - A camera 2.5 m from the origin and a surface 5 cm from it: unfused
       FP32 back-projection misses 2^-18 relative error on about 4% of points.
     - high
     - The position chain runs in an extended format with exact products and
       one rounding to FP32.
     - near-origin directed cases in ``make test-ggu`` and ``make accuracy``
   * - 5
     - q = (1.312, -0.446, -1.087, 0.9707) with band-3 coefficients near 1.7:
       FP32 rotation and Wigner-D put output m = +1 off by 9.3 FP16 ulp.
     - high
     - R and the Wigner-D entries are held in fixed point (39, 38 and 37
       fraction bits after finding 19), FP16 products are exact and summed
       wide, and the sum is rounded once.
     - this quaternion and coefficient set as a directed case in ``make test-ggu``; ``make accuracy`` runs the model on a directed set of near-zero outputs at degrees 1 to 3 (this quaternion with coefficients near 1.7, a 22.5-degree z-rotation with coefficients up to 2^8, rotations that map a band onto one coefficient, random rotations up to the FP16 maximum) and reports every record of the top-level cases, the representatives of L0 and L1 tiles included; the same rows run on the hardware as the cases ``sh_near_zero*``. The representatives mix the probe SH in FP32, rounded to odd from the exact sums, and round once to FP16 (0.63 ulp largest over their 21,300 outputs)
   * - 6
     - With 8-bit saturating ages, entries idle for 300 and 2,000 events tie,
       and the tie evicts an entry that is not the least recently used.
     - medium
     - Exact LRU with a 6-bit rank per entry forming a permutation.
     - eviction-order case in ``make test-dcache`` and the rank checker; ``make formal-dcache``
   * - 7
     - D = 16, R = 8, cached position 5.3: a window from round(x) - 1 gives
       {4, 5} where the nearest hypotheses are {5, 6}.
     - high
     - The cache stores a continuous hypothesis position, and the window
       starts at floor(x) + 1 - D/(2R), clamped to the range.
     - fractional, integer and near-end windows in ``make test-dcache``
   * - 8
     - A range violation in one operation and a DECERR in the next one: the
       reported fault and index change with memory latency.
     - high
     - Faults are precise in program order and only the oldest is reported.
     - two faulting operations retiring in either order in ``make test-cmd``; cases ``faults_adjacent_ops``, ``faults_adjacent_range_first``, ``faults_adjacent_bilinear_first`` and ``faults_store_then_load`` in ``make test-top-cases`` at 60 and 400 cycles of latency, same status and index
   * - 9
     - Threshold 0 and q = (0, 0, 0, 0): a squared norm of 0 is not below 0,
       so NaN records are written with no error.
     - medium
     - Degenerate when the squared norm is at or below the threshold or a
       component is not finite, and the threshold resets to a positive value.
     - zero, NaN and infinite quaternions at thresholds 2^-24 and 0 in ``make test-ggu``, and cases ``quat_zero``, ``quat_zero_thresh0``, ``quat_nan``, ``quat_inf`` and ``quat_neg_inf`` in ``make test-top-cases``
   * - 10
     - Eight writes of 512 B cover 32 B per cycle only up to about 110 cycles
       of latency, and one-line record bursts give 1.3 B per cycle.
     - medium
     - Records and tables are coalesced into aligned 512-byte bursts and the
       parity split is done on the scratchpad side.
     - full 512-byte bursts counted in ``make test-wr``; ``make perf-records-top`` reports the record rate at 60, 200 and 400 cycles against the stated bound (49, 62 and 69 percent of it)
   * - 11
     - A round-robin dispatcher taking one Gaussian per cycle caps the
       Gaussian unit at 1.0 per cycle.
     - medium
     - Two-wide dispatcher and collector.
     - ``make perf-ggu`` (two Gaussians a cycle in, no output backpressure)
   * - 12
     - A BILINEAR fills the tap cache and retires, a later operation
       overwrites the cache region, and a second BILINEAR on the same region
       and map hits on the stale tags.
     - high
     - Every tag is invalidated at job start, when the declared cache region
       or map changes, and on the write notice of any issued operation that
       overlaps the region or the cached maps.
     - overwritten cache region and changed map between identical operations in ``make test-smp``
   * - 13
     - With a vertical camera offset each hypothesis moves the tap down one
       row, so one-row cache lines give about 0.03 slices per cycle.
     - high
     - Cache lines are 4x2 blocks of quarter pixels, and the sampler sweeps
       one hypothesis at a time across the whole batch.
     - column sweep in ``make perf-smp``
   * - 14
     - A reset in mid-traffic leaves reads and a cut write burst in the
       fabric, which then corrupt the next job.
     - high
     - The specification requires the fabric to complete cut write bursts and
       drop old responses before reset is released.
     - ``make test-top-reset`` (the memory model completes cut bursts and drops old responses)
   * - 15
     - One EMIT with an SLVERR on its first burst and a zero quaternion in
       row 50 reports a different fault at 60 and at 400 cycles of latency.
     - medium
     - An operation collects every fault of its own before it retires, and
       the lowest fault code is reported.
     - one EMIT with a range violation and an SLVERR in ``make test-tile``; cases ``two_faults_one_op``, ``emit_quat_slverr`` (a zero quaternion and an SLVERR in one EMIT) and ``emit_range_decerr`` in ``make test-top-cases`` at 60 and 400 cycles of latency
   * - 16
     - 3x3 FP16 convolution, 128 to 128 channels, 32x32 outputs: a single
       single-port activation buffer must take about one write for every word
       read, so the array is active at most 50 percent of cycles (75 with
       three input rows kept).
     - high
     - Two buffer banks alternate between fill and read, the fill stage
       transposes pixel words and produces the shifted words, and weights and
       activations come on separate lanes.
     - ``make perf-mx-top`` (0.924 at full size with DMA streaming at 200 cycles of latency; 0.915 for the weight-ring program with a cold ring start in ``make perf-mx-ring-top``) and ``make perf-mx`` at unit level
   * - 17
     - A degree-3 Gaussian needs about 116 bytes of attributes and the
       Gaussian unit has one 64-byte lane, so it cannot pass 0.55 Gaussians
       per cycle at its own ports.
     - high
     - Four attribute lanes, one per tile-region bank, with rows interleaved
       across them.
     - ``make perf-ggu`` (2.001 Gaussians per cycle at degree 3 at the unit's own ports, through its four lanes and a scratchpad model, no output backpressure)
   * - 18
     - About 285 wide products per degree-3 Gaussian on 16 multipliers give
       an interval of 18 cycles, and one pipeline was estimated above its
       area budget.
     - medium
     - Each recurrence term once, position, Sigma and the sigmoid on one
       operator set, and a budget of 150,000 cells.
     - ``make synth-ggu-pipe`` gives 353,766 cells with the recurrence products shared, so the budget is not met (a known issue), and misses the clock by 381 ps at ideal clocks and by 203 ps on the layout estimate (a known issue); ``make perf-ggu`` for the interval of 16 cycles
   * - 19
     - A 22.5-degree z-rotation at band 3: errors carried from R and D2 give
       about 3.3 x 2^-f per D3 entry, so f = 34 reaches about 6 ulp for
       coefficients near 2^8.
     - medium
     - R, D2 and D3 at f + 3, f + 2 and f + 1 fraction bits with f = 36, and
       the bound stated as a function of the coefficient magnitude.
     - near-zero results at bands 1 to 3 with coefficients up to 2^8 in ``make test-ggu`` and ``make accuracy``, and the cases ``sh_near_zero*`` in ``make test-top-cases``
   * - 20
     - K = 32, C = 128, V = 2, D = 128, R = 8: hashing takes 128 cycles a
       pixel against a 64-slice hit search, so the sampler runs at about 0.5
       slices per cycle with the cache on.
     - low
     - The hash of the next operation overlaps the current search, and the
       specification states the rate outside K <= (D/R)(V-1)/0.9.
     - ``make perf-smp`` rows ``hashed`` (target point, 0.912 against 0.9) and ``hashed_v2`` (0.520 against the stated 0.5, held to 0.45)
   * - 21
     - Counting one degree-3 Gaussian, R = V x Q (27 products) and the
       normalisation of Q (9) are wide products too, so 23 wide multipliers
       give an interval of at least 18 cycles (1.78 Gaussians per cycle).
     - high
     - The count includes R, the normalisation and the Newton step, about
       400 wide products on about 26 wide multipliers, within 300,000 cells
       per pipeline.
     - ``make perf-ggu`` (2.001 Gaussians per cycle at the unit's ports, one
       Gaussian every 16 cycles per pipeline); ``make synth-ggu-pipe``
       (354,905 cells, so the budget is missed, with the split of the cells in
       the implementation notes)
   * - 22
     - Drain with an accumulator of 1 + 2^-11, a scale of 1 and a bias of
       2^-30: rounding the fused result to FP32 and then to FP16 gives 0x3C00
       (a tie), a drain that rounds straight to FP16 gives 0x3C01. An INT8
       7x7x256 layer reaches about 2^27, which FP32 does not hold exactly.
     - high
     - The drain is f32_to_f16(fma(x, scale, bias)), x the FP32 accumulator
       or i32_to_f32 of the INT32 one, each step rounding to nearest even.
     - ``make test-mx`` (drain runs with the tie of the example and with
       INT32 sums above 2^24); ``make test-model`` (the cases
       ``mx_drain_ties`` and ``mx_int8_drain_ties`` through the model); the
       same two cases at 60 and 400 cycles of latency in ``make
       test-top-cases``
   * - 23
     - Two products meeting in one add give two results: fma(a, a,
       round(b^2)) and fma(b, b, round(a^2)) differ for 22 percent of random
       normal pairs, so the squared distance, the homography row and the
       reductions are not fixed by the rule alone.
     - medium
     - The specification writes every fused expression out, with the product
       fused at each node and the order of chained terms, and the model
       follows it.
     - ``make test-model`` (the fused multiply-add against SoftFloat on
       200,000 random and 33 directed triples, and the fused lane sums);
       ``make test-common`` (the operator against SoftFloat on 1,002,571
       triples); the homography alone on 4,096 random operand sets in ``make
       test-smp``; 2,845 random distances in ``make test-tile``; the fused
       runs of ``make test-vec``; the top-level cases
       ``bilinear_projective_cost``, ``vec_fused_random``, ``sparse_l0`` and
       ``sparse_l1`` at 60 and 400 cycles of latency in ``make
       test-top-cases``
   * - 24
     - A T = 4 tile with four equal probe depths: a one-pass variance in the
       fused form is round(d^2) - d^2, about -1.3e-7, its root is NaN, the
       deviation test fails and the tile goes Full instead of L1.
     - medium
     - A variance formed as a mean of squares minus a squared mean is clamped
       at +0 before its root, reciprocal root or comparison. The tile
       statistics use squared deviations, which are never negative.
     - ``make test-tile`` (DECIDE on the reference statistics of equal probe
       depths, which takes L1, and of equal probe features, which takes L0);
       ``make test-model`` and the top-level case ``stats_equal_probes`` at 60
       and 400 cycles of latency in ``make test-top-cases``
