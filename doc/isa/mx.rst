CONV and GEMM
~~~~~~~~~~~~~

CONV (``OPC`` 0x01) and GEMM (``OPC`` 0x02) run on the MAC array. Both read
activations from ``RA``, weights from ``RB`` and write FP16 outputs to ``W``.
A convolution is a GEMM whose activation rows are gathered from an input map
(implicit im2col), so the two classes share the accumulation rules and the
drain.

Tensor layouts
^^^^^^^^^^^^^^

We keep every tensor as 64-byte scratchpad words. A word holds either 32 FP16
values (value ``i`` at bytes ``2i`` and ``2i+1``), 64 INT8 values (value
``i`` at byte ``i``) or 16 FP32 values (value ``i`` at bytes ``4i`` to
``4i+3``), always little endian.

* A feature map pixel is ``CW`` consecutive words, word ``s`` holding channels
  ``32s`` to ``32s+31`` (FP16) or ``64s`` to ``64s+63`` (INT8). This is the
  slice word of the layouts section.
* A weight word holds 32 output channels. In FP16 mode, lane ``j`` is the
  weight of output channel ``32g+j`` for one input channel. In INT8 mode,
  lane ``j`` (16 bits) holds two weights of output channel ``32g+j``: the
  even input channel in the low byte and the odd one in the high byte. We
  call the unit that a weight word covers on the input side a *pair index*
  ``c``: one input channel in FP16 mode, two in INT8 mode. A word of
  activations covers 32 pair indices in both modes.
* Scale and bias, when ``SB`` is set, are FP32 and sit in the last ``4 OW``
  words of the ``RB`` range, where ``OW`` is the number of output words per
  pixel. The scale of output channel ``n`` is lane ``n mod 16`` of word
  ``RB_BASE + RB_LEN - 4 OW + floor(n / 16)``, and its bias is the same lane
  of word ``RB_BASE + RB_LEN - 2 OW + floor(n / 16)``.
* Outputs are FP16 slice words, ``OW`` words per output pixel.

CONV fields
^^^^^^^^^^^

CONV always uses its parameter slot (``XUSE`` must be 1). The slot's
system-memory fields are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 102
     - ``INT8``
     - INT8 operands with INT32 accumulation, else FP16 with FP32
   * - instr 103
     - ``DECONV``
     - transposed convolution at stride 2
   * - instr 106:104
     - ``KSIZE``
     - kernel side, 1 to 7 (2 to 4 with ``DECONV``)
   * - instr 107
     - ``STRIDE2``
     - stride 2 when set, else stride 1 (must be set with ``DECONV``)
   * - instr 109:108
     - ``PAD``
     - zero padding on every side, 0 to 3 pixels
   * - instr 112:110
     - ``CINW``
     - input words per pixel minus one
   * - instr 115:113
     - ``COUTW``
     - output words per pixel minus one
   * - instr 116
     - ``SB``
     - apply per-channel scale and bias at drain
   * - instr 117
     - ``RELU``
     - apply ReLU at drain
   * - instr 121:118
     - ``RING``
     - input row ring: 0 none, ``n`` from 1 to 9 gives ``2^(n-1)`` rows
   * - instr 125:122
     - ``WRING``
     - weight ring: 0 none, ``n`` from 1 to 8 gives ``2^(n+3)`` words
   * - instr 126
     - ``WSYNC``
     - weight ring with load handshake (see below)
   * - instr 127
     - ``WCOLD``
     - the handshake ring starts empty (see below)
   * - ext 79:72
     - ``INW``
     - input map width minus one
   * - ext 87:80
     - ``INH``
     - input map height minus one
   * - ext 95:88
     - ``OX0``
     - output tile origin, x
   * - ext 103:96
     - ``OY0``
     - output tile origin, y
   * - ext 111:104
     - ``OTW``
     - output tile width minus one
   * - ext 119:112
     - ``OTH``
     - output tile height minus one
   * - ext 121:120
     - ``WFIRST``
     - ring quarter that holds the first weight word
   * - ext 127:122
     - reserved
     - must be zero

We write ``K = KSIZE``, ``S`` for the stride, ``P = PAD``, ``IW = INW + 1``,
``IH = INH + 1``, ``CW = CINW + 1``, ``OW = COUTW + 1``, ``TW = OTW + 1`` and
``TH = OTH + 1``. The input has ``32 CW`` channels in FP16 mode and ``64 CW``
in INT8 mode, and the output has ``32 OW`` channels.

Input row ``y`` of the map (``0 <= y < IH``) is held in ring slot
``y mod 2^(RING-1)``, or in slot ``y`` when ``RING`` is 0. Word ``s`` of
input pixel ``(x, y)`` is at

  ``RA_BASE + (slot(y) IW + x) CW + s``

so the program can stream rows through a ring of ``2^(RING-1)`` rows while
earlier output rows are computed. The ``RA`` range must hold the whole ring.

Output pixel ``(u, v)`` of the tile (``0 <= u < TW``, ``0 <= v < TH``) is map
pixel ``(X, Y) = (OX0 + u, OY0 + v)``. In a convolution, tap ``(ky, kx)``
reads input pixel

  ``x = S X + kx - P``, ``y = S Y + ky - P``

and a tap with ``x`` or ``y`` outside the map is padding. Padding is not read
and takes part in the accumulation with activations equal to +0. Output word
``g`` of the pixel goes to ``W_BASE + (v TW + u) OW + g``.

Without a weight ring, the weight word for tap ``t = ky K + kx``, input word
``s``, pair index ``c`` (0 to 31) and output word ``g`` is at

  ``RB_BASE + ((t CW + s) 32 + c) OW + g``

With a weight ring of ``R = 2^(WRING+3)`` words the weights are stored in the
order in which the array finishes with them, output word outermost, starting
at quarter ``WFIRST`` of the ring:

  ``L = ((g K^2 + t) CW + s) 32 + c``, at ``RB_BASE + ((L + WFIRST R / 4) mod R)``

The scale and bias words stay in the last ``4 OW`` words of ``RB``, so ``RB``
must be at least ``R + 4 OW`` words long when ``SB`` is set and ``R`` words
otherwise. Without ``WSYNC`` the weight ring changes the address rule only, and
the scoreboard sees the whole ``RB`` range as read by the CONV.

Weight ring handshake
^^^^^^^^^^^^^^^^^^^^^

With ``WSYNC`` set, the weights of one CONV can be longer than the ring. The
program streams them into the ring with DMA loads that also have ``WSYNC`` set
(ring loads), and these run while the CONV reads the ring. We split the ring
into four quarters of ``Q = R / 4`` words, which we call ring slots, and the
weight stream into chunks of ``Q`` words. Chunk ``n`` of the stream is held in
slot ``n mod 4``.

Chunks are counted from the first ring CONV after START or a FENCE, across
every ring CONV up to the next FENCE. A ring CONV that follows ring CONVs with
``N`` chunks in all reads chunks ``N`` onward, so its ``WFIRST`` is ``N mod 4``,
and it reads ``ceil(OW K^2 CW 32 / Q)`` chunks. Its word ``L`` is word
``L mod Q`` of chunk ``N + floor(L / Q)``.

* Chunks 0 to 3 are loaded by ordinary DMA loads before the first ring CONV.
  The scoreboard orders them, because the CONV reads the whole ``RB`` range.
* Ring load ``j`` (counted from 0 after the same START or FENCE) writes chunk
  ``j + 4`` into slot ``j mod 4``. Its ``W`` range must lie inside that slot
  (``RB_BASE + (j mod 4) Q`` to ``RB_BASE + (j mod 4 + 1) Q``). A ring load
  issues only when the slot has been released by the CONV that read the
  chunk before it (chunk ``j``). It is not held back by the CONV's read of
  ``RB`` otherwise.
* The CONV reads a chunk only after the ring load that writes it has
  completed. It releases a chunk once it has read the last weight word of the
  last output word that uses it, so every pixel block of that output word has
  read it. The release is sent once the scratchpad has accepted that read,
  so a load into the slot can never overtake it.

A segment can also start cold. When the first ring CONV of a segment has
``WCOLD`` set, no chunk is taken to be in the ring when it issues, and ring
load ``j`` writes chunk ``j`` into slot ``j mod 4``. The first four ring loads
find their slots free, so the CONV starts once chunk 0 has landed instead of
after four chunk loads. The other rules above hold with chunk ``j`` in place
of chunk ``j + 4``. ``WCOLD`` is legal on the first ring CONV of a segment
only.

The ring must hold the weights of one output word with a quarter to spare:
``K^2 CW 32 <= 3 Q``. Then at most four chunks are in use at once, and the
loads for the next output word run while the current one is read. The ring
should lie in the weight region of the scratchpad, because ring loads into
the banks that the activation reads use take cycles from the array. The
command processor checks the rules that tie ring loads to ring CONVs at
decode (see the command processor section). Results are those of the same
CONV with its whole weight stream resident, and do not depend on when the
loads complete.

Deconvolution
^^^^^^^^^^^^^

With ``DECONV`` set the CONV is a transposed convolution at stride 2: input
pixel ``(x, y)`` spreads over output pixels ``(2x + kx - P, 2y + ky - P)``.
We walk it from the output side, so no zero-inserted copy of the input is
ever written. For output pixel ``(X, Y)`` the terms are the taps
``t = ky K + kx`` in increasing order for which both ``X + P - kx`` and
``Y + P - ky`` are even. Such a tap reads input pixel

  ``x = (X + P - kx) / 2``, ``y = (Y + P - ky) / 2``

which is padding (activations +0, no read) when it lies outside the map. Taps
of the other parity are not terms at all. Words, ring slots, weight addresses
and the drain are those of a convolution. The output map is ``2 IW`` by
``2 IH`` pixels, and the tile must lie inside it.

The array takes one output row of one parity class ``(X mod 2, Y mod 2)`` at
a time, so that every pass runs the same taps and the row's pixels lie two
apart in ``W``. For ``K = 2`` a class has one tap, for ``K = 3`` one, two or
four, and for ``K = 4`` four. A row holds at most ``ceil(TW / 2)`` pixels, so
a deconvolution fills fewer rows of the array than a convolution of the same
tile and runs at a lower utilization.

GEMM fields
^^^^^^^^^^^

GEMM computes ``C = A B`` with ``A`` of ``M x K``, ``B`` of ``K x N`` and
``C`` of ``M x N``. Modes 0 to 2 use no parameter slot. Mode 3 is attention
and must have ``XUSE`` set.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - instr 103:102
     - ``MODE``
     - 0 plain, 1 A transposed, 2 B transposed, 3 attention
   * - instr 104
     - ``INT8``
     - INT8 operands with INT32 accumulation
   * - instr 105
     - ``SB``
     - apply per-channel scale and bias at drain
   * - instr 106
     - ``RELU``
     - apply ReLU at drain
   * - instr 110:107
     - ``KW``
     - K in words minus one: ``K = 32 (KW + 1)``, or ``64 (KW + 1)`` in INT8
   * - instr 114:111
     - ``NW``
     - N in words minus one: ``N = 32 (NW + 1)``
   * - instr 126:115
     - ``MM``
     - M minus one, 1 to 4,096 rows
   * - instr 127
     - reserved
     - must be zero

With ``KWD = KW + 1``, ``NWD = NW + 1`` and ``MWD = ceil(M / 32)`` the
elements are found as follows. Lane numbers are in 16-bit lanes. In INT8 mode
the pair index of ``k`` is ``p = floor(k / 2)``, and an INT8 lane holds the
element of even ``k`` in its low byte and that of odd ``k`` in its high byte.

.. list-table::
   :header-rows: 1

   * - Operand
     - Mode
     - Element
     - Word
     - Lane
   * - ``A`` (``RA``)
     - plain
     - ``(m, k)``
     - ``RA_BASE + m KWD + floor(k / 32)`` (INT8 ``k / 64``)
     - ``k mod 32`` (INT8 byte ``k mod 64``)
   * - ``A`` (``RA``)
     - A transposed
     - ``(m, k)``
     - ``RA_BASE + pair(k) MWD + floor(m / 32)``
     - ``m mod 32``
   * - ``B`` (``RB``)
     - plain, A transposed
     - ``(k, n)``
     - ``RB_BASE + pair(k) NWD + floor(n / 32)``
     - ``n mod 32``
   * - ``B`` (``RB``)
     - B transposed
     - ``(k, n)``
     - ``RB_BASE + n KWD + floor(k / 32)`` (INT8 ``k / 64``)
     - ``k mod 32`` (INT8 byte ``k mod 64``)
   * - ``C`` (``W``)
     - all
     - ``(m, n)``
     - ``W_BASE + m NWD + floor(n / 32)``
     - ``n mod 32``

In FP16 mode ``pair(k) = k``, and in INT8 mode ``pair(k) = floor(k / 2)``.
Scale and bias follow the rule of the layouts above with ``OW = NWD``. A plain
GEMM is exactly a CONV with ``K = 1``, stride 1, no padding, no ring and a
one-row map of ``M`` pixels.

Attention
^^^^^^^^^

An attention layer runs as a scores GEMM, an ACTIVATION softmax on the vector
unit, and a context GEMM. Each GEMM covers 1 to 8 heads in one operation. Head
``h`` is an ordinary GEMM whose ``RA``, ``RB`` and ``W`` bases are moved by
``h`` times the head strides, and every access is checked against the whole
range of the operation. The attention fields are in the parameter slot:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - ext 0
     - ``CTX``
     - 0 scores, 1 context
   * - ext 3:1
     - ``HEADS``
     - number of heads minus one
   * - ext 9:4
     - ``TAIL``
     - elements in the last word of the sequence dimension, 0 for a full word
   * - ext 22:10
     - ``ASTR``
     - words from one head to the next in ``RA``
   * - ext 35:23
     - ``BSTR``
     - words from one head to the next in ``RB``
   * - ext 48:36
     - ``WSTR``
     - words from one head to the next in ``W``
   * - ext 127:49
     - reserved
     - must be zero

Scores (``CTX`` 0) compute ``S = Q K^T`` per head with ``A = Q`` of
``M x d`` in the plain layout and ``B = K^T`` in the B-transposed layout, so
key ``n`` is word row ``n`` of ``RB``. The head dimension ``d`` is the ``K`` of
the GEMM (``32 KWD``, or ``64 KWD`` in INT8). The sequence dimension is ``N``,
of ``32 (NWD - 1) + TAIL`` keys (``32 NWD`` when ``TAIL`` is 0). Lanes of the
last output word at or beyond the sequence length are not written. Every
score is multiplied by ``1 / sqrt(d)`` in the drain, as given under
arithmetic below.

Context (``CTX`` 1) computes ``O = P V`` per head with both operands in the
plain layout. The sequence dimension is ``K``, of ``32 (KWD - 1) + TAIL``
elements (``64 (KWD - 1) + TAIL`` in INT8). Terms at or beyond the sequence
length are not part of the sum, whatever the memory holds there. ``N`` is the
head dimension.

A ``TAIL`` of 32 or more in FP16 mode is illegal.

Arithmetic
^^^^^^^^^^

In FP16 mode every output ``(p, n)`` is accumulated in FP32 from +0, one
product at a time in a fixed order:

  ``acc = +0``, then ``acc = round32(acc + a b)`` for each term

where ``a b`` is the exact product of two FP16 values (it always fits FP32)
and ``round32`` is one IEEE round to nearest even. The terms come in this
order:

* CONV: taps ``t = ky K + kx`` in increasing order (``ky`` outer), and within
  a tap input channels in increasing order. Padding taps are included with
  ``a = +0``. In a deconvolution the taps are those listed above.
* GEMM: ``k`` in increasing order, up to the sequence length in a context
  GEMM.

A NumPy float32 model reproduces this with one ``float32`` add per term over
whole arrays of outputs. In INT8 mode, in every mode and transpose, the
products are summed in a 32-bit two's complement accumulator that wraps, so
the order does not matter.

The drain turns the accumulator of output channel ``n`` into the FP16
output. Every step rounds to nearest even:

#. ``v`` is the FP32 accumulator, or in INT8 mode ``i32_to_f32`` of the
   INT32 accumulator, rounded once to FP32. An INT32 sum above 2^24 in
   magnitude is rounded here, before the scale.
#. In a scores GEMM, ``v = round32(v sigma_d)``, where ``sigma_d`` is the
   FP32 constant of the arithmetic section "Attention scale". This product
   is rounded on its own.
#. When ``SB`` is set, ``v = fma(v, scale_n, bias_n)``, the fused
   ``round32(v scale_n + bias_n)`` with one rounding.
#. When ``RELU`` is set, a negative ``v`` or -0 becomes +0. A NaN stays NaN.
#. ``v`` is rounded to FP16 (overflow gives infinity), and every NaN is
   written as 0x7E00.

With ``SB`` and no ``RELU`` the output is therefore
``f32_to_f16(fma(v, scale_n, bias_n))``, two roundings in sequence and not one
rounding of the exact value to FP16. For example an accumulator of
1 + 2^-11 with a scale of 1.0 and a bias of 2^-30 gives 1 + 2^-11 in FP32,
which lies halfway between two FP16 values and rounds to 0x3C00, whereas a
direct rounding of the exact sum to FP16 would give 0x3C01.

Range checks
^^^^^^^^^^^^

Every activation, weight and scale or bias read is checked against its range
and the scratchpad size, and every output write against ``W``. A read outside
its range is not made and returns a zero word, and a write outside ``W`` is
dropped. Either sets the range-violation fault of the operation, which still
runs to its end. A skipped operation makes no access and retires clean.

Illegal encodings
^^^^^^^^^^^^^^^^^

The MAC array checks these fields and retires the operation with the
illegal-instruction fault and no access:

* CONV: ``KSIZE`` 0, ``RING`` above 9, ``WRING`` above 8, ``XUSE`` clear, or
  a nonzero reserved field (ext 127:122);
* CONV: ``WFIRST`` nonzero with ``WRING`` 0;
* CONV with ``WSYNC``: ``WRING`` below 4, ``DECONV`` set, or
  ``K^2 CW 32 > 3 Q``;
* CONV: ``WCOLD`` set without ``WSYNC``;
* CONV with ``DECONV``: ``STRIDE2`` clear, or ``KSIZE`` other than 2, 3 or 4;
* GEMM: bit 127 set;
* attention GEMM: ``XUSE`` clear, a nonzero reserved slot field, or a
  ``TAIL`` of 32 or more in FP16 mode.

Array and timing
^^^^^^^^^^^^^^^^

The array has ``DIM x DIM`` processing elements (32 in the shipped build, 8
in the layout build). Row ``i`` of the array holds output pixels and column
``j`` holds an output channel. Because the FP32 add takes more than one cycle,
every element interleaves four accumulations, so one pass of the array covers
``4 DIM`` consecutive output pixels (in tile raster order for CONV, in row
order for GEMM) and ``DIM`` output channels of one output word. A *group* is
the 128 array cycles that take one input word of one tap through the array
(32 pair indices times four slots). A pass takes ``K^2 CW`` groups for a CONV
and ``KWD`` for a GEMM. Passes loop over output channel groups outermost,
then over pixel blocks. When ``DIM`` is less than 32, an output word is
written in ``32 / DIM`` parts with byte strobes. The heads of an attention
GEMM and the rows of a deconvolution run one after another, each as its own
sequence of passes.

Both operand buffers are RAMs with two banks that alternate by group, so one
bank is read by the array while the other is filled:

* The activation buffer holds, at each address, one pair index of ``DIM``
  pixels, and all rows read the same address in a cycle. Scratchpad words are
  pixel-major, so the fill turns ``DIM`` pixel words into 32 buffer words
  through a transpose of skewed banks. A-transposed words need no transpose.
* The weight buffer holds one pair index of ``DIM`` output channels at each
  address and is read once every four cycles. B-transposed words go through
  the same transpose.

Activations are read on the ``spma`` lane. Weights, scale and bias are read,
and outputs written, on the ``spmb`` lane. The lanes must sustain these rates
for the array to stay busy:

.. list-table::
   :header-rows: 1

   * - Lane
     - Traffic
     - Words per group (128 array cycles)
   * - ``spma``
     - activation words (CONV, plain GEMM)
     - ``4 DIM``
   * - ``spma``
     - activation words (A transposed)
     - 128, each word read ``32 / DIM`` times when ``DIM`` is below 32
   * - ``spmb``
     - weight words (CONV, plain and A-transposed GEMM)
     - 32
   * - ``spmb``
     - weight words (B transposed)
     - ``DIM``
   * - ``spmb``
     - scale and bias reads, output writes
     - 4 and ``4 DIM`` per pass

At ``DIM`` 32 the activation lane must therefore deliver one word in every
array cycle, and the weight lane a little over one in four, output writes
included, on a 3x3 layer with ``CW`` of 4.

Timing does not change any result. The order of the writes to ``W`` is free.
