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
     - ``BW_FP32_ADD_LAT`` (4)
   * - ``bw_fp32_mul``
     - RNE(a × b)
     - ``BW_FP32_MUL_LAT`` (4)
   * - ``bw_fp32_fma``
     - RNE(a × b + c), one rounding
     - ``BW_FP32_FMA_LAT`` (4)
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
     - ``BW_INT32_TO_FP32_LAT`` (2)
   * - ``bw_fp32_cmp``
     - ``lt``, ``eq`` and ``unord`` as IEEE quiet comparisons
     - combinational
   * - ``bw_fp32_recip``
     - 1/a by the algorithm below
     - ``BW_FP32_RECIP_LAT`` (6)
   * - ``bw_fp32_rsqrt``
     - 1/sqrt(a) by the algorithm below
     - ``BW_FP32_RSQRT_LAT`` (8)
   * - ``bw_fp32_exp``
     - e\ :sup:`a` by the algorithm below
     - ``BW_FP32_EXP_LAT`` (9)

The product of two FP16 numbers is exact in FP32 (22 significand bits, and
exponents from 2\ :sup:`-48` to 2\ :sup:`32`), so ``bw_fp16_mac`` equals an FP32
addition of that exact product and c. A NumPy model gets the same bits from
``np.float32(a) * np.float32(b) + c`` in float32.

In the comparison, -0 and +0 are equal, and ``lt`` and ``eq`` are both low when
either operand is a NaN, which raises ``unord``.

Fused multiply-add
------------------

An FP32 product that goes straight into an add is fused with it. We write
``fma(a, b, c)`` for RNE(a × b + c), the IEEE fusedMultiplyAdd with one
rounding of the exact value, computed by ``bw_fp32_fma``. A multiply or an add
on its own rounds once as usual, and the FP16 products above are exact, so
fusing changes nothing for them. Every unit page writes its fused expressions
out, and these rules fix which product is fused where:

* The order of every chain of adds is the written one, and fusing never
  reorders it.
* A product is fused only into the add that consumes it directly.
* When one add takes two products, as in a × b + c × d, the first written
  product is rounded on its own and the second is fused, which gives
  ``fma(c, d, RNE(a × b))``.
* A running sum of products fuses each product into the running sum in the
  written order. A sum that starts with a product starts with that product
  rounded.
* A product whose result is also used elsewhere is rounded, and every user,
  the add included, takes the rounded value.
* A subtraction is an add of the negated operand, and the negation is exact,
  so ``a - b × c`` is ``fma(neg(b), c, a)``.

The special cases of ``fma`` follow IEEE 754 with the number formats above:

* A NaN operand gives the canonical NaN. So does an infinity times a zero,
  whatever c is, and an infinite product added to an infinite c of the other
  sign.
* An infinite product (one factor infinite, the other nonzero and not NaN)
  gives that infinity when c is finite or the same infinity. A finite
  product with an infinite c gives c.
* An exact result of zero is +0, unless the product and c are both zeros of
  negative sign. The sign of a zero product is the exclusive or of the
  factors' signs, so ``fma(-0, +x, -0)`` is -0 and ``fma(+x, -y, x × y)`` is
  +0 when x × y is exact.
* A nonzero exact result that rounds to zero keeps its sign, and one that
  rounds beyond the largest finite value is an infinity of its sign.
* The product is never rounded on its own. A product beyond the FP32 range
  whose sum with c is finite gives that finite sum, so
  ``fma(2^127, 3, -(2^128 - 2^104))`` is 2^127 + 2^104. A c too small to
  reach the kept bits still decides the rounding when the product lies
  exactly halfway between two FP32 values.

``fma(a, b, -0)`` equals ``RNE(a × b)`` for every operand, so a
multiply can share the operator.

A variance formed as a mean of squares minus a squared mean can come out
slightly below zero when every input is equal, because the mean of squares is
rounded and the fused squared mean is not. Such a variance is clamped at +0
(a value v with ``lt(v, +0)`` becomes +0) before its root, its reciprocal
root or a comparison. The
variances of LayerNorm and of the tile statistics are means of squared
deviations, which are never negative, so the clamp never acts on them and
they have no step for it. The one place where the chip forms a mean of
squares minus a squared mean is the covariance of a representative below,
which is added to the probe covariance and written out, so it is not
clamped.

Attention scale
---------------

The scores GEMM of the MAC array multiplies each FP32 score by
``sigma_d = RN32(1/sqrt(d))``, where d is the head dimension (a multiple of 32
from 32 to 512 in FP16, of 64 up to 1,024 in INT8). The constant is one
rounded FP32 value, and the drain applies it with a single FP32 multiply,
rounded on its own before the scale and bias of the MAC array section.
None of these d puts 1/sqrt(d) near a rounding tie, so
``np.float32(1 / np.sqrt(np.float64(d)))`` gives the same bits. The values
for the usual head dimensions are:

.. list-table::
   :header-rows: 1

   * - d
     - ``sigma_d``
   * - 32
     - 0x3E3504F3
   * - 64
     - 0x3E000000
   * - 96
     - 0x3DD105EC
   * - 128
     - 0x3DB504F3
   * - 256
     - 0x3D800000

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
the RNE operators and 1.0 is 0x3F800000. No product goes into an add in either
composition, so neither has a fused step. GELU uses the sigmoid approximation
x·σ(1.702x) rather than the error-function form.

Tile sparsification
-------------------

The L0 and L1 paths of the tile scheduler are compositions of the library
operators, and the order below is part of the specification. We write
``add``, ``mul``, ``fma``, ``exp`` and ``recip`` for the FP32 operators,
``neg(a)`` for a with its sign flipped and ``abs(a)`` for a with its sign
cleared.
``lt`` is the IEEE comparison, so a NaN never compares less. FP16 values are
widened exactly before use. Probes are numbered p = 0 to |P| - 1 in probe
order, and "in probe order" means a sum that starts with the term of probe 0
and adds the others one at a time.

Tile constants
^^^^^^^^^^^^^^

The statistics word read by DECIDE gives the feature variance V (lane 0),
the mean depth m_d (lane 1) and the depth deviation s_d (lane 2). The
registers give ``BETA_X``, ``BETA_F``, ``BETA_D`` and ``EPSILON``. Probe p has
the depth d_p that its conversion used and the record of its conversion,
with position P_p, covariance upper triangle Sigma_p and opacity o_p. Its SH
coefficients h_p are not taken from the record. The Gaussian conversion hands
them over in FP32 beside the record, as follows:

* a rotated coefficient (bands 1 to 3) is the exact sum that the record
  rounds to FP16, rounded to FP32 by rounding to odd (the significand is cut
  to 24 bits and its last bit is set when any bit cut off is one);
* a band 0 coefficient is the FP16 input widened exactly;
* a coefficient that is NaN in the record is the canonical FP32 NaN, and a
  coefficient that the degree masks is +0.

We mix these values and round once to FP16 at the end. Mixing the FP16 record
values kept their rounding error (up to 2^-12 for coefficients near 1), which
is far above 4 FP16 ulp of a result near zero when the mix cancels. Rounding
to odd at 24 bits makes the later rounding to FP16 equal to a direct rounding
of the exact sum, so a representative that absorbed nothing keeps its probe's
SH bit for bit.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
   * - spatial scale
     - k_x = recip(mul(BETA_X, BETA_X))
   * - feature scale
     - k_f = recip(mul(BETA_F, BETA_F))
   * - depth scale (L1)
     - g = recip(fma(BETA_D, s_d, EPSILON))
   * - probe offset (L1)
     - u_p = mul(abs(add(d_p, neg(m_d))), g)

On L0 there is no probe offset.

Soft assignment
^^^^^^^^^^^^^^^

For an absorbed pixel i at (x_i, y_i) with features f_i, and probe p at
(x_p, y_p) with features f_p:

#. n(i, p) = (x_i - x_p)^2 + (y_i - y_p)^2, an integer below 2^11 and exact
   in FP32.
#. D(i, p), the squared feature distance below.
#. e(i, p) = fma(D, k_f, mul(mul(V, n), k_x)).
#. z(i, p) = add(e(i, p), u_p) on L1, and e(i, p) on L0.
#. z_min is the running minimum of z over the probes in probe order. It
   starts at z(i, 0) and is replaced by z(i, p) when lt(z(i, p), z_min).
#. k(i, p) = exp(neg(add(z(i, p), neg(z_min)))).
#. K is the sum of k(i, p) in probe order, and c = recip(K).
#. r(i, p) = mul(k(i, p), c).

The kernel of the reference paper, with the depth reliability factor
omega_p = exp(-u_p) on L1, is exp(-z) normalised over the probes. We
subtract z_min first so that the nearest probe has k = 1 and K never
underflows to zero, which would give NaN weights on a textured tile.

The squared feature distance uses the scheduler's own lanes. Channel
32 s + l is lane l of slice s:

#. t_l = add(f_i, neg(f_p)) for the channel;
#. T_s is a tree of five levels that each halve the lanes. The first level
   squares two lanes and adds them, b_j = fma(t_2j+1, t_2j+1, mul(t_2j,
   t_2j)), and the four levels after it add, b_j = add(a_2j, a_2j+1);
#. D starts at T_0 and adds T_s for s = 1 to S - 1 in order.

The winner of pixel i starts at probe 0 and moves to probe p when
lt(r(i, winner), r(i, p)), so a tie stays with the lowest probe.

Position of an absorbed pixel
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The interpolated depth d_i starts at mul(r(i, 0), d_0) and takes
d_i = fma(r(i, p), d_p, d_i) for p = 1 to |P| - 1 in probe order. The
position X_i is the Gaussian conversion's position of pixel (x_i, y_i) at
depth d_i, with the same extended-format steps, the same single rounding and
the same NaN rule.

Moments and mixing matrix
^^^^^^^^^^^^^^^^^^^^^^^^^

Each probe holds a weight sum W_p, a first moment M_p (three values), a
second moment Q_p (upper triangle 00, 01, 02, 11, 12, 22) and the row p of
the mixing matrix N (N_pq for q >= p, and N_pq = N_qp). At batch 0 W_p is
1.0 and the others are +0. Every absorbed pixel, in queue order across the
batches, updates every probe:

#. delta_k = add(X_i,k, neg(P_p,k)) for k = 0, 1, 2;
#. W_p = add(W_p, r(i, p));
#. t_k = mul(r(i, p), delta_k), rounded because Q uses it as well;
#. M_p,k = add(M_p,k, t_k);
#. Q_p,jk = fma(t_j, delta_k, Q_p,jk) for the six entries;
#. N_pq = fma(r(i, p), r(i, q), N_pq) for every q >= p.

The 1.0 in W_p is the probe's own pixel, which sits at its own position and
belongs to no other probe.

Representatives
^^^^^^^^^^^^^^^

The representative of probe p is computed after the tile's last pixel:

#. c_p = recip(W_p) and m_k = mul(M_p,k, c_p), rounded because both the
   position and the covariance use it;
#. position k is add(P_p,k, m_k);
#. covariance jk is add(Sigma_p,jk, fma(neg(m_j), m_k, mul(Q_p,jk, c_p)))
   for the six entries, so the lower triangle is the mirror and the matrix
   stays exactly symmetric;
#. every attribute a (the opacity o and each of the 48 FP32 SH coefficients
   h) starts at A = a_p, takes A = fma(N_pq, a_q, A) for q in probe order,
   and ends as A = mul(A, c_p);
#. the opacity is 1.0 when lt(1.0, A), +0 when lt(A, +0) and A otherwise;
#. each SH coefficient is A rounded once to FP16.

This is the moment match of the probe Gaussian (weight 1) and the absorbed
pixels (weight r(i, p), each carrying the probe covariance), and the
attribute average is the r-weighted mean of the absorbed pixels' attributes
interpolated from the probes, collected through N.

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

Rotated SH coefficients
-----------------------

The Gaussian conversion rotates SH bands 1 to 3 with fixed-point Wigner-D
matrices built from R (Gaussian conversion, "Quaternion and rotation" and
"Spherical harmonics"). The widths are set by the worst-case error that each
stage carries into the next, not by one rounding per entry. We write h_k =
2^-(k+1) for half a step of Qk and measure every error against the exact
product of the FP32 view rotation, as given, and the normalised rotation of
the FP16 quaternion. The view rotation is not made orthogonal first. An FP32
rotation can be about 2^-24 from orthogonal, and against the nearest true
rotation the results near zero differ by far more than the bound below once
the coefficients pass about 2^8.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Error bound per entry
     - With f = 36, in units of 2^-f
   * - B
     - h_39 + 2^-43 (the Newton step and the truncations)
     - 0.07
   * - G
     - h_39
     - 0.06
   * - R = D^1
     - e_1 = sqrt(3) (e_B + e_G) + h_39
     - 0.29
   * - D^2
     - e_2 = 2.31 (2 e_1) + 6 h_39 + 3 2^-41 + h_38
     - 1.94
   * - D^3
     - e_3 = 3 (e_2 + e_1) + 8 h_39 + 3 2^-41 + h_37
     - 7.56

The factors come from the recurrence. Every entry of R and D^(l-1) is at most
1 in magnitude, and 2.31 (band 2) and 3 (band 3) are the largest sums over an
entry of |K| times the number of products behind it. A row of G and a column
of B have norms of 1, so each sum is bounded by sqrt(3). The constants K (6
and 8 products at most) and the truncation of U, V' and W' add the middle
terms.

A rotated coefficient of band l sums 2l + 1 products of D^l with FP16
coefficients of magnitude at most M, exactly, and rounds once. Its error is
therefore at most

  0.5 ulp + (2l + 1) e_l M

and the ulp is smallest (2^-24) for results below 2^-14. In FP16 ulp of such a
result the bound is 0.5 + 0.0129 M for band 3, 0.5 + 0.0024 M for band 2 and
0.5 + 0.0002 M for band 1. At M = 2^8 that is 3.81, 1.11 and 0.55 ulp, which
holds the 4 ulp target. Band 3 stays within 4 ulp up to M = 271, and at the
FP16 maximum (65,504) the bound is about 850 ulp for results near zero. A
result of magnitude 2^k (k >= -14) has an ulp of 2^(k-10), so the second term
shrinks by 2^(k+14). f = 35 gives 7.0 ulp for band 3 at M = 2^8, so f = 36 is
the smallest width that the bound supports.

The bound is a worst case with every error aligned. The Gaussian unit test
(``make test-ggu``) measures the error against float64, with directed results
near zero at each band.

Hardware notes
--------------

Each stage of a pipeline holds at most one 32-bit carry-propagate add or one
multiplier tree, to meet 384 MHz on ASAP7. In the table-based functions no
stage holds a product followed by an add, and a product wider than about 24
by 24 bits is formed as two halves whose sum takes the next stage.

The error terms E = 2\ :sup:`39` - m × T of the reciprocal and
E = 2\ :sup:`55` - x × Z of the root are kept only in bits that the constant
does not reach. Both functions therefore negate the significand in their
first stage and form the error as a plain product.

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
   * - ``bw_fp32_recip`` (6)
     - unpack, normalize, read T and negate m; the product giving R; Q beside
       T × R; T × 2\ :sup:`32` + T × R beside T × Q; their sum; rounding
   * - ``bw_fp32_rsqrt`` (8)
     - unpack, normalize, read T and Z and negate x; the two halves of the
       product with Z; their sum giving R; Q; the factor 2\ :sup:`35` + C;
       the product with T; leading zeros and shift; rounding
   * - ``bw_fp32_exp`` (9)
     - m × L; the shift to fixed point and the sign; table reads and G;
       T1 × T2 beside G × G; A and H; the two halves of A × H; their sum;
       leading zeros and shift; rounding

For every normalized m the refined reciprocal lies in
[2\ :sup:`29`, 2\ :sup:`30`), so its last stage needs no leading-zero count.
We checked this bound over all 2\ :sup:`23` values of m with the reference
model.

The basic operators are split as follows:

.. list-table::
   :header-rows: 1

   * - Module
     - Stages
   * - ``bw_fp32_add``
     - order by magnitude and exponent difference, alignment and add, leading
       zeros and left shift, rounding
   * - ``bw_fp32_mul``
     - 24 by 24 product beside the leading zeros of both operands, shift by
       those zeros (or straight to exponent 1 for a subnormal result), rounding
   * - ``bw_fp32_fma``
     - 24 by 24 product to carry-save form beside the exponent difference and
       the alignment of c; 3:2 merge with the aligned c and one
       carry-propagate add beside a leading-zero anticipation; normalizing
       shift; rounding
   * - ``bw_fp16_mac``
     - 11 by 11 product to carry-save form beside the exponent difference and
       the alignment of c; 3:2 merge with the aligned c and one
       carry-propagate add beside a leading-zero anticipation; normalizing
       shift and rounding
   * - ``bw_int32_to_fp32``
     - magnitude and leading zeros, shift and rounding

``bw_fp16_mac`` keeps three stages, so the four interleaved sums of a MAC-array
element still cover its loop. It follows ``bw_fp32_fma`` with a narrower
window. The product of the raw significands stays at bits 47 to 26 of a 74-bit
window and c is shifted right from bits 73 to 50, so the product is never
shifted. Two subnormal factors put the leading bit of the product as low as
bit 26, which leaves room for 24 bits and a guard bit under it. Bits of c
that fall below bit 1 are folded into a sticky bit at bit 0. The third stage
shifts by the anticipated count, corrects it by one bit either way and rounds.
A nonzero product lies in [2\ :sup:`-48`, 2\ :sup:`32`), so no nonzero result
is subnormal and the shift needs no limit. A zero product returns c, or a zero
with the sign of the sum.

The MAC-array elements use the same datapath (``bw_fp16_mac_core``) with
``DEFER_ROUND`` set, which leaves the rounding increment of stage 3 to the
next operation. The result leaves truncated, with the increment as one more
bit (``y_up``), and comes back round the loop as c with that bit (``c_up``).
Stage 1 adds the pending increment to the significand of c ahead of its
alignment. A carry out of the significand moves c into the next binade, so
the exponent difference drops by one, and from the largest finite value it
gives infinity. A subnormal c that reaches 2\ :sup:`-126` keeps its exponent,
because the datapath already counts a subnormal exponent as 1. The trailing
zeros of the incremented c, which set the sticky bit of the alignment, are the
trailing ones of c. Each value round the loop is therefore exactly the FP32
sum rounded at that step, and the drain makes the last increment on the
31 magnitude bits, where a carry moves into the exponent and from the largest
finite value to infinity. An INT8 sum never has an increment. The unit test
checks the deferred datapath against ``bw_fp16_mac`` on every vector, with c
given on about half of them as its predecessor and a pending increment.

Synthesized alone (``synth_run`` on ``common.f``, slow corner, RVT cells,
2,604 ps), the worst register-to-register slack is +282 ps for
``bw_fp16_mac`` with the synthesis aim (``make synth-fp-mac``), +201 ps for ``bw_fp32_add``, +843 ps for ``bw_fp32_mul``,
+842 ps for ``bw_int32_to_fp32`` and -91 ps for ``bw_fp32_recip`` (the T × Q
product and its add). The first stage of each operator starts at its ports
there, so the 24 by 24 product is timed only inside the units. Inside the
large units the same stages show less slack, see the implementation notes.
