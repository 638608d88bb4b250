Implementation
==============

The block is synthesized for ASAP7 at the slow corner (SS, 0.63 V, 100 C,
RVT cells) against ``syn/bw_top.sdc``, which has one 384 MHz clock
(2,604 ps) with 50 ps of uncertainty and gives the SoC fabric 40 percent of
the cycle on each side of every port. Every RAM goes through ``bw_ram_sp`` or
``bw_ram_1r1w``, and under ``BW_USE_MACROS`` each array over 4,096 bits is
tiled from ``fakeram7_256x256`` macros. The scratchpad alone holds 56 of them
at every build size, because ``bw_spm`` has no size parameter.

The tools behind each step, and the files they write, are listed in
``tools/README.rst``.

Flow
----

* ``make synth`` synthesizes the default build at full size (``MX_DIM=32``,
  ``GGU_PIPES=32``) bottom up. Each unit is synthesized once, at the
  parameters that ``bw_top`` gives it and at medium effort, and the repeated
  processing elements (``bw_mx_pe`` and ``bw_ggu_pipe``) are kept as modules
  that are built once for all their places. ``bw_top`` is then synthesized
  with every unit as a black box, and the reports are added up. A flat run of
  the whole block needs more memory and time than a shared 24 GB machine
  gives it.
* ``make pnr`` synthesizes the layout size (``MX_DIM=8``, ``GGU_PIPES=8``)
  with the synthesis stages kept for the equivalence check, runs the stock
  OpenROAD-flow-scripts with ``syn/config.mk`` on that netlist at the WC and
  BC corners, and then proves the routed netlist equal to the RTL.

The operand buffers of ``bw_mx`` (``bw_mx_opbuf``) go through ``bw_ram_sp``
as two banks each, which at full size take eight ``fakeram7_256x256``
macros (the activation banks are 128 words and the weight banks 32 words of
512 bits). The transposes in front of them (``bw_mx_xpose``) are 32 flop
banks of 1,024 bits for each operand. The result queue of ``bw_ggu`` (``bw_ggu_pair_queue``, eight entries, two in and two out a cycle) goes through
``bw_ram_1r1w`` as four banks of 2,212 bits, one per entry modulo four, which stay
in flops because each is under 4,096 bits.

Synthesis refuses any flop array over 4,096 bits. Every unit of the default
build passes that limit at full size in ``make synth``.

Results
-------

The slack in the tables is taken with ideal clocks and with wires estimated
from fan-out, before any buffering or repair. The column "estimate" is the
synthesis tool's own figure after an estimate of the layout (wires, clock
tree and port buffers). A positive figure means the clock is met with that
margin. Port paths of a unit run alone carry the budget of the top-level
ports (40 percent of the cycle), which is pessimistic for ports that another
unit drives from a register.

Whole block
~~~~~~~~~~~

``make synth`` gives the figures of the whole block at full size. Each unit
is a part of its own, and the glue is ``bw_top`` with the units as black
boxes. The total adds up the cells and area of the parts and takes the worst
slack of any part. The ``bw_ggu`` and ``bw_mx`` rows count every place of
their kept elements (32 pipelines and 1,024 elements).

.. list-table::
   :header-rows: 1

   * - Part
     - Cells
     - Registers
     - Area (um2)
     - Worst register to register (ps)
     - Worst from an input (ps)
     - Estimate (ps)
   * - ``bw_ggu`` (32 pipelines)
     - 11,743,657
     - 1,541,539
     - 1,648,057
     - -599
     - -546
     - -48
   * - ``bw_mx`` (1,024 elements)
     - 3,300,683
     - 602,369
     - 485,463
     - -364
     - +677
     - -310
   * - ``bw_vec``
     - 1,080,118
     - 214,703
     - 204,289
     - -313
     - +90
     - -7
   * - ``bw_tile``
     - 906,463
     - 139,849
     - 148,733
     - -493
     - -80
     - -457
   * - ``bw_smp``
     - 689,012
     - 147,862
     - 186,777
     - -234
     - -351
     - +74
   * - ``bw_spm``
     - 353,029
     - 39,019
     - 204,371
     - +625
     - -174
     - -66
   * - ``bw_dma``
     - 160,082
     - 38,149
     - 45,002
     - +119
     - -28
     - -7
   * - ``bw_wr``
     - 127,688
     - 35,451
     - 19,127
     - +110
     - -155
     - +9
   * - ``bw_dcache``
     - 99,839
     - 18,900
     - 33,189
     - -202
     - -297
     - +4
   * - ``bw_cmd``
     - 59,705
     - 16,269
     - 9,059
     - +173
     - +434
     - +61
   * - ``bw_reg``
     - 20,940
     - 5,726
     - 3,485
     - +787
     - -98
     - +40
   * - ``bw_top`` glue
     - 15
     - 0
     - 0
     - none
     - none
     - +169
   * - Whole block
     - 18,541,231
     - 2,799,836
     - 2,987,551
     - -599
     - -546
     - -457

The worst register-to-register path of the block (-599 ps) starts at the
phase register of the Gaussian unit that the first two pipelines share with
the dispatcher (``u_core.phase``) and ends in the first stage of a
pipeline's extended multiply-add
(``u_core.g_pipe[0].u_pipe/u_backproj.u_fma.s1_high``), so it is the phase
decode inside one pipeline. Before every pipeline kept its own copy of the
phase register, one register drove all 32 pipelines and the path missed by
1,137 ps. The pipeline alone misses by 381 ps. The next worst parts are
``bw_tile`` (-493 ps, with a layout estimate of -457 ps) and ``bw_mx``
(-364 ps, estimate -310 ps). The paths from inputs carry the budget of the
top-level ports, so the -546 ps of ``bw_ggu`` is pessimistic.

The glue has no registers. With the units as black boxes none of its paths
is timed, and its estimate only counts the nets between the units.

``make synth`` ran from start to end in one call in 7 minutes on 8 cores,
reusing the ``bw_vec`` and ``bw_smp`` parts, whose stamps were newer than
every one of their sources. ``bw_ggu`` peaks at 4.3 GB in synthesis. Its
listing of failing endpoints is cut to the worst 2,000 (``endpoints=2000``),
because the full listing took it past 6 GB and the kernel stopped it on a
shared machine. The columns of CPU time
and peak memory are in ``summary.rpt``.

Units
~~~~~

The rows below come from each unit's own target, taken before the whole
block could be synthesized. Each unit was synthesized on its own, together
with the common library, by ``synth_unit`` (``bw_mx_pe`` and ``bw_ggu_pipe``
by ``synth_run`` on ``mx.f`` and ``ggu.f``), with the same script and
constraints as ``make synth``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Registers
     - Area (um2)
     - Worst register to register (ps)
     - Worst from an input (ps)
     - Estimate (ps)
   * - ``bw_cmd``
     - 59,705
     - 16,269
     - 9,059
     - +173
     - +434
     - +61
   * - ``bw_dma``
     - 160,082
     - 38,149
     - 45,002
     - +119
     - -28
     - -7
   * - ``bw_spm``
     - 333,722
     - 37,901
     - 200,473
     - +737
     - -15
     - -3
   * - ``bw_ggu_backproj``
     - 10,153
     - 1,315
     - 1,360
     - -89
     - -38
     - +6
   * - ``bw_ggu_extrinsic``
     - 11,900
     - 1,389
     - 1,551
     - -106
     - -165
     - +17
   * - ``bw_vec``
     - 1,080,118
     - 214,703
     - 204,289
     - -313
     - +90
     - -7
   * - ``bw_dcache``
     - 99,839
     - 18,900
     - 33,189
     - -202
     - -297
     - +4
   * - ``bw_tile``
     - 906,463
     - 139,849
     - 148,733
     - -493
     - -80
     - -380
   * - ``bw_wr``
     - 128,001
     - 35,451
     - 19,147
     - +209
     - -280
     - +36
   * - ``bw_smp``
     - 689,012
     - 147,862
     - 186,777
     - -234
     - -351
     - +74
   * - ``bw_ggu_pipe`` (one of 32)
     - 353,766
     - 46,694
     - 49,780
     - -381
     - -494
     - -203
   * - ``bw_mx`` at ``DIM=8``
     - 358,747
     - 70,182
     - 56,383
     - -257
     - +831
     - +37
   * - ``bw_mx`` at ``DIM=32``
     - 3,300,683
     - 602,369
     - 485,463
     - -364
     - +677
     - -310
   * - ``bw_mx_pe`` (one of 1,024)
     - 2,683
     - 480
     - 376
     - +36
     - +766
     - +104
   * - ``bw_fp32_fma``
     - 5,070
     - 366
     - 616
     - +133
     - -193
     - +0

The ``bw_mx`` row at ``DIM=8`` is the layout size, from ``make
synth-mx-dim8`` at medium effort and with the memory limit at the default
4,096 bits, which it passes. Its area includes two macros (the activation
banks), because the weight banks of 4,096 bits stay in flops at this size.
Every failing register-to-register path lies inside a shared FP block: the
second stage of ``bw_fp16_mac`` in the elements (-257 ps, a shift decode of
high fan-out ahead of a 25-bit add) and the first stage of ``bw_fp32_mul`` in
the drain (-226 ps, the whole 24x24 product in one stage). The drain now
registers its ReLU result and its FP16 result, because the narrowing and the
write queue behind the scale and bias stage had failed by 382 ps at full size.
The operand registers of every element are kept apart in synthesis, because
joining the equal registers of a row had made one register drive the whole
row.

The row at ``DIM=32`` is ``make synth-mx`` with ``SYN_KEEP=bw_mx_pe``, so that
the element is built once for its 1,024 places. Its worst paths are the first
stage of ``bw_fp32_mul`` inside the scale and bias multiply-add of the drain
(-364 ps) and the second stage of ``bw_fp16_mac`` in the elements (-286 ps).
It needed 2 GB and about six minutes of processor time, where the flat runs
did not finish (see below). The
``bw_mx_pe`` row is the element alone, from ``make synth-mx-pe``.

The FP32 fused multiply-add (``bw_fp32_fma``) rounds a * b + c once and
gives its result four cycles after its operands (``BW_FP32_FMA_LAT``). The
sum is formed in a 77-bit window with the product at bits 50 to 3 and the
addend shifted right from bits 76 to 53, so an addend far above the product
sees the product only as bits below its own last bit. The stages are:

* the 24 by 24 partial products reduced by seven levels of 3:2 compressors
  to a sum word and a carry word, beside the exponent difference and the
  addend's alignment. The addend bits that fall below the window are folded
  into a sticky bit, taken from the addend's trailing zeros, and a
  subtracted addend is inverted before the register;
* the 3:2 merge of the two product words with the addend and one 79-bit
  carry-propagate add, beside a leading-zero anticipation on the merged
  words. The add is a parallel-prefix carry tree that gives the sum with and
  without the carry-in, so a negative difference is complemented without a
  second add;
* the normalizing left shift by the anticipated count, which stops where the
  exponent reaches the subnormal range;
* the one-bit correction of the anticipation, the rounding to nearest even,
  and the special values (NaN, infinities and the sign of an exact zero).

The row comes from ``make synth-fp32-fma`` at medium effort. The first
version left the stage 2 add as a plain sum, and synthesis built it as a
ripple carry sized to its own layout estimate. The report then missed by
82 ps in stage 2, with an estimate of +9 ps. We tried two splits first.
Moving the inversion of the addend and its sticky bit into stage 1 gave
-80 ps (estimate +15 ps), and registering both sums and choosing between
them in stage 3 gave -119 ps (estimate +11 ps), because synthesis slowed the
adder further into the time it had freed. With the carry tree written out in
the RTL the worst register-to-register path is the anticipation's
leading-zero count in stage 2, at +133 ps in the report and +214 ps in the
estimate. The worst input path (-193 ps) runs from the exponent of ``a``
into the alignment shifter under the unit-alone port budget, and most of its
loss is the unbuffered fan-out of the shift amount. The estimate of that
path, which is also the worst path of the estimate, is +0 ps.

The rows of ``bw_cmd``, ``bw_dma`` and ``bw_tile`` come from ``make
synth-cmd``, ``make synth-dma`` and ``make synth-tile`` at the default medium
effort. The worst input path of
``bw_dma`` (-28 ps) runs from ``fill_req_valid`` through the read arbitration
into the head register of a client's burst order, and its estimate (-7 ps) is
the path from ``fill_req_valid`` to ``fetch_req_ready``, both under the
unit-alone port budget. The ``bw_dma`` row was taken after each load engine's
queue of runs in flight grew from four to eight entries.

The area of ``bw_spm`` includes its 56 macros (156,408 um2), and that of
``bw_dma`` its 8 macros (22,015 um2). ``bw_dma`` has four load engines, one per
stream, and a read buffer of 64 bursts, which together doubled its logic and
its macros. The row of ``bw_spm`` is from ``make synth-spm`` with 13 lanes
(four of them the Gaussian unit's, before the vector unit's two further
lanes), which added about 47,000 cells of crossbar and arbitration to the
ten-lane scratchpad.

The rows of ``bw_ggu_backproj`` and ``bw_ggu_extrinsic``, the two halves of
the extended-precision position chain, come from ``make synth-ggu-chain``.
Each half has one ``bw_ggu_efma``, which takes an operand set every cycle and
hands the rounded E48 result to its consumer five cycles later
(``BW_GGU_EFMA_LAT``). Its stages are the two 24 by 24 partial products with
the exponent arithmetic, their sum and the shift onto the 128-bit window,
the signed sum (p + c or p - c beside c - p), the normalizing shift, and the
rounding. The back-projection uses phases 0 to 15 of its pipeline stage and
the extrinsics phases 0 to 13, two of them for the rounding to FP32.

The chain still misses the clock by about 90 to 130 ps (it missed by
3,331 ps in ``bw_tile`` as one multiply-add a cycle), in the wide add of the
third stage, the normalizing shift and the path into the multiplier. A sixth
stage would close it, but then the three dependent steps of the
back-projection no longer fit one 16-cycle stage, and the chain has to run on
into the next pipeline stage.

Most of ``bw_tile`` is the soft-assignment engine of the L0 and L1 paths
(``bw_tile_saes``). Absorbed pixels stream through it in stages, and a new
pixel enters every frame of F cycles, where

  F = max(S max(\|P\|, L_add), \|P\| + 2, ceil((\|P\| - 1) L_add / 4) + 1, ceil(L_chain / 2), max(9, L_madd + 3))

with S = C/32, L_add and L_madd the latencies of the shared FP32 adder and
multiply-add, and L_chain the back-projection half of the position chain
plus two cycles. The stages are the 32-lane distance datapath
(``bw_tile_dist``), the kernel, the scan for the minimum of z, the shifted
exponential, the serial sum of k and its reciprocal, the weights with the
scan for the winner, the serial sum of the interpolated depth, the position
chains (``bw_tile_position``) and the moments. Each of the ten probe lanes
(``bw_tile_lane``) has its own multiplier and adder for the kernel, an adder
and the exponential for the shifted kernel and a multiplier for the weights.
The moments run on the lane's adder, multiplier and multiply-add, which also
run the tile-level program (probe offsets and representatives), and the
mixing products have a multiply-add of their own. The first moments are
added on the multiply-add as t times one, which gives the same bits as the
add of the specification, so the adder only takes the offsets and the
weight sum and the nine moment products of a pixel follow each other on the
multiply-add. Every lane operator takes its operands from a register of its
own. Each serial sum has four engines (``bw_tile_fold``) that take the
pixels in turn. Two position chains take the pixels in turn, and each
back-projects one pixel while the extrinsics of the one before run on a copy
of its results. The pixel features are double-buffered, so the next pixel's
slices arrive while the current one is fed to the distance datapath.

Up to 31 pixels are in flight between their entry and their mixing
products, and the per-pixel state (coordinates, weights, aliases) is held in
rings of 16 and 32 entries indexed by the pixel's order of entry. A pixel's
z is copied when its kernel ends, so the scans and the exponential read it
while the next pixel's kernel finishes.

Every operation keeps the order that the arithmetic specification fixes,
so the results do not depend on F. ``make perf-tile`` measures the whole
batches of 64 pixels of the unit test with no backpressure:

.. list-table::
   :header-rows: 1

   * - Path, tile and channels
     - Frame F (cycles)
     - Cycles per pixel
   * - Full, T = 16 and 32, C = 32
     - none
     - 3.1
   * - L0, T = 16 and 32, C = 32
     - 10 and 12
     - 14.7
   * - L1, T = 16 and 32, C = 32
     - 10 and 12
     - 14.2
   * - L0, T = 32, C = 64
     - 20
     - 23.9
   * - L1, T = 16, C = 128
     - 32
     - 35.8

With the present latencies (adder 4, multiply-add 7, back-projection phases
0 to 15) the lanes take a pixel every \|P\| S cycles whenever \|P\| S is at
least \|P\| + 2, which is C = 64 and up at every T. At C = 32 the frame is
the two scans over the probes (\|P\| + 2, so 12 at T = 32), or the nine
moment products and the chain of one multiply-add result into the next
pixel's (10 at T = 16 and 8). A batch also ends with the latency from its
last pixel's entry to that pixel's alias (about 200 cycles), because the
batch's flush must follow its aliases, and this adds about three cycles per
pixel. The serial sums in probe order are the largest part of it. An L0 or
L1 EMIT at 32 channels therefore takes about 4.7 times as long per pixel as
a Full EMIT, and the record rate of a Full tile is not reached.

The worst register-to-register path of ``bw_tile`` (-493 ps) runs into the
first stage of the extended multiply-add of a position chain
(``g_chain[0].u_position.u_backproj.u_fma``, from the phase counter through
the operand select), which is the Gaussian unit's own chain. The next are
inside the library operators of the lanes, a stage of the exponential
(-418 ps) and the seed stage of the reciprocal (-381 ps), whose operands
come straight from registers. The tile origin, slot and probe-set paths of
PATH.BEGIN, which failed by 399 and 278 ps, now take two cycles (the slot
from the registered origin, the subgrid cells from registered cell edges,
and each probe candidate checked in the cycle after it is formed) and meet
the clock. The worst paths of the scheduler's own logic are now the tile
index of PATH.BEGIN (-172 ps, from the tile side through the tiles-per-row
product) and the operand select of the scalar multiplier in
``bw_tile_saes`` (-166 ps). The failing input path (-80 ps) and output path
(``spm_req_addr`` from the queue position, -380 ps) are under the
unit-alone port budget. The second position chain, the mixing multiply-adds
and the larger pixel rings took the unit from 846,137 to 906,463 cells. By
the synthesis tool's count the lane register files are still about half of
its gates.

The vector unit streams one beat a cycle through a chain of stages, each
with 32 FP32 lanes: three adds, three multiplies, the exponential, and the
reciprocal beside one root, all of them the shared blocks. Every stage of the
chain carries 1,024 bits, and a stage that a step does not use delays them in
registers. Beats that use no stage and accumulate nothing leave by a short
path beside the chain. The 32 accumulators of 1,024 bits are a RAM, and the
eight step sequencers, the result queue (64 entries of 1,103 bits, a RAM) and
the commit queue (32 entries of 83 bits) come on top, so ``bw_vec`` holds
about 215,000 register bits and 1.08 million cells (``make synth-vec``). The
worst failing paths are inside the shared reciprocal, exponential, root and
adder. Of the unit's own logic, the operand selects in front of the
exponential and the first two multipliers end in the first product stage of
those blocks (-237, -67 and -56 ps), and the selection of a beat among the
sequencers misses by 49 ps. With registers right in front of the multipliers
the bare product stage still missed by up to 299 ps, and the extra cycle of
chain latency took LayerNorm below its throughput target, so the selects stay
where they are. Between runs of the same flow on nearly the same RTL these
figures moved by 100 to 300 ps, so the table gives the last run only, which
was taken at the default (medium) effort.

Failing paths
-------------

The row of ``bw_ggu_pipe`` comes from ``make synth-ggu-pipe``. The first
run gave 758,144 cells. Since then the nine dividers have become one
reciprocal (``bw_ggu_norm``, on the reciprocal that the sigmoid uses) and one
product a cycle (``bw_ggu_local``), the fixed-point widths have shrunk to
those of the arithmetic specification, the quaternion, scale and SH
coefficients enter their multipliers as 11-bit significands, and the
Wigner-D lanes are sized to the entries they compute (25 products of 41 by 41
bits a cycle instead of 48).

We then split every wide step of the pipeline over the 16 phases:

* a wide product is formed from partial products of operand pieces of at
  most 22 by 15 bits in one cycle and summed in the next (``bw_ggu_mul``);
* a rounding to fixed point is one add and a clamp (``bw_ggu_rnd_fix``), and
  a rounding to FP16 or FP32 takes three cycles (leading zeros,
  ``bw_ggu_align``, ``bw_ggu_pack``);
* the quaternion products stay as magnitudes and signs, and the nine
  quadratic forms share one adder in ``bw_ggu_local``, one form a phase;
* a recurrence term with a minus sign enters its group sum as the
  complement of the shared product plus a carry, and the sign of an SH term
  goes on its significand, so that no product is negated on its own;
* the lane tables are read again at each step instead of carrying control
  down the pipeline;
* band 3 runs 7 phases behind the stage shift and the SH rotation 14,
  because each needs 15 phases of issue and 6 or 7 cycles of latency, so the
  pipeline has eight stages.

The schedule is in the Gaussian conversion specification. With the FP32 add
latency of 4 the sigmoid ends in phase 0 of stage 2, where it is written
directly.

Every product of a band-1 and a band l - 1 entry that the entries of a phase
need is now formed once in that phase and shared by the lanes. The table
generator places the entries by a seeded search, so that band 3 needs eleven
multipliers of 41 by 41 bits for its 135 distinct products (seventeen before)
and band 2 six (eight before), and the lanes keep eight and three constant
slots (nine and four before). Each group sum only has adder inputs for the
product slots it ever takes. Band 2 also forms the products R_ik R_jk of the
covariance in phases 0 to 5, so ``bw_ggu_cov`` has no multipliers of R of its
own in the default build. The minimal build, which has no band 2, keeps them.

``make synth-ggu-pipe`` gave 356,488 cells after the shared products and
344,065 after the covariance change. The FP32 SH that the unit hands the tile
scheduler (a second alignment per colour and 2,880 more registers) then
brought it to 353,766, which is 2.4 times the budget of 150,000.

At ideal clocks the register-to-register paths miss by up to 381 ps (the
partial products of ``u_cov.u_scaled``, whose squared scale drives every
piece, then the SH rotation sums and the band 2 group sums), and the paths
from ``phase``, which carry the budget of a top-level port, by up to 494 ps
(in ``u_extrinsic``). The layout estimate misses by 203 ps on that port path.
Synthesis aims at the estimate, so the misses move from run to run between
the final adders of the split products. The largest parts of the SH chain,
synthesized alone:

.. list-table::
   :header-rows: 1

   * - Part
     - Target
     - Cells
     - Registers
     - Register to register (ps)
     - Estimate (ps)
   * - band 3 (``bw_ggu_wigner``, eleven products, four lanes)
     - ``make synth-ggu-band3``
     - 109,251
     - 10,123
     - -206
     - +50
   * - SH rotation (``bw_ggu_shrot``, with the FP32 copies)
     - ``make synth-ggu-shrot``
     - 51,388
     - 5,209
     - -334
     - -13

These parts of the fold are not built:

* the constants K applied by shifts and adds or folded into tables (they
  are still 41-bit operands of general 41 by 48 products, eleven of them,
  read from the lane tables, about a third of the recurrence);
* position, Sigma and the sigmoid on one FP32-class operator set.

The constants are irrational and differ from entry to entry, so shifts and
adds do not help, and they can be folded into a table only if the
specification moves the truncation of U, V' and W' behind the constant,
which changes every D entry. Even then the 41 by 41 products of the
recurrence alone (seventeen per pipeline) are about 70,000 cells, so we do
not expect the budget to be met at these fraction widths.

The worst register-to-register paths elsewhere, which do not depend on port
budgets:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start point
     - End point
   * - ``bw_smp``
     - -234
     - ``u_homo.g_row[*].u_b_delay``
     - ``u_homo.g_row[*].u_q.u_mul.s1_product`` (24 by 24 product, first stage of ``bw_fp32_mul``)
   * - ``bw_smp``
     - -191
     - ``u_exec.g_channel[*].u_mac11.s1_shift``
     - ``u_exec.g_channel[*].u_mac11.s2_far_sum`` (FP16 multiply-add, alignment and add)
   * - ``bw_smp``
     - -174
     - ``u_homo.u_recip.s2_seed``
     - ``u_homo.u_recip.s3_seed_error`` (reciprocal, T × R product alone)
   * - ``bw_vec``
     - -313
     - ``u_chain.g_recip[*].u_recip.s2_seed``
     - ``u_chain.g_recip[*].u_recip.s3_seed_error`` (reciprocal, seed error product)
   * - ``bw_vec``
     - -237
     - ``u_chain.tag_pipe``
     - ``u_chain.g_exp[*].u_exp.s1_scaled`` (operand select and the exponential's first product)
   * - ``bw_vec``
     - -218
     - ``u_chain.g_exp[*].u_exp.s3_fine``
     - ``u_chain.g_exp[*].u_exp.s4_product`` (exponential table step)
   * - ``bw_dcache``
     - -202
     - ``g_cache.u_cam.u_recip.s1_seed``
     - ``g_cache.u_cam.u_recip.s2_error`` (reciprocal, the error product alone)
   * - ``bw_dcache``
     - -191
     - ``g_cache.u_cam.u_recip.s2_seed``
     - ``g_cache.u_cam.u_recip.s3_seed_error`` (reciprocal, T × R product alone)
   * - ``bw_dcache``
     - -173
     - ``g_cache.u_hash.table_q``
     - ``g_cache.u_hash.u_dot...u_mac.s1_product`` (FP16 product, first stage)
   * - ``bw_mx`` (``DIM=8``)
     - -335
     - ``u_drain.mid_scale``
     - ``u_drain.g_madd[*].u_madd.u_mul.s1_product`` (FP32 multiply, first stage)
   * - ``bw_mx`` (``DIM=8``)
     - -294
     - ``u_issue.u_array...u_pe.u_mac.s1_shift``
     - ``u_issue.u_array...u_pe.u_mac.s2_near_mag`` (FP16 multiply-add, second stage)

Most of these lie in the shared FP32 units (``bw_fp32_add``,
``bw_fp32_mul``, ``bw_fp16_mac``, ``bw_fp32_recip``), so a fix there serves
every unit.

The ``bw_smp`` and ``bw_dcache`` rows were taken with ``make synth-smp`` and
``make synth-dcache`` at the default effort. Every failing register-to-register
path of both units lies inside a shared FP operator (``bw_fp32_mul``,
``bw_fp16_mac``, ``bw_fp32_add``, ``bw_fp32_recip``), apart from one LRU update
in the tap-cache tags of ``bw_smp`` (-30 ps). The failing paths from inputs
start at ``job_cfg``, the write notices or ``spm_req_ready``, under the
unit-alone port budget.

These misses come from the difference between the two timing models, not from
the depth of the stages. Synthesis sizes each stage against its own layout
estimate, which meets the clock in both units (by 74 ps and 4 ps), and builds carry chains as
ripple adders wherever that estimate allows. The fan-out based report then
times the same chains about 10 percent slower. Splitting a stage only moves
the miss. After the reciprocal's last product and add were split, its worst
path became the bare T × R product (-174 ps in ``bw_smp``), and a trial that
moved the adder's alignment into its first stage made that stage the worst
path of ``bw_dcache`` (-286 ps), so the trial was not kept. Alone, the three
table-based functions report -88 ps (reciprocal), -89 ps (root) and -62 ps
(exponential) on stages that hold one product each. A trial synthesis of
``bw_dcache`` that aimed 12 percent inside the clock met every
register-to-register path (+13 ps) for 0.25 percent more area. That setting
would go into the synthesis script and has not been adopted.

The sampler's reference store holds two banks of 512 slices (1,024 by 512
bits), so that the next BILINEAR loads while the current one runs. The bank
also travels with each tap as the operation's name, so the next operation's
taps can follow the current one's into the pipeline. The queue behind the
homography holds 64 taps, because every slice takes a homography slot and the
homography takes about 45 cycles. With 32 slots ``make perf-smp`` fell to 0.64
slices per cycle. It is a ``bw_ram_1r1w`` of 64 by 122 bits, so it takes two
macros. The tap queue holds 1,024 entries of 137 bits in eight macros (two copies
of four, as in every macro-backed ``bw_ram_1r1w``). With 512
entries the sample row of ``make perf-smp`` ran at 0.889 slices per cycle,
and with 1,024 at 0.962. The unit holds 32 macros in all.

Layout
------

The whole block at the layout size (``MX_DIM=8``, ``GGU_PIPES=8``) is
millions of cells. The units that do not scale with these parameters add up
to about 1.7 million (``bw_smp``, ``bw_vec``, ``bw_spm``, ``bw_wr``,
``bw_dcache``), and the eight Gaussian pipelines to about 3.2 million more.
That is far past the 40,000 cells at which a layout is taken unit by unit, so
``make pnr`` lays out each unit of ``bw_top`` on its own, from the one
``syn/config.mk`` and ``syn/bw_top.sdc``:

* ``make pnr-<unit>`` synthesizes the unit at the parameters that ``bw_top``
  gives it at the layout size, runs the flow to the final layout, and proves
  the routed netlist equal to the RTL. The units are ``reg``, ``cmd``,
  ``wr``, ``dma``, ``dcache``, ``spm``, ``smp``, ``tile`` and ``vec``.
* ``bw_mx`` and ``bw_ggu`` are laid out as their repeated element
  (``make pnr-mx_pe`` and ``make pnr-ggu_pipe``), because a flat layout of
  either would not finish within an hour. The rest of those two units (the
  drain, the issue logic, the pipeline scheduler) has no target yet, because
  it needs an abstract of the element to be placed around.
* ``make pnr`` runs every unit, one after the other, and then
  ``make pnr-report``. That runs ``syn/pnr_table.py``, which reads each
  unit's reports and writes the table below to ``build/pnr/table.rst``. A
  missing report, a line it cannot parse, a failed or undecided proof, a
  negative slack, an unrouted net or a DRC violation fails the target.

The figures come from a report that ``syn/pnr_report.tcl`` writes at the end
of the flow (``POST_FINAL_REPORT_TCL``): the worst setup and hold slack at
each corner, the cells without fill and taps, their area and the core
utilization, and the signal nets with pins but no wire. DRC violations are
counted in the router's own report.

Constraints
~~~~~~~~~~~

The clock is 2,604 ps, with 50 ps of uncertainty for setup and 20 ps for
hold. Every port has separate minimum and maximum delays. A first trial on
``bw_tile`` alone, with the reset timed like a data input (40 percent of the
cycle, 20 ps minimum, both from the clock root), met setup of the data paths
at WC but failed reset recovery by 97 ps and removal by 68 ps at 2,698
endpoints, and hold at BC stayed 29 ps short after repair. We changed four
things:

* The minimum input delays start at the clock tree's lowest insertion delay
  (40 ps), because every input is launched by a register on a tree balanced
  with ours. The routed ``bw_reg`` has an insertion delay of about 97 ps at
  BC and 155 ps at WC, so the figure is conservative.
* The reset is released by the last register of the SoC's synchronizer,
  which drives the port with no logic between. Its maximum delay is a quarter
  of the cycle after the tree's latency, so that our reset buffer tree gets
  the rest. Its minimum delay is the same as that of a data input.
* Hold is timed with 20 ps of uncertainty, not 50 ps. Launch and capture
  share one edge, so jitter drops out, and after the clock tree the skew is
  in the propagated latencies. With 50 ps, hold repair on ``bw_cmd`` reached
  its limit of inserted buffers (13,504 after the clock tree and 16,197 after
  global routing) and left 12,206 endpoints short, the worst by 50 ps at BC.
* Hold is repaired to 20 ps past zero (``HOLD_SLACK_MARGIN``), because the
  repair after global routing is timed on estimated wires.

The maximum delays of the data ports stay at 40 percent of the cycle from
the clock root, and the setup uncertainty is unchanged, so synthesis figures
do not move.

Results
~~~~~~~

Taken with ``make pnr-<unit>`` and ``make pnr-report``, two threads each:

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Area (um2)
     - Utilization (%)
     - Setup WC (ps)
     - Hold WC (ps)
     - Setup BC (ps)
     - Hold BC (ps)
     - Unrouted nets
     - DRC violations
     - Equivalence
   * - ``bw_reg``
     - 26,748
     - 3,941
     - 45.4
     - +148
     - +57
     - +425
     - +22
     - 0
     - 0
     - proved
   * - ``bw_cmd``
     - 76,210
     - 10,503
     - 46.5
     - +557
     - +66
     - +1100
     - +18
     - 0
     - 0
     - proved
   * - ``bw_wr``
     - 150,622
     - 21,137
     - 44.3
     - -9
     - +66
     - +255
     - +19
     - 0
     - 0
     - proved
   * - ``bw_dma``
     - 211,285
     - 49,558
     - 44.0
     - +26
     - +65
     - +257
     - +12
     - 0
     - 0
     - not finished

The layouts of ``bw_reg`` and ``bw_cmd`` meet every target: every net
routed, no DRC violation from the router, no negative setup slack at WC and
no negative hold slack at BC, and the routed netlist proved equal to the RTL.

``bw_wr`` misses setup at WC by 9 ps (-15 ps in all) on the path from the
input ``wr_in_aux[0]`` to ``chunk_data[14]``, under the 40 percent budget of
a top-level port. Its worst path between registers has 99 ps to spare.
Synthesis had already named a path from ``wr_in_aux[0]`` into ``chunk_data``
as its latest. The path must be shortened in the RTL, or the port registered,
before the unit can pass. Its routed netlist was proved equal to the RTL in
about a minute. ``make pnr-report`` fails on the setup miss. This was the
first attempt at ``bw_wr``, and there was no time for a second.

The hold slacks include the removal checks of the reset, and the setup
slacks its recovery checks. Hold repair still adds many buffers, because a short path between registers needs 40 ps beyond the
register's hold time. The routed ``bw_reg`` holds 4,460 repair buffers
(346 um2) after the hold uncertainty came down to 20 ps, against 14,206 at
50 ps, ``bw_cmd`` holds 14,718 (1,236 um2) and ``bw_wr`` 17,491 (1,488 um2). The cells in
the table exclude fill and taps, and include tie cells and the clock tree.
The equivalence proof of ``bw_cmd`` took 18 minutes of its 30-minute
budget, that of ``bw_reg`` under a minute.

Gate level
~~~~~~~~~~

``make gate-reset-reg`` runs the synthesized netlist of ``bw_reg`` from the
layout build in the simulator, with the kit's functional cell models and no
timing. Every register starts unknown, and the test first checks that the
outputs are unknown before reset. It asserts reset, checks in reset and for
eight cycles after release that every output is known (``apb_pready``,
``apb_pslverr``, ``irq``, ``job_start``, ``ring_head_wr_valid`` and the
register contents), and fails otherwise. It passed on the synthesized and on
the routed netlist (``GATE_RESET_NETLIST``). With the reset pin of the
``job_start`` register tied off in a copy of the netlist, it failed as it
should.

Not run
-------

* A flat run of ``bw_top`` at full size never finished, and no stitched
  full-size netlist is written, so the whole block is timed part by part.
* The flat runs of ``bw_mx`` at full size never finished. The last one
  ended with no message and no results, and the kernel log of the machine
  shows a synthesis process killed for lack of memory, with 6.9 GB in use,
  within minutes of that run's last note. The row above comes from a run
  with the element kept as a module. ``bw_ggu``
  as a whole was not synthesized alone, and ``bw_reg`` and the top-level
  glue have no figure at low effort.
* ``make pnr`` as a whole was not run. The layout of ``bw_dma`` met its
  timing, but its equivalence check had not finished when these notes were
  written, so its row was copied by hand from the flow's reports and it
  counts as not passed.
  ``bw_dcache``, ``bw_spm``, ``bw_smp``, ``bw_tile``, ``bw_vec``,
  ``bw_mx_pe`` and ``bw_ggu_pipe`` were not run, because their RTL was being
  retimed at the time. ``make pnr-report`` therefore fails on their missing
  reports.
* The parts of ``bw_mx`` and ``bw_ggu`` around the repeated element have no
  layout target.
* No stitched netlist of the layout build exists, so no top-level test was
  run at gate level. Only the reset of ``bw_reg`` was simulated at gate
  level.
