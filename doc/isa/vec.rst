NORM, ACTIVATION and REDUCE
~~~~~~~~~~~~~~~~~~~~~~~~~~~

NORM (``OPC`` 0x03), ACTIVATION (``OPC`` 0x04) and REDUCE (``OPC`` 0x05) run
on the vector unit, which has 32 FP32 lanes and a fixed-order reduction tree.
Every class reads ``RA`` (and ``RB`` where a table below says so) and writes
``W``. None of them uses a parameter slot. Words hold 32 FP16 values, or 16
FP32 values, as in the layouts of the CONV and GEMM section. FP16 inputs are
widened to FP32 exactly, all arithmetic is FP32, and FP16 outputs are rounded
to nearest even.

We write ``r32(e)`` for one IEEE round to nearest even of ``e`` to FP32, so
every FP32 product, sum and difference below is rounded once, and
``fma(a, b, c) = r32(a b + c)`` for a product fused into the add that takes
it, with one rounding. ``exp``,
``recip`` and ``rsqrt`` are the FP32 functions of the arithmetic
specification, bit for bit. Every NaN result is the canonical quiet NaN
(0x7FC00000 in FP32, 0x7E00 in FP16).

Reduction order
^^^^^^^^^^^^^^^

Sums over a run of values use one order, ``R_L``, where ``L`` is the number
of values per word (32 for FP16 data, 16 for FP32 data). Entry ``e`` of the
run is lane ``e mod L`` of word ``floor(e / L)``.

#. Lane accumulation. Lane ``l`` starts with its first entry and adds its
   later entries one at a time in increasing ``e``: ``a_l = r32(a_l + v_e)``.
   A lane with no entry is empty.
#. Tree. ``log2 L`` levels, each of which halves the lanes with
   ``b_i = r32(a_2i + a_2i+1)``. An empty lane acts as the identity, so
   empty plus ``x`` is ``x``. An empty result is +0.

In NumPy this is a strided ``float32`` accumulation over words followed by
``a = a[0::2] + a[1::2]`` repeated, as long as the run fills whole words.

A sum of products ``R_L(a, b)`` has the same order with each entry the
product ``a_e b_e`` fused into its lane. Lane ``l`` starts with
``r32(a_e b_e)`` of its first entry and takes ``a_l = fma(a_e, b_e, a_l)``
for its later entries in increasing ``e``. The tree adds the rounded lane
values as above, so a lane with a single entry contributes its rounded
product.

``inv(n)`` is the FP32 value nearest to ``1 / n`` (ties to even), taken from
a table for ``n`` from 1 to 256. A mean is ``r32(sum inv(n))``, a product and
not a division.

``max`` orders -0 below +0 and gives NaN if either input is NaN.

NORM
^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 102
     - ``MODE``
     - 0 LayerNorm, 1 folded BatchNorm
   * - 105:103
     - ``CW``
     - channel words per pixel minus one (``C = 32 (CW + 1)``)
   * - 117:106
     - ``PIX``
     - pixels minus one, 1 to 4,096
   * - 127:118
     - reserved
     - must be zero

``RA`` holds the input and ``W`` the output, both FP16 pixels of ``CW + 1``
slice words each. ``RB`` holds the FP32 parameters: ``gamma`` (or the folded
scale) of channel ``c`` in lane ``c mod 16`` of word ``RB_BASE + floor(c /
16)``, and ``beta`` (or the bias) in the same lane of word ``RB_BASE +
2 (CW + 1) + floor(c / 16)``.

LayerNorm, for each pixel with channels ``x_c``:

#. ``mu = r32(R_32(x) inv(C))``, rounded because every channel uses it
#. ``d_c = r32(x_c - mu)``
#. ``Q = R_32(d, d)``, the sum of the squared deviations
#. ``r = rsqrt(fma(Q, inv(C), EPSILON))``, with ``EPSILON`` from the job
   registers, so the variance ``Q inv(C)`` is fused into its sum with
   ``EPSILON`` and never rounded on its own
#. ``y_c = fma(r32(d_c r), gamma_c, beta_c)``

``Q`` is a sum of squares and never negative, so the variance needs no clamp
at +0 before its root.

Folded BatchNorm: ``y_c = fma(x_c, scale_c, bias_c)``.

ACTIVATION
^^^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 104:102
     - ``FUNC``
     - 0 ReLU, 1 GELU, 2 sigmoid, 3 softmax, 4 to 7 reserved
   * - 105
     - ``F32``
     - ReLU, GELU and sigmoid data are FP32 instead of FP16
   * - 106
     - ``NEG``
     - softmax of ``-s`` instead of ``s``
   * - 110:107
     - ``CW``
     - words per pixel minus one, 1 to 16 words
   * - 122:111
     - ``PIX``
     - pixels minus one, 1 to 4,096
   * - 127:123
     - reserved
     - must be zero

``RA`` holds the input and ``W`` the output, in the same layout. ReLU, GELU
and sigmoid work on every value of the ``PIX (CW + 1)`` words independently:

* ReLU: a negative value or -0 becomes +0, a NaN becomes the canonical NaN,
  and anything else passes unchanged.
* GELU, in the sigmoid form of the arithmetic specification:
  ``y = r32(x sigmoid(r32(G x)))`` with ``G`` = 0x3FD9DB23 (1.702).
* Sigmoid: ``sigmoid(x) = recip(r32(1 + exp(-x)))``.

No product in these functions or in softmax goes into an add, so none of
them has a fused step.

Negation is exact. Softmax data are always FP32, and ``F32`` is ignored.

Softmax works on each pixel's ``D = 16 (CW + 1)`` scores ``s_k``, with score
``k`` in lane ``k mod 16`` of the pixel's word ``floor(k / 16)``. This is the
cost volume layout written by the sampler. A score of -inf (after the
negation when ``NEG`` is set) is an out-of-window entry. Its ``e_k`` is +0,
so its probability is exactly +0 whenever ``S`` is finite.

#. ``m`` is the ``max`` over the in-window scores.
#. ``e_k = exp(r32(s_k - m))`` in window, +0 out of window.
#. ``S = R_16(e)`` over all ``D`` entries.
#. ``p_k = r32(e_k recip(S))``.

When no score is in window, every ``p_k`` is +0. Any other case, NaN and
infinite scores included, follows the steps as written.

REDUCE
^^^^^^

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 104:102
     - ``FUNC``
     - 0 sum, 1 max, 2 mean, 3 depth expectation, 4 tile statistics, 5 to
       7 reserved
   * - 105
     - ``AXIS``
     - functions 0 to 2: 0 over the channels of each pixel, 1 over the
       pixels for each channel
   * - 109:106
     - ``CW``
     - words per pixel minus one: FP16 channel words (1 to 8) for functions
       0 to 2 and 4, FP32 probability words (1 to 16) for function 3
   * - 121:110
     - ``PIX``
     - functions 0 to 2: pixels minus one (at most 256 for a mean over
       pixels)
   * - 127:122
     - reserved
     - must be zero

Functions 3 and 4 take ``NPIX`` (1 to 64) as their pixel count. Only function
3 may set ``SEQF``.

Sum, max and mean read FP16 pixels of ``CW + 1`` words from ``RA`` and write
FP32 results, 16 per word, from ``W_BASE`` on:

* Over channels, result ``i`` belongs to pixel ``i``: ``R_32`` of the pixel's
  ``C`` values, their ``max``, or the mean ``r32(R_32(x) inv(C))``.
* Over pixels, result ``c`` belongs to channel ``c``: the pixels are added in
  increasing order, starting from pixel 0 (``a = r32(a + x_pc)``), and the
  mean is ``r32(a inv(PIX + 1))``.

A word that is only partly filled with results is written with byte strobes,
so its other lanes keep their contents.

Depth expectation
^^^^^^^^^^^^^^^^^

Function 3 reads, for each pixel ``i`` of the batch, the ``D = 16 (CW + 1)``
probabilities written by softmax at ``RA_BASE + i (CW + 1)`` and computes

* ``d_k = recip(fma(k, INVD_STEP, INVD_BASE))``, with ``k`` converted
  exactly to FP32 and both constants from the job registers;
* ``depth_i = R_16(p, d)``, the products ``p_k d_k`` for ``k`` from 0 to
  ``D - 1`` fused into their lanes.

``depth_i`` (FP32) goes to lane ``i mod 16`` of word ``W_BASE + floor(i /
16)``. With ``SEQF`` set, the unit also sends ``(op_seq + i, depth_i)`` to
the depth cache for ``i`` from 0 to ``NPIX - 1`` in that order. A skipped
REDUCE with ``SEQF`` writes nothing and sends ``NPIX`` null commits with the
same sequence numbers. The operation retires after its last commit has been
accepted. A commit that has been offered stays valid until the depth cache
accepts it, also during abort, and the unit reports idle only after that.

Tile statistics
^^^^^^^^^^^^^^^

Function 4 reads the ``NP = NPIX`` probe feature pixels (FP16, ``CW + 1``
words each) from ``RA`` and the ``NP`` probe depths (FP32, depth ``p`` in
lane ``p mod 16`` of word ``RB_BASE + floor(p / 16)``) from ``RB``. It writes
one word to ``W_BASE``:

.. list-table::
   :header-rows: 1

   * - Lane
     - Value
   * - 0
     - feature variance
   * - 1
     - depth mean
   * - 2
     - depth standard deviation
   * - 3 to 15
     - +0

Feature variance is the mean over probes and channels of the squared
deviation from the per-channel probe mean. For each slice word ``s`` in
increasing order, and each lane ``l`` (channel ``32s + l``):

#. ``a_l`` adds ``x_psl`` over the probes in increasing ``p``, starting from
   probe 0, and ``mean_l = r32(a_l inv(NP))``.
#. For each probe in increasing ``p``, ``dev = r32(x_psl - mean_l)`` and
   ``T_l = fma(dev, dev, T_l)``, where the very first term (``s = 0``,
   ``p = 0``) starts ``T_l`` as ``r32(dev dev)``.

Then ``var = r32(r32(tree(T) inv(NP)) inv(C))``, where ``tree`` is the tree
step of ``R_32``.

The depth statistics follow the same pattern over the ``NP`` depths:
``mean = r32(R_16(d) inv(NP))``, ``e_p = r32(d_p - mean)``,
``V = r32(R_16(e, e) inv(NP))`` with the squares fused into their lanes, and
the standard deviation is ``r32(V rsqrt(V))``, or +0 when ``V`` is zero.

Both variances are sums of squared deviations, so they are never negative and
need no clamp at +0 before the comparisons of DECIDE or the root. When every
probe has the same features, or the same depth, each deviation is zero or a
few FP32 ulp of the mean, so the statistic is +0 or tiny and never NaN.

Range checks
^^^^^^^^^^^^

Every read is checked against its range and every write against ``W``, as on
the MAC array: a read outside its range returns a zero word, a write outside
``W`` is dropped, and both set the range-violation fault. A skipped operation
makes no access and retires clean, apart from the null commits above.

Illegal encodings
^^^^^^^^^^^^^^^^^

The vector unit checks these fields and retires the operation with the
illegal-instruction fault and no access:

* any class: a nonzero reserved field, or ``SEQF`` on anything but REDUCE
  function 3;
* ACTIVATION: ``FUNC`` 4 to 7;
* REDUCE: ``FUNC`` 5 to 7, ``NPIX`` of 0 for functions 3 and 4, ``CW`` above 7
  for functions other than 3, or a mean over more than 256 pixels.

Timing
^^^^^^

The unit is a pipeline that accepts one beat a cycle. A beat is one
scratchpad word of FP16 data, two words of FP32 data, or one value the unit
holds (a sum, a scalar of a pixel), and it carries the configuration of its
step through a fixed chain of stages: fused multiply-add, exponential, add,
reciprocal or root, multiply, fused multiply-add. A stage that the step does
not use passes the value on with the same latency, so beats leave the chain
in the order they entered it. At the end of the chain a beat is written or
kept as a scalar of its pixel. A beat that adds into an accumulator does so
in the last fused multiply-add, which takes the accumulator as its addend
(-0 for the first entry of a lane), with the kept factor for a sum of
products and 1 for a plain sum. A completed sum goes
through a pipelined five-level tree in the order of the reduction above.

A beat that uses no stage and adds into no accumulator (ReLU, the parameter
loads, and the per-pixel results of the sums, maxima and the depth
expectation) leaves by a short path one cycle after it enters, beside the
chain. No operation has result beats on both paths, so results keep their
order. A step with no first multiply or add runs x 1 + (-0) on the first
fused multiply-add, which returns x, so the exponential reads that stage
alone. The sigmoid's negation is the sign of that 1 (and GELU's the sign of
G), which is exact.

Softmax and the depth expectation work on pixel pairs. A beat carries word
``s`` of pixel ``2i`` in lanes 0 to 15 and word ``s`` of pixel ``2i + 1`` in
lanes 16 to 31, and the tree stops one level early, so each pixel keeps its
own ``R_16`` order. The other functions put one pixel in a beat.

Every function is a short list of steps for a group of pixels:

.. list-table::
   :header-rows: 1

   * - Function
     - Steps for each group
   * - LayerNorm
     - sum, mean, squared deviations, ``rsqrt``, output
   * - softmax
     - maximum, exponentials and their sum, reciprocal, output
   * - depth expectation
     - products and their sum, result and commit
   * - sum, max and mean over channels
     - sum or maximum, result
   * - elementwise functions and BatchNorm
     - one step over every word

BatchNorm and LayerNorm first load their parameters into the unit. The
reductions over pixels and the tile statistics run as one sequence of
steps over the whole operation.

A group is four accumulator slots, that is four pixels, or four pairs for
softmax and the expectation. Within a step the group issues word by word,
slot after slot. A beat may enter an accumulator only seven cycles after the
previous beat of the same accumulator, when that sum has been written back,
so a group alone issues four beats in seven cycles and another group fills
the rest.

Eight contexts each run one group at a time, and group ``k`` of an
operation runs on context ``k mod 8``. A step that needs a result of an
earlier step of its group (the maximum before the exponentials, the mean
before the deviations) waits until the beats of that group have left the
pipeline. The oldest group issues first, so the younger groups fill the
cycles in which it waits. Results and commits of different groups are written in pixel order.

The unit has three scratchpad lanes: ``spma`` reads the first pixel of a
beat, ``spmb`` the second pixel of a pair, and ``spmw`` writes results. Each
lane carries one word a cycle. A beat waits until both of its reads have
been accepted. The two words of a pair are ``CW + 1`` words apart, so at
``CW + 1`` of 8 or 16 they fall in different feature banks. Results wait in
a queue of 64 entries of one or two words, and commits in a queue of 32
entries of one or two commits. A beat that writes or commits issues only
when its entry is reserved, so neither queue refuses a push. A per-pixel
result beat waits for room in the result queue even when it does not
complete a word.

We count throughput in 32-lane vector passes over 64 pixels, from the
retirement of the previous operation. ``make perf-vec`` measures it on the
unit's own ports with a scratchpad model that never stalls:

.. list-table::
   :header-rows: 1

   * - Operations
     - Vectors
     - Cycles
     - Vectors per cycle
   * - softmax and expectation, ``D`` = 128
     - 1,024
     - 1,382
     - 0.741
   * - softmax and expectation, ``D`` = 256
     - 2,048
     - 2,523
     - 0.812
   * - LayerNorm, 256 channels
     - 1,536
     - 1,916
     - 0.802

The target is 0.8 for each, and softmax with expectation at ``D`` = 128
misses it. At ``D`` = 128 the 64 pixels make eight groups, one per context,
so no younger group is left to fill the waits of the last ones. A wait for a
sum takes at least 69 cycles (read, chain with its accumulating
multiply-add, and tree) and a wait for a scalar step at least 44. Softmax
needs 800 beats and 512 result words, and its output step writes two words
a beat on the one write lane. The first output step can start only after
about 290 cycles of one group's dependent steps, so the write lane finishes
well after the last read, and softmax alone takes 1,004 cycles. The
expectation cannot start before softmax retires, because it reads the
probabilities softmax writes.

Results do not depend on the timing.
