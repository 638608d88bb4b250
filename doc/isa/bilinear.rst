BILINEAR
~~~~~~~~

BILINEAR (``OPC`` 0x06) runs on the sampler. For every pixel of a batch and
every depth hypothesis it projects the pixel into each source view through a
plane homography and samples that view's feature map bilinearly. In sample
mode the interpolated features are written out. In cost mode they are
multiplied with the pixel's own reference features and summed over channels,
slices and views into a matching score per hypothesis, and the operation
writes the score volume that the softmax and the depth expectation read.

The sampled maps stay in system memory in the sampling layout and are read
through the tap cache, a region of the scratchpad that the instruction
declares. With ``SEQF`` set the batch also goes through the depth cache: each
pixel's reference slices are hashed, and on a hit the search is narrowed to a
window of ``D / R`` hypotheses.

Views 1 to ``VIEWS - 1`` are sampled. View 0 is the reference view, whose
features come from the scratchpad. We write ``NV = VIEWS - 1``, ``S = C / 32``
and ``D`` for the job's hypothesis count.

Fields
^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 102
     - ``MODE``
     - 0 sample, 1 cost
   * - instr 103
     - ``LIST``
     - 1 takes the pixels from a coordinate list in ``RA``, 0 from a rectangle
   * - instr 111:104
     - ``X0``
     - rectangle left column
   * - instr 119:112
     - ``Y0``
     - rectangle top row
   * - instr 125:120
     - ``RW``
     - rectangle width minus one
   * - instr 127:126
     - reserved
     - must be zero
   * - ext 39:0
     - ``MAP_BASE``
     - address of view 0's map, a multiple of 512
   * - ext 71:40
     - length
     - bytes of system memory that the maps occupy (the declared range)
   * - ext 95:72
     - ``VSTR``
     - view stride in 512-byte units, ``VIEW_STRIDE = 512 VSTR``
   * - ext 103:96
     - ``K0``
     - sample mode: first hypothesis
   * - ext 111:104
     - ``KN``
     - sample mode: hypotheses minus one
   * - ext 127:112
     - reserved
     - must be zero

``NPIX`` is the number of pixels in the batch (1 to 64). ``RA`` holds the
coordinate list and the reference features, ``RB`` is the tap-cache region
and ``W`` receives the results.

Pixels
^^^^^^

With ``LIST`` clear, pixel ``p`` of the batch is ``(X0 + p mod (RW + 1),
Y0 + floor(p / (RW + 1)))`` and ``CW = 0``. With ``LIST`` set, ``RA`` starts
with the two coordinate words that PATH.GATHER writes (``CW = 2``). Pixel
``p`` is the 16-bit field at bits ``16 (p mod 32)`` upward of word
``RA_BASE + floor(p / 32)``, with x in its low byte and y in its high byte.

The reference features of pixel ``p``, slice ``s``, are the slice word at
``RA_BASE + CW + S p + s``. They are read in cost mode and whenever ``SEQF``
is set, and are not read otherwise.

Projection
^^^^^^^^^^

Every operation below is one FP32 operation with round to nearest even, in
the order written. ``fma(a, b, c)`` is the fused ``round(a b + c)`` with one
rounding, and ``recip`` is the reciprocal of the arithmetic specification.
``M`` (row major, ``M[i][j]``) and ``b`` are the ``HOMO_M`` and ``HOMO_B``
registers of view ``v``. ``X`` and ``Y`` are the pixel's integer
coordinates converted to FP32 (exactly).

For hypothesis ``k`` (an integer, converted exactly):

* ``inv = fma(k, INVD_STEP, INVD_BASE)``
* ``e_i = round(fma(M[i][1], Y, round(M[i][0] X)) + M[i][2])`` for ``i = 0,
  1, 2``: the first product rounded, the second fused into their sum, then
  the sum with ``M[i][2]``
* ``q_i = fma(inv, b_i, e_i)``
* ``r = recip(q_2)``, ``u = round(q_0 r)``, ``w = round(q_1 r)``

A row therefore takes a multiply, a fused multiply-add, an add and a second
fused multiply-add, in that order.

The sample position is ``(u, w)`` in pixels of view ``v``, with pixel
``(i, j)`` of the map at integer position ``(i, j)``. A program that wants
pixel-centre sampling folds the half-pixel offsets into ``M`` and ``b``.

Bilinear sample
^^^^^^^^^^^^^^^

``x0 = floor(u)`` and ``y0 = floor(w)`` are exact integers, and the
fractions are ``fu = u - x0`` and ``fw = w - y0`` as FP32 subtractions (one
rounding, so ``fu`` can round up to 1.0 for a tiny negative ``u``). Then

* ``gu = 1 - fu``, ``gw = 1 - fw``
* ``h00 = gu gw``, ``h10 = fu gw``, ``h01 = gu fw``, ``h11 = fu fw``, each an
  FP32 product (RNE) then rounded to FP16 (RNE), so two roundings

Neighbour ``(x0 + dx, y0 + dy)`` for ``dx, dy`` in {0, 1} supplies the FP16
channel value ``f`` with the same two-digit suffix (``f10`` is ``(x0 + 1,
y0)``). It is zero when the neighbour lies outside the map (``x0 + dx``
outside ``[0, W)`` or ``y0 + dy`` outside ``[0, H)``), and all four are zero
when ``q_2 > 0`` is false (a point behind the camera, or NaN) or ``u`` or
``w`` is NaN. Each channel sums its two rows separately and then adds them:

* ``r0 = fma32(h10, f10, fma32(h00, f00, +0))``
* ``r1 = fma32(h11, f11, fma32(h01, f01, +0))``
* the sample is ``r0 + r1`` (one FP32 addition), rounded to FP16 (RNE)

where ``fma32(h, f, c)`` is the exact FP16 product ``h f`` added to the FP32
``c`` with one rounding. The product of two FP16 values is exact in FP32, so
this equals ``fma`` on the widened operands. A zero neighbour is still added, so a ``-0``
product becomes ``+0``. A point whose four neighbours are all zero (an invalid
point, or no neighbour inside the map, including an infinite or NaN ``u`` or
``w`` and a finite one of any magnitude) samples as +0 in every channel, so
in cost mode such a view adds nothing to the score but the exact products of
``+0`` below.

Hypothesis set
^^^^^^^^^^^^^^

In cost mode pixel ``p`` searches every hypothesis ``0 <= k < D`` unless
``SEQF`` is set and its depth-cache lookup hits. On a hit it searches the
``D / R`` hypotheses from the window start ``ws``, so ``ws <= k < ws + D /
R``. Sample mode always samples hypotheses ``K0`` to ``K0 + KN``. It still
makes its lookups when ``SEQF`` is set, to keep the sequence numbers, and
ignores the windows.

Cost
^^^^

For pixel ``p``, hypothesis ``k``, view ``v`` and slice ``s``, the partial
score is the dot product of the reference slice ``ref`` and the sampled
slice ``smp`` (both FP16):

* ``t_c = ref_c smp_c``, exact in FP32, for ``c = 0`` to 31
* five levels of pairwise FP32 sums, where each level adds elements
  ``2i`` and ``2i + 1`` of the level below, so the first level is
  ``t_0 + t_1``, ``t_2 + t_3`` and so on, down to one value ``P(p, k, v, s)``

The score starts at ``+0`` and adds ``P`` for ``v`` from 1 to ``NV`` and,
within each view, ``s`` from 0 to ``S - 1``, one rounded FP32 addition each.
A hypothesis outside the pixel's set scores ``-inf`` (0xFF800000), which the
softmax turns into a weight of exactly zero.

Results
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Mode
     - Word written
     - Content
   * - cost
     - ``W_BASE + (D / 16) p + floor(k / 16)``
     - FP32 score of hypothesis ``k`` at byte ``4 (k mod 16)``
   * - sample
     - ``W_BASE + S ((KN + 1)(NV p + v - 1) + j) + s``
     - FP16 sample slice ``s`` of view ``v`` at hypothesis ``K0 + j``

Cost mode writes ``NPIX D / 16`` words and sample mode ``NPIX NV (KN + 1)
S`` words, every one of them whole.

Tap cache
^^^^^^^^^

The cache holds 512-byte lines of the sampling layout, one 32-channel slice
of a 4 by 2 block of quarter pixels each. A miss reads its line from system
memory in one 16-beat burst. Lines of quarter map ``g`` are placed in
scratchpad bank group ``g``, so the four neighbours of a tap are read in one
cycle. Line slot ``i`` of group ``g`` is the eight words from ``RB_BASE + 32 i
+ 8 g``. A hit returns exactly what a fill would return, so the cache changes
timing only.

The bank groups are those of the feature region, so a tap is read in one cycle
only where its lines lie below word 0x1000. In the weight and tile regions the
bank follows the word within the line, the four neighbours of a tap often
share a bank, and their reads go one after another. A program keeps ``RB`` in
the feature region to sample at full rate.

Every line is invalidated at job start, when an operation declares a
different cache region (``RB_BASE``, ``RB_LEN``) or a different map range
(``MAP_BASE``, length, ``VSTR``), and when the write notice of an issued
operation overlaps the cache region in the scratchpad or the cached maps in
system memory. The contents of the cache region are unspecified after a
BILINEAR, and a program reads nothing from it.

Operations run in issue order. Taps are generated hypothesis by hypothesis,
within a hypothesis view by view, then slice by slice, and within a slice
across the batch in pixel order, skipping pixels whose hypothesis set
excludes ``k``. Consecutive taps are then neighbours in the source map and
consecutive hypotheses move them by about a pixel, so most taps hit. Up to
1,024 slice taps (128 taps of 8 slices) wait for their lines in order, and
results leave in tap order.

The first operation after the cache is invalidated takes its hypotheses in
ascending order, and each later operation takes them in the opposite order
to the one before. A batch next to the previous one then starts on the lines
that the previous one read last. Every score is summed over views and slices
in the order given above whatever the direction, so the direction changes
timing only.

Faults
^^^^^^

A reference read outside ``RA``, a result word outside ``W`` or a line
outside the declared system-memory range is suppressed and reported as a
range violation. A suppressed line reads as zero. An AXI error on a fill sets
the matching fault bit, and the data of that line is used as received.

The following are illegal instructions, in addition to the common rules:

* ``XUSE`` clear, a slot length of zero, or ``MAP_BASE`` not a multiple of
  512;
* reserved bits nonzero, or ``NPIX`` zero;
* ``RB_LEN`` not one of 64, 128, 256, 512, 1024, 2048 or 4096, or
  ``RB_BASE`` not a multiple of 32;
* ``RB`` overlapping ``RA`` or ``W``;
* in sample mode, ``K0 + KN >= D``.

A skipped BILINEAR (its predicate false) writes nothing. With ``SEQF`` it
still takes ``NPIX`` sequence numbers, as null lookups.

Throughput
^^^^^^^^^^

The sampler interpolates one 32-channel slice per cycle when its lines hit.
The fill stream reads one line per 16 cycles of a 32-byte AXI channel. A
batch of 8 by 8 pixels whose taps move by about one pixel per hypothesis
needs about 40 percent of that bandwidth, and one whose taps move by 1.6
pixels about 70 percent.

The next operation is checked, its pixels and reference slices are loaded and
its lookups are made while the previous operation runs. Its taps follow the
previous operation's into the pipeline as soon as the last of those has been
generated, when both operations have the same mode, cache region and map
range and no write notice has reached the cache in between. Otherwise it
starts once the previous one has drained. Results are written and operations
retire in issue order either way. Reference slices alternate between two
banks, so an operation loads only after the one two places before it has
retired.

With ``SEQF`` set the hash takes ``K S`` cycles per pixel (see the depth
cache) and a pixel that hits searches ``(D / R) NV S`` slices, so over a stream of hitting batches the hash is hidden when ``K <=
(D / R) NV / 0.9``. Outside that condition the sampler runs at about ``(D /
R) NV / K`` slices per cycle. The first batch after the sampler was idle
waits for its own hash, ``NPIX K S`` cycles.

A tap that reads the same word as the tap before it takes that word without a
second read, and result writes wait in a small buffer per bank group, so a
sample-mode write holds up only its own group.

We measure the rate at the unit (``make perf-smp``) with a fill responder of
200 cycles latency that returns one line every 16 cycles, no scratchpad
backpressure, and a cache region of 4,096 words. The batch is 8 by 8 pixels
of a 64 by 64 map with 4 views (3 sampled) and 128 channels, and the plane
sweep moves each tap by 1.3 to 1.9 pixels per hypothesis.

* The full sweeps are one cost operation over 128 hypotheses, timed from
  issue to retire. Their sweep starts at the pixel and moves off the map early
  in the sweep, so most of their taps read nothing.
* The hashed rows are four cost operations with ``SEQF``, issued back to back
  with ``K = 32``, ``R = 8`` and every lookup hitting. Windows start at
  hypotheses 44 to 49, and the sweep is centred on them so that every tap
  lands on the map.
* The sample row is sixteen sample operations of two hypotheses each on one
  batch, centred on the map in the same way.

Rows of several operations are timed from the first retire to the last, and
their slices are counted over the same span. Fills count every operation.

.. list-table::
   :header-rows: 1

   * - Row
     - Slices
     - Cycles
     - Fills
     - Slices per cycle
   * - full sweep along rows
     - 98,304
     - 102,460
     - 520
     - 0.959
   * - full sweep down columns
     - 98,304
     - 102,592
     - 832
     - 0.958
   * - hashed, 4 views
     - 36,864
     - 40,442
     - 2,577
     - 0.912
   * - hashed, 2 views
     - 12,288
     - 23,629
     - 484
     - 0.520
   * - sample, 16 operations
     - 23,012
     - 23,429
     - 1,112
     - 0.982

The 2-view row is held to 0.9 of its stated rate of 0.5. The 4-view hashed
row is bound by the fill stream. Each batch touches about 800 lines while the
4,096-word region holds 512, and over the four batches 1,620 lines are
distinct, so every batch has to bring back lines that the one before it had
loaded. Two measures keep the refills low enough:

* Consecutive operations sweep their hypotheses in opposite directions, so a
  batch starts on the lines that the previous batch read last.
* Each bank group keeps its 128 lines in sixteen sets of eight ways with
  exact LRU, and spreads neighbouring lines and the slices of one position
  over all sets. A lookup stalls only when every way of its set is pinned by
  a queued tap or still filling.

With two ways and every operation ascending, the row filled 2,832 lines and
ran at 0.776. The alternating direction alone cut the fills to 2,576 and gave
0.831, and the eight ways, at about the same fill count, give 0.912. The
stream is busy in about two thirds of the measured cycles, and the rest of
the shortfall from 1.0 comes where a batch starts on a new footprint faster
than 16 cycles a line can fill it. The margin is small. Hashed cases drawn
with the other seeds from 1 to 10 (``gen_smp.py --kind hashed``, otherwise as
above) run at 0.858 to 0.907, and only seeds 6 and 9 reach 0.9 (0.901 and
0.907). Seed 3 runs at 0.877 and is also one of the cases of ``make test-smp``.

When the testbench returns fills without the 16-cycle gap (``tb_smp`` with
``+fill_gap=0``), the 4-view hashed row runs at 0.953 and the sample row at
0.986, and cutting the latency to 20 cycles as well changes neither.
