Gaussian conversion
~~~~~~~~~~~~~~~~~~~

The Gaussian unit turns one pixel's depth and raw attribute row into a
renderable Gaussian: a world position, the upper triangle of its covariance,
an opacity and rotated spherical-harmonic (SH) coefficients. It follows
"SCARF: A Scene-Adaptive Accelerator for Generalizable 3D Gaussian Splatting
Encoders" (sections "Stage 4: Gaussian Conversion" and "Gaussian Generation
Unit"). Every result below is defined bit for bit. Fixed-point steps are exact
except where a rounding is named.

Inputs and record
^^^^^^^^^^^^^^^^^

A work item carries the pixel (x, y), its FP32 depth d, the scratchpad word of
its raw row and its pixel-table slot. The raw row is two words of FP16 values,
value k of a word at bytes 2k and 2k + 1:

.. list-table::
   :header-rows: 1

   * - Word
     - Values
     - Contents
   * - 0
     - 0 to 3
     - quaternion w, x, y, z
   * - 0
     - 4 to 6
     - scale s_x, s_y, s_z
   * - 0
     - 7
     - opacity logit
   * - 0
     - 8 to 31
     - SH coefficients 0 to 23
   * - 1
     - 0 to 23
     - SH coefficients 24 to 47
   * - 1
     - 24 to 31
     - ignored

SH coefficient j is colour j mod 3 (red, green, blue) of basis function
k = j / 3, and basis function k belongs to band l with k = l^2 + l + m,
m = -l to l. The record has the fields ``BW_GREC_*``: position x, y, z,
covariance s00, s01, s02, s11, s12, s22 and opacity as FP32, and the 48 SH
coefficients as FP16 in the same numbering.

Number formats
^^^^^^^^^^^^^^

Two internal formats are used.

* E48 is a binary floating-point value with a 48-bit significand and an
  unbounded exponent: zero or +-m 2^e with 2^47 <= m < 2^48. rnd48(v) is the
  E48 value nearest to the exact real v, ties to even m. A zero result is +0.
  Every finite FP32 value, subnormals included, is exact in E48.
* Qk is a (k + 2)-bit two's complement fixed-point value with k fraction
  bits, so it covers [-2, 2) in steps of 2^-k. rndk(v) rounds the exact real v
  to the nearest multiple of 2^-k, ties away from zero, and then saturates to
  [-2, 2 - 2^-k]. trunck(v) is the largest multiple of 2^-k not above v.

The rotation and the Wigner-D matrices use these widths, with f = 36:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Format
   * - B, G, R (so also D^1) and the recurrence constants K
     - Q39 (f + 3)
   * - D^2
     - Q38 (f + 2)
   * - D^3
     - Q37 (f + 1)
   * - recurrence sums U, V', W'
     - truncated to 41 fraction bits (f + 5)

f is the smallest value for which the error bound in the arithmetic
specification (section "Rotated SH coefficients") holds 4 FP16 ulp for
coefficient magnitudes up to 2^8.

rnd32 and rnd16 are IEEE round to nearest even into FP32 and FP16 from the
exact value, with subnormals, overflow to infinity, and +0 for an exact zero.

Position
^^^^^^^^

The pixel centre is back-projected with the reference camera (``REF_INV_FX``,
``REF_INV_FY``, ``REF_CX``, ``REF_CY``) and moved to world coordinates with
``REF_ROT`` (row major, camera to world) and ``REF_TRANS``. The chain is
carried in E48 and rounded once to FP32, because unfused FP32 arithmetic loses
too much to cancellation for surfaces near the world origin. With
A = ``REF_ROT`` and t = ``REF_TRANS``:

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - 1
     - a_x = rnd48(x + 0.5 - c_x), a_y = rnd48(y + 0.5 - c_y)
   * - 2
     - t_x = rnd48(a_x f_x), t_y = rnd48(a_y f_y), with f = inverse focal
       lengths
   * - 3
     - p_x = rnd48(t_x d), p_y = rnd48(t_y d), p_z = d
   * - 4
     - u_i = rnd48(A_i2 p_z + t_i) for i = 0, 1, 2
   * - 5
     - v_i = rnd48(A_i1 p_y + u_i)
   * - 6
     - w_i = rnd48(A_i0 p_x + v_i)
   * - 7
     - position i = rnd32(w_i)

Each step is one exact multiply-add rounded once. If d or any of the 16 camera
values is not finite, all three position components are the canonical NaN
(0x7FC00000).

Quaternion and rotation
^^^^^^^^^^^^^^^^^^^^^^^

The quaternion q = (w, x, y, z) is taken as exact FP16 values. Its squared
norm n = w^2 + x^2 + y^2 + z^2 is exact. The quaternion is degenerate when a
component is not finite, when n = 0, or when rnd32(n) <= ``QUAT_THRESH`` (an
IEEE comparison, so a NaN threshold never matches). A degenerate quaternion sets
``gout_fault`` and its record is computed with the identity in place of
R(q), so the result stays deterministic. ``QUAT_THRESH`` resets to 2^-24 and
zero is allowed, where a zero quaternion is still degenerate.

The normalised rotation is R(q) = Q / n with the exact quadratic forms

.. list-table::
   :header-rows: 1

   * - Row
     - Column 0
     - Column 1
     - Column 2
   * - 0
     - w^2 + x^2 - y^2 - z^2
     - 2 (xy - wz)
     - 2 (xz + wy)
   * - 1
     - 2 (xy + wz)
     - w^2 - x^2 + y^2 - z^2
     - 2 (yz - wx)
   * - 2
     - 2 (xz - wy)
     - 2 (yz + wx)
     - w^2 - x^2 - y^2 + z^2

The forms are divided by n through one reciprocal. With n and Q_ij taken as
integers in units of 2^-48 and s = floor(log2 n):

.. list-table::
   :header-rows: 1

   * - Step
     - Value
   * - 1
     - N = floor(n 2^(47 - s)), so 2^47 <= N < 2^48
   * - 2
     - y = FP32 reciprocal (arithmetic specification, "Reciprocal") of the
       FP32 value floor(N / 2^24) 2^-23, and Y = y 2^24 (at most 2^24)
   * - 3
     - E = floor((2^72 - N Y) / 2^24)
   * - 4
     - rho = floor(Y E / 2^24)
   * - 5
     - Qs_ij = floor(Q_ij 2^(47 - s))
   * - 6
     - B_ij = rnd39(Qs_ij rho 2^-94)

Step 4 is one Newton step from the FP32 reciprocal, so rho 2^-47 is within
about 2^-44 (relative) of 2^47 / N. An FP32 normalisation would leave R about
2^-23 from orthogonal, which is too far for the SH target below.

* G_ij = rnd39(A_ij), where a NaN entry gives 0 and an infinity saturates;
* R_ij = rnd39(G_i0 B_0j + G_i1 B_1j + G_i2 B_2j).

R is the Gaussian's world rotation. It is used by both the covariance and the
SH rotation.

Covariance
^^^^^^^^^^

With the FP16 scales s_k taken exactly, the covariance is
Sigma = R S S^T R^T, S = diag(s_x, s_y, s_z). Only the upper triangle is
computed, each entry rounded once:

  Sigma_ij = rnd32(R_i0 R_j0 s_x^2 + R_i1 R_j1 s_y^2 + R_i2 R_j2 s_z^2)

for (i, j) = (0, 0), (0, 1), (0, 2), (1, 1), (1, 2), (2, 2). The lower triangle
is the mirror, so the covariance is exactly symmetric. If a scale is not
finite, all six entries are the canonical NaN.

Opacity
^^^^^^^

The opacity is the sigmoid of the FP16 logit widened to FP32, composed from
the FP32 library operations as the arithmetic specification states under
"Sigmoid".

Spherical harmonics
^^^^^^^^^^^^^^^^^^^

Band 0 (coefficients 0 to 2) is copied bit for bit. Band l = 1 to 3 is
rotated by the Wigner-D matrix of R. The basis is the one used by common 3D
Gaussian splatting renderers, in which band 1 is proportional to
(-y, z, -x) and band 2 to (xy, -yz, 3z^2 - 1, -xz, x^2 - y^2). It is the real
basis of the Ivanic-Ruedenberg recurrences with every function of odd m negated.
The rotated coefficients c' satisfy

  sum_m c'_m Y_lm(r) = sum_m c_m Y_lm(R^T r)

for every direction r and every colour.

The recurrence matrices D^l are built from band 1 upward. Band 1 is
R in the order (y, z, x):

  D^1[m][n] = R[p(m)][p(n)], p(-1) = 1, p(0) = 2, p(1) = 0

For l = 2 and 3 and every m, n in -l to l, with delta = 1 when m = 0 and
0 otherwise:

* den = 2l (2l - 1) when |n| = l, else (l + n)(l - n);
* u = sqrt((l + m)(l - m) / den);
* v = (1 - 2 delta) sqrt((1 + delta)(l + |m| - 1)(l + |m|) / den) / 2;
* w = -(1 - delta) sqrt((l - |m| - 1)(l - |m|) / den) / 2.

With D^1 written as r, P is

* P(i, a, b) = r[i][0] D^(l-1)[a][b] when |b| < l;
* P(i, a, l) = r[i][1] D^(l-1)[a][l-1] - r[i][-1] D^(l-1)[a][1-l];
* P(i, a, -l) = r[i][1] D^(l-1)[a][1-l] + r[i][-1] D^(l-1)[a][l-1].

The terms are

.. list-table::
   :header-rows: 1

   * - m
     - U
     - V
     - W
   * - 0
     - P(0, 0, n)
     - P(1, 1, n) + P(-1, -1, n)
     - none
   * - 1
     - P(0, 1, n)
     - sqrt(2) P(1, 0, n)
     - P(1, 2, n) + P(-1, -2, n)
   * - greater than 1
     - P(0, m, n)
     - P(1, m - 1, n) - P(-1, 1 - m, n)
     - P(1, m + 1, n) + P(-1, -m - 1, n)
   * - -1
     - P(0, -1, n)
     - sqrt(2) P(-1, 0, n)
     - P(1, -2, n) - P(-1, 2, n)
   * - below -1
     - P(0, m, n)
     - P(1, m + 1, n) + P(-1, -m - 1, n)
     - P(1, m - 1, n) - P(-1, 1 - m, n)

and the entry is

  D^l[m][n] = rnd(K_u trunc41(U) + K_v trunc41(V') + K_w trunc41(W'))

rounded to the format of band l (Q38 for l = 2, Q37 for l = 3). V' and W' are
V and W without the sqrt(2) factor, K_u = rnd39(u), K_v = rnd39(sqrt(2) v)
for |m| = 1 and rnd39(v) otherwise, and K_w = rnd39(w). A term whose
coefficient is exactly zero is left out. A P entry whose index falls outside
band l - 1 only ever appears with a zero coefficient. U, V' and W' are exact
sums of exact products before their truncation, and the entry is rounded once.

The rotated coefficient of band l, row m and colour c is

  c'_m = rnd16(sum_n (-1)^(m+n) D^l[m][n] c_n)

with the FP16 coefficients c_n taken exactly, the products exact and the sum
exact, so it is rounded once. If a coefficient in the sum is not finite, the
result is the canonical NaN (0x7E00).

Beside the record, the unit hands the tile scheduler every coefficient as FP32
(``gout_sh``, coefficient j at bits 32 j to 32 j + 31). A rotated coefficient
is the same exact sum rounded to odd: its significand is cut to 24 bits and
the last kept bit is set when a bit cut off is one. These sums are never
subnormal in FP32, and rounding the FP32 value to FP16 gives the record's
coefficient. Band 0 is the FP16 input widened exactly. A coefficient that is
the canonical NaN in the record is 0x7FC00000, and one that the degree leaves
out is +0.

The SH degree comes from ``SH_DEGREE``. Coefficients of bands above the
degree are zero in the record. A build without SH degrees 2 and 3 writes zero
for bands 2 and 3 (the command processor rejects a job that asks for them).

Unit structure
^^^^^^^^^^^^^^

The unit has 32 conversion pipelines (8 in the layout build). A pipeline
takes one Gaussian every 16 cycles and is folded over those cycles in a chain
of stages. The stages of all pipelines advance together, so every Gaussian
has the same latency. A two-wide dispatcher hands the pipelines new Gaussians
round-robin, and a two-wide collector drains them in the same order, so
results leave in input order. At degree 3 the unit sustains two Gaussians a
cycle at its core when the input is fed two a cycle and the output never
stalls. The unit reads raw rows on four scratchpad lanes, one per
tile-region bank (lane k takes the words whose address ends in k), and takes
two work items a cycle, so rows at consecutive addresses arrive at the same
rate. A neighbour that sends or takes one item a cycle ties lane 1 of
``gin`` or ``gout`` off.

Pipeline schedule
^^^^^^^^^^^^^^^^^

A pipeline has eight stages of 16 cycles, and its stage registers move at the
end of phase 15. A wide product takes two cycles, the partial products of
operand pieces in the first and their sum in the second, and an IEEE rounding
takes three (leading zeros, alignment, packing), so that a cycle holds at most
one multiplier level of about 24 by 24 bits or one wide add. The table
gives the phase in which each step issues and the phase in which its result
is written. The phase is that of the stage the Gaussian is in.

.. list-table::
   :header-rows: 1

   * - Stage
     - Issue
     - Written
     - Step
   * - 1
     - 0
     - 0
     - ten products of quaternion significands (magnitude and sign), and the
       exponential of the negated logit
   * - 1
     - 1
     - 1
     - squared norm n
   * - 1
     - 2
     - 2 to 4
     - N and s, and rnd32(n) for the degenerate test
   * - 1
     - 3
     - 0 of stage 2
     - reciprocal of N (step 2) and the Newton step (steps 3 and 4), whose
       two products issue in phases 11 and 14 on the multiplier of B
   * - 1
     - exponential and add latencies
     - sum of the three latencies
     - reciprocal of the sigmoid sum, written into stage 2 when it returns
       after phase 14
   * - 2
     - k = 0 to 8
     - k + 4
     - form Q entry k on one shared adder, then B entry k, row major
   * - 3
     - k = 0 to 8
     - k + 4
     - R entry k, row major
   * - 4
     - k = 0 to 5
     - k + 10
     - Sigma entry k (00, 01, 02, 11, 12, 22), the last one passed straight
       to the next stage
   * - 4
     - 0 to 14
     - issue + 7
     - D^2, up to two entries a cycle
   * - 5 and 6
     - 7 to 15, then 0 to 5
     - issue + 7
     - D^3, up to four entries a cycle
   * - 6 and 7
     - 14 and 15, then 0 to 12
     - issue + 6
     - one row of D^1, D^2 or D^3 by the three colours, band 1 first and m
       rising
   * - 8
     - 3
     - 3
     - rotated coefficients complete, record out at the end of the stage

The recurrence and the SH rotation cannot finish inside their stage, because
each needs 15 phases of issue and several cycles of latency. Band 3 therefore
runs 7 phases behind the stage shift and the SH rotation 14. Each takes its
operands in the one cycle between the last result of one Gaussian and the
first result of the next.

Every product of a band-1 entry and a band l - 1 entry that the entries of a
phase need is formed once in that phase and shared by them. Band 2 has six
such multipliers and band 3 eleven, for 63 and 135 distinct products. The
lanes only add the products they are given, with their signs, and apply the
constants. In phases 0 to 5 the first three band 2 multipliers form
R_i0 R_j0, R_i1 R_j1 and R_i2 R_j2 for the covariance entry of that phase, so
the covariance forms no products of R itself. Which entry each lane computes
in each phase, and which products each phase forms, are generated tables.
