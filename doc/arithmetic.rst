Arithmetic
==========

Every floating-point result of the block comes from a small set of operators
in the common library. The basic operators are IEEE 754 binary16 and binary32
with round to nearest, ties to even. Reciprocal, reciprocal square root and
exponential are not correctly rounded. They are computed by the fixed integer
algorithms below, and the reference model must reproduce them bit for bit.
Sigmoid and GELU are compositions of those operators.

Number formats
--------------

We use binary16 (FP16) and binary32 (FP32) with these rules everywhere:

* Rounding is round to nearest, ties to even (RNE). There is no other mode.
* Subnormal inputs are used at their value and subnormal results are
  delivered. Nothing is flushed to zero.
* Every NaN result is the canonical quiet NaN, 0x7FC00000 in FP32 and 0x7E00
  in FP16. Input NaN payloads and signalling NaNs are not propagated, and a
  signalling NaN input is treated like any other NaN.
* A result too large for the format after rounding is an infinity of the
  right sign. A finite result that rounds to zero keeps its sign.
* A sum of exactly zero is +0, unless both addends are -0.
* No exception flags are kept.

Basic operators
---------------

.. list-table::
   :header-rows: 1

   * - Module
     - Result
     - Latency (cycles)
   * - ``bw_fp32_add``
     - RNE(a + b)
     - ``BW_FP32_ADD_LAT`` (2)
   * - ``bw_fp32_mul``
     - RNE(a × b)
     - ``BW_FP32_MUL_LAT`` (2)
   * - ``bw_fp32_madd``
     - RNE(RNE(a × b) + c), two roundings
     - ``BW_FP32_MADD_LAT`` (4)
   * - ``bw_fp16_mac``
     - RNE\ :sub:`32`\ (a × b + c) with FP16 a and b and FP32 c
     - ``BW_FP16_MAC_LAT`` (3)
   * - ``bw_fp16_to_fp32``
     - exact widening
     - combinational
   * - ``bw_fp32_to_fp16``
     - RNE narrowing
     - combinational
   * - ``bw_int32_to_fp32``
     - RNE of a signed 32-bit integer
     - combinational
   * - ``bw_fp32_cmp``
     - ``lt``, ``eq`` and ``unord`` as IEEE quiet comparisons
     - combinational
   * - ``bw_fp32_recip``
     - 1/a by the algorithm below
     - ``BW_FP32_RECIP_LAT`` (6)
   * - ``bw_fp32_rsqrt``
     - 1/sqrt(a) by the algorithm below
     - ``BW_FP32_RSQRT_LAT`` (6)
   * - ``bw_fp32_exp``
     - e\ :sup:`a` by the algorithm below
     - ``BW_FP32_EXP_LAT`` (6)

The product of two FP16 numbers is exact in FP32 (22 significand bits, and
exponents from 2\ :sup:`-48` to 2\ :sup:`32`), so ``bw_fp16_mac`` equals an FP32
addition of that exact product and c. A NumPy model gets the same bits from
``np.float32(a) * np.float32(b) + c`` in float32. There is no fused FP32
multiply-add anywhere in the block. FP32 multiply-add is always a rounded
product followed by a rounded sum.

In the comparison, -0 and +0 are equal, and ``lt`` and ``eq`` are both low when
either operand is a NaN, which raises ``unord``.

Rounding an exact value
-----------------------

The table-based functions end with an exact intermediate of the form
S × 2\ :sup:`K`, where S is a non-negative integer below 2\ :sup:`53` and K an
integer. The result is that value rounded to FP32 by the rules above, with the
sign given by the function. It is subnormal when it falls below
2\ :sup:`-126`, and infinite when it rounds to 2\ :sup:`128` or more. In the
model, ``np.float32(math.ldexp(S, K))`` does this in one rounding, because the
double is exact.

In the algorithms below every quantity is an integer, ``>>`` is an arithmetic
shift right (floor division by a power of two, also for negative numbers) and
no other rounding happens.

Operand normalization
---------------------

A finite nonzero FP32 operand with biased exponent B and fraction F is written
as m × 2\ :sup:`e` with a 24-bit integer m, 2\ :sup:`23` <= m < 2\ :sup:`24`:

* normal (B from 1 to 254): m = 2\ :sup:`23` + F and e = B - 127;
* subnormal (B = 0): F is shifted left by s = 24 - bitlength(F), so
  m = F × 2\ :sup:`s` and e = -126 - s.

In both cases the operand equals (m / 2\ :sup:`23`) × 2\ :sup:`e`, and m's
fraction bits are m[22:0].

Reciprocal
----------

The reciprocal starts from a 256-entry table and refines it with a
second-order series in the table error. With x = m / 2\ :sup:`23`, the series
is 1/x = y0 (1 + ε + ε² + ...), where ε = 1 - x·y0.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - table index
     - k = m[22:15] (0 to 255)
   * - table entry
     - T = round(2\ :sup:`25` / (513 + 2k)), 16 bits, so y0 = T / 2\ :sup:`16`
   * - product
     - P = m × T (40 bits)
   * - error
     - E = 2\ :sup:`39` - P (signed, \|E\| < 2\ :sup:`31`)
   * - reduced error
     - R = E >> 7 (scale 2\ :sup:`-32`)
   * - square
     - Q = ((R >> 8)²) >> 16 (scale 2\ :sup:`-32`)
   * - refined value
     - Y = (T × (2\ :sup:`32` + R + Q)) >> 18 (scale 2\ :sup:`-30`)
   * - result
     - sign of a, value Y × 2\ :sup:`-e-30`, rounded as above

The table entry is the reciprocal of the centre of the interval
[1 + k/256, 1 + (k+1)/256) rounded to 16 fraction bits. The quotient is never
half an integer, so the rounding has no ties. T ranges from 32,800 to 65,408.

Reciprocal square root
----------------------

The exponent is first made even: with o = e mod 2 (0 or 1), x = m × 2\ :sup:`o`
and the exponent e - o is even. Then v = x / 2\ :sup:`23` lies in [1, 4). The
table holds y0 and its exact square, and the refinement is the series
1/sqrt(v) = y0 (1 + ε/2 + 3ε²/8 + ...), where ε = 1 - v·y0².

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - table index
     - j = 128·o + m[22:16] (0 to 255)
   * - table entry
     - T = round(2\ :sup:`20` / sqrt(N)) with N = (257 + 2·(j mod 128)) × (1 + o),
       16 bits, so y0 = T / 2\ :sup:`16`
   * - square
     - Z = T² (32 bits, exact)
   * - product
     - P = x × Z (57 bits)
   * - error
     - E = 2\ :sup:`55` - P (signed, \|E\| < 2\ :sup:`48`)
   * - reduced error
     - R = E >> 23 (scale 2\ :sup:`-32`)
   * - square
     - Q = ((R >> 8)²) >> 16 (scale 2\ :sup:`-32`)
   * - series
     - C = 4R + 3Q (scale 2\ :sup:`-35`)
   * - refined value
     - Y = (T × (2\ :sup:`35` + C)) >> 21 (scale 2\ :sup:`-30`)
   * - result
     - positive, value Y × 2\ :sup:`-(e-o)/2-30`, rounded as above

The table entry is 1/sqrt of the interval centre, (1 + (2·(j mod 128) + 1)/256)
× (1 + o), rounded to 16 fraction bits. No entry is near a tie, and a float64
evaluation of the formula gives the same table. The result is never subnormal
and never overflows.

Exponential
-----------

The exponential is computed as 2\ :sup:`t` with t = a·log2(e). The product t
is formed in fixed point with 32 fraction bits and split into an integer n and
a fraction r. Then 2\ :sup:`r` comes from two 64-entry tables and a
second-order series for the last 20 bits.

The constants are L = round(log2(e) × 2\ :sup:`33`) = 0x2E2A8ECA5 and
C = round(ln(2) × 2\ :sup:`32`) = 0xB17217F8.

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - operand
     - sign s, biased exponent B (1 to 133 here), m = 2\ :sup:`23` + F
   * - magnitude of t
     - U = (m × L) >> (151 - B), so \|t\| = U / 2\ :sup:`32` truncated
   * - signed t
     - t = -U if s else U (40 bits and sign)
   * - split
     - n = t >> 32, r = t - n × 2\ :sup:`32` (0 <= r < 2\ :sup:`32`)
   * - fields
     - j1 = r[31:26], j2 = r[25:20], f = r[19:0]
   * - coarse tables
     - T1[j] = round(2\ :sup:`30` × 2\ :sup:`j/64`), T2[j] = round(2\ :sup:`30` ×
       (2\ :sup:`j/4096` - 1)), j from 0 to 63
   * - table product
     - A = (T1[j1] × (2\ :sup:`30` + T2[j2])) >> 30 (scale 2\ :sup:`-30`)
   * - fine argument
     - G = (f × C) >> 32 (scale 2\ :sup:`-32`, G < 2\ :sup:`20`)
   * - series
     - H = 2\ :sup:`32` + G + ((G × G) >> 33) (scale 2\ :sup:`-32`)
   * - refined value
     - Y = (A × H) >> 32 (scale 2\ :sup:`-30`)
   * - result
     - positive, value Y × 2\ :sup:`n-30`, rounded as above

Note that t is truncated toward zero before the sign is applied, so for a
negative operand n is at most -1 whenever U is not zero. The tables are
evaluated exactly (a float64 evaluation of the formulas gives the same
entries). T1[0] = 2\ :sup:`30` and T2[0] = 0, so e\ :sup:`a` is exactly 1.0
whenever U = 0. Large and small results are not special cases. Overflow to
infinity and underflow to subnormals or zero come from the final rounding.

Sigmoid and GELU
----------------

Sigmoid and GELU are not library modules. A unit that needs them chains the
operators above, and the chain is part of the specification:

.. list-table::
   :header-rows: 1

   * - Function
     - Exact composition
   * - sigmoid(x)
     - recip(add(1.0, exp(-x)))
   * - GELU(x)
     - mul(x, sigmoid(mul(G, x))) with G = 0x3FD9DB23 (1.702 in FP32)

Here -x flips the sign bit (also of a NaN, which is harmless), add and mul are
the RNE operators and 1.0 is 0x3F800000. GELU uses the sigmoid approximation
x·σ(1.702x) rather than the error-function form.

Special cases
-------------

The basic operators follow IEEE 754 for infinities, zeros and invalid
operations, with the canonical NaN. The table-based functions give:

.. list-table::
   :header-rows: 1

   * - Operand
     - recip
     - rsqrt
     - exp
   * - NaN
     - NaN
     - NaN
     - NaN
   * - +inf
     - +0
     - +0
     - +inf
   * - -inf
     - -0
     - NaN
     - +0
   * - +0
     - +inf
     - +inf
     - 1.0
   * - -0
     - -inf
     - -inf
     - 1.0
   * - negative, finite, nonzero
     - -(1/\|a\|) by the algorithm
     - NaN
     - by the algorithm
   * - subnormal
     - by the algorithm (normalized first), +inf or -inf when 1/\|a\| rounds
       past the FP32 maximum
     - by the algorithm (normalized first)
     - 1.0
   * - \|a\| >= 128
     - by the algorithm, subnormal or zero results for \|a\| > 2\ :sup:`126`
     - by the algorithm
     - +inf for a >= 128, +0 for a <= -128

For the compositions these cases give sigmoid(+inf) = 1.0, sigmoid(-inf) = +0
and sigmoid(x) = +0 for x below about -88.72, where exp(-x) overflows. The true
value there is subnormal, and we accept the zero. GELU(x) is -0 for x below
about -52.1 and NaN for x = -inf, because the composition multiplies -inf by
+0. GELU(+inf) = +inf.

Accuracy
--------

The bounds below hold for every finite operand whose exact result is finite,
except where the special cases above give zero. The unit tests check them
against float64 on random and directed operands:

.. list-table::
   :header-rows: 1

   * - Function
     - Bound
   * - recip, rsqrt, exp
     - below 1 ulp of the exact result (faithful rounding)
   * - sigmoid
     - 4 ulp
   * - GELU
     - (6 + 2\|1.702x\|) ulp, because the rounding of 1.702x is amplified by
       the exponential

For subnormal results the ulp is 2\ :sup:`-149`. The largest errors found are
0.64 ulp for recip and 0.82 ulp for rsqrt, both over every significand, and
0.58 ulp for exp over 16 million random operands.

Hardware notes
--------------

Each stage of a pipeline holds at most one 32-bit carry-propagate add or one
multiplier tree, to meet 384 MHz on ASAP7. The table-based functions have the
same six-stage shape:

#. unpack, normalize a subnormal operand and read the table (exp: the product
   m × L);
#. the first product (exp: the shift to fixed point and the sign);
#. the error term E and its reduction (exp: table reads and G);
#. the square Q (exp: A and H side by side);
#. the refinement multiply, with the additions folded into its adder tree;
#. normalization, the subnormal shift and the rounding increment.

The adder aligns and adds in its first stage and normalizes and rounds in its
second. The multiplier forms the 48-bit product in its first stage and
normalizes and rounds in its second. ``bw_fp16_mac`` forms the exact product
in its first stage and feeds the two adder stages. Each operator alone meets
the 2,604 ps clock in synthesis at the slow corner with the RVT cells.
