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
  ``GGU_PIPES=32``). The repeated processing elements (``bw_mx_pe`` and
  ``bw_ggu_pipe``) are kept as modules and built once, and the rest of the
  design is flattened.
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

The memory limit of synthesis is still raised to 131,072 bits. Neither unit
needs it any more, but it stays until a run of the whole design shows that no
other array goes over 4,096 bits.

Results
-------

The slack in the tables is taken with ideal clocks and with wires estimated
from fan-out, before any buffering or repair. The column "estimate" is the
synthesis tool's own figure after an estimate of the layout (wires, clock
tree and port buffers). A positive figure means the clock is met with that
margin. Port paths of a unit run alone carry the budget of the top-level
ports (40 percent of the cycle), which is pessimistic for ports that another
unit drives from a register.

The full-size run of ``bw_top`` has not finished (see below), so the figures
are per unit at full size. Each unit was synthesized on its own, together
with the common library, by ``synth_unit`` (``bw_mx_pe`` and ``bw_ggu_pipe``
by ``synth_run`` on ``mx.f`` and ``ggu.f``), with the same script and
constraints as ``make synth`` and at low effort:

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
     - 59,911
     - 16,269
     - 9,059
     - +140
     - +446
     - +122
   * - ``bw_dma``
     - 152,123
     - 35,817
     - 43,772
     - +242
     - -6
     - +4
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
     - 1,082,518
     - 204,405
     - 202,851
     - -391
     - +225
     - +84
   * - ``bw_dcache``
     - 103,463
     - 18,872
     - 33,380
     - -251
     - -338
     - +13
   * - ``bw_tile``
     - 846,137
     - 121,778
     - 138,367
     - -557
     - +130
     - -459
   * - ``bw_wr``
     - 128,001
     - 35,451
     - 19,147
     - +209
     - -280
     - +36
   * - ``bw_smp``
     - 680,349
     - 145,290
     - 174,040
     - -307
     - -478
     - +2
   * - ``bw_ggu_pipe`` (one of 32)
     - 400,648
     - 48,442
     - 55,265
     - -330
     - -492
     - +15
   * - ``bw_mx`` at ``DIM=8``
     - 352,154
     - 69,600
     - 55,537
     - -335
     - +859
     - +1
   * - ``bw_mx_pe`` (one of 1,024)
     - 2,683
     - 480
     - 376
     - +36
     - +766
     - +104

The ``bw_mx`` row is the layout size, from ``make synth-mx-dim8`` at medium
effort and with the memory limit at the default 4,096 bits, which it passes.
Its area includes two macros (the activation banks), because the weight
banks of 4,096 bits stay in flops at this size. The row was taken after the
FP library was retimed (two-stage ``bw_int32_to_fp32``, three-stage
``bw_fp32_mul``). Every failing register-to-register path lies inside the
shared FP blocks: the first stage of ``bw_fp32_mul`` in the drain (-335 ps,
a whole 24x24 product behind an enabled register) and the second stage of
``bw_fp16_mac`` in the elements (-294 ps). The operand registers of every
element are kept apart in synthesis, because joining the equal registers of
a row had made one register drive the whole row. The ``bw_mx_pe`` row is the
element alone, from ``make synth-mx-pe``.

The rows of ``bw_cmd``, ``bw_dma`` and ``bw_tile`` come from ``make
synth-cmd``, ``make synth-dma`` and ``make synth-tile`` at the default medium
effort. The worst input path of
``bw_dma`` (-6 ps) runs from ``fill_req_valid`` through the read arbitration
into the head register of a client's burst order, under the unit-alone port
budget.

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

  F = max(S max(\|P\|, L_add), \|P\| + 6, floor((\|P\| - 1) L_add / 4) + 1, L_front, L_add + L_mul + 7)

with S = C/32, L_add and L_mul the latencies of the shared FP32 adder and
multiplier, and L_front the back-projection half of the position chain plus
two cycles. The stages are the 32-lane distance datapath (``bw_tile_dist``),
the kernel, the scan for the minimum of z, the shifted exponential, the
serial sum of k and its reciprocal, the weights with the scan for the
winner, the serial sum of the interpolated depth, the position chain
(``bw_tile_position``) and the moments. Each of the ten probe lanes
(``bw_tile_lane``) has its own multiplier and adder for the kernel, an adder
and the exponential for the shifted kernel and a multiplier for the weights.
The moments and the mixing products run on the lane's adder, multiplier and
multiply-add, which also run the tile-level program (probe offsets and
representatives). Every lane operator takes its operands from a register of
its own. Each serial sum has four engines (``bw_tile_fold``) that take the
pixels in turn, and the position chain back-projects one pixel while the
extrinsics of the one before run on a copy of its results. The pixel
features are double-buffered, so the next pixel's slices arrive while the
current one is fed to the distance datapath.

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
     - 3.0
   * - L0 and L1, T = 16 and 32, C = 32
     - 17
     - 19.7
   * - L0, T = 32, C = 64
     - 20
     - 23.8
   * - L1, T = 16, C = 128
     - 32
     - 35.8

With the present latencies (adder 4, multiplier 3, back-projection phases 0
to 15) the lanes take a pixel every \|P\| S cycles whenever \|P\| S is at
least 17, which is C = 64 and up at T = 32, C = 96 and up at T = 16 and 8,
and C = 160 and up at T = 4. Below that the frame is the 17 cycles of the
back-projection, followed closely by the mixing products (\|P\| + 6 on the
multiply-add). A batch also ends with the latency from its last pixel's
entry to that pixel's alias (170 to 240 cycles), because the batch's flush
must follow its aliases, and this adds three to four cycles per pixel. An L0
or L1 EMIT at 32 channels therefore takes about 6.6 times as long per pixel
as a Full EMIT, and the record rate of a Full tile is not reached.

The worst register-to-register path of ``bw_tile`` (-557 ps) runs inside the
extended multiply-add of the position chain (``u_position.u_backproj.u_fma``,
from its second stage to its third), which is the Gaussian unit's own chain.
The next are inside the library operators of the lanes, the seed stage of the
reciprocal (-406 ps) and a stage of the exponential (-334 ps), whose operands
come straight from registers. The worst path of the tile scheduler's own
logic is the pixel-table slot of PATH.BEGIN (``slot_base``, -399 ps), which
multiplies the tile origin by the map width and by the tile height in one
cycle, followed by the probe-set build in ``bw_tile_queue`` (-278 ps). We
plan to spread both over two cycles, since BEGIN waits ten cycles for the
probe set anyway. The lane command, which missed by about 1,850 ps, now has
a register on the decoded step and one on every operand and no longer
fails. The job fields are taken through registers, so every path from an
input meets the clock (+130 ps). The stage operators (four more FP32
operators per lane and the eight adders of the serial sums) and the operand
registers took the unit from 646,540 to 846,137 cells. By the synthesis
tool's count the lane register files are still about half of its gates.

The vector unit streams one beat a cycle through a chain of stages, each
with 32 FP32 lanes: three adds, three multiplies, the exponential, and the
reciprocal beside one root. The adds and multiplies are the shared blocks.
The exponential, root (seven stages each) and reciprocal (eight) are still
the unit's own pipelined copies, which give the same results bit for bit as
the shared ones and are compared with them by ``make test-vec``. Every stage
of the chain carries 1,024 bits, and a stage that a step does not use delays
them in registers. The 32 accumulators of 1,024 bits are a RAM, and the
eight step sequencers, the result queue (64 entries of 1,103 bits, a RAM) and
the commit queue (32 entries of 83 bits) come on top, so ``bw_vec`` holds
about 204,000 register bits and 1.08 million cells (``make synth-vec``). The
failing paths are inside the unit's reciprocal and exponential copies, in
the selection of a beat among the eight sequencers (about -135 ps into the
request register), in the operand selects in front of the chain's first
multiplier and the exponential, and in the add stage of the shared adder.
Between runs of the same flow on nearly the same RTL these figures moved by
100 to 300 ps, so the table gives the last run only, which was taken at the
default (medium) effort.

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
* the sign of a recurrence term goes on its band 1 factor and the sign of an
  SH term on its significand, so that no sum negates a product;
* the lane tables are read again at each step instead of carrying control
  down the pipeline;
* band 3 runs 7 phases behind the stage shift and the SH rotation 14,
  because each needs 15 phases of issue and 6 or 7 cycles of latency, so the
  pipeline has eight stages.

The schedule is in the Gaussian conversion specification. With the FP32 add
latency of 4 the sigmoid ends in phase 0 of stage 2, where it is written
directly.

The pipeline now meets the clock by the estimate of the layout. At ideal
clocks its register-to-register paths still miss by up to 330 ps, and the
paths from ``phase``, which carry the budget of a top-level port, by up to
492 ps (in ``u_extrinsic``). Synthesis aims at the estimate, so the misses
move from run to run between the final adders of the split products. The largest
parts of the SH chain, synthesized alone:

.. list-table::
   :header-rows: 1

   * - Part
     - Target
     - Cells
     - Registers
     - Register to register (ps)
     - Estimate (ps)
   * - band 3 (``bw_ggu_wigner``, four lanes)
     - ``make synth-ggu-band3``
     - 139,526
     - 12,796
     - -147
     - -4
   * - SH rotation (``bw_ggu_shrot``)
     - ``make synth-ggu-shrot``
     - 44,056
     - 3,718
     - -157
     - +2

The area has not come down with the split. The pipeline is 400,648 cells,
2.7 times its budget of 150,000, and band 3 alone is close to the whole
budget. These parts of the fold are not built:

* each unique recurrence term computed once (135 products for band 3
  instead of 189);
* the constants K applied by shifts and adds or folded into tables (they
  are still 41-bit operands of general products, read from the lane tables);
* position, Sigma and the sigmoid on one FP32-class operator set.

Sharing a recurrence term needs the two entries that use it to issue in the
same cycle, or a register file of 83-bit products. The constants can be
folded into a table only if the specification moves the truncation of U, V'
and W' behind the constant. Both change the schedule or the arithmetic, and
we do not expect the budget to be met without them.

The worst register-to-register paths elsewhere, which do not depend on port
budgets:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start point
     - End point
   * - ``bw_smp``
     - -307
     - ``u_homo.u_inv_delay``
     - ``u_homo.g_row[*].u_q.u_mul.s1_product`` (24 by 24 product, first stage of ``bw_fp32_mul``)
   * - ``bw_smp``
     - -277
     - ``u_exec.f00``
     - ``u_exec.g_channel[*].u_mac00.s1_product`` (FP16 product, first stage of ``bw_fp16_mac``)
   * - ``bw_smp``
     - -202
     - ``u_exec.g_channel[*].u_rows.s1_shift``
     - ``u_exec.g_channel[*].u_rows.s2_sum`` (FP32 alignment and add)
   * - ``bw_vec``
     - -391
     - ``u_chain.g_recip[*].u_recip.s4_seed``
     - ``u_chain.g_recip[*].u_recip.s4b_error_term`` (refinement product term)
   * - ``bw_vec``
     - -183
     - ``u_chain.g_exp[*].u_exp.s3_fine``
     - ``u_chain.g_exp[*].u_exp.s4_table`` (exponential table step)
   * - ``bw_vec``
     - -135
     - ``g_context[*].u_seq.step``
     - ``rq_tag`` (beat decode and selection among the sequencers)
   * - ``bw_dcache``
     - -251
     - ``g_cache.u_cam.u_recip.s4_seed``
     - ``g_cache.u_cam.u_recip.s5_value`` (reciprocal, T × Q product and its add)
   * - ``bw_dcache``
     - -198
     - ``g_cache.u_cam.u_recip.s3_seed``
     - ``g_cache.u_cam.u_recip.s4_first`` (reciprocal, T × (2^32 + E))
   * - ``bw_dcache``
     - -180
     - ``g_cache.u_hash.feature_q``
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
``make synth-dcache`` at the default effort, after the FP library took its
deeper stages (adder four, multiplier three, multiply-add seven, converter
two, FP16 multiply-add still three). Every failing register-to-register path of
both units now lies inside ``bw_fp32_mul``, ``bw_fp16_mac``, ``bw_fp32_add`` or
``bw_fp32_recip``. The tap-cache lookup no longer fails, and the failing paths
of ``u_tag`` and ``u_lanes`` all start at ``job_cfg``, under the unit-alone
port budget. The same stages pass alone with 150 ps or more to spare (see the
arithmetic specification, section "Hardware notes"), but lose about 300 ps
inside these units in this fan-out based report. The layout estimate meets the
clock in both units, by 2 ps and 13 ps. Splitting the 24 by 24 product and the
reciprocal's last product over two stages is the remaining work.

The sampler's reference store holds two banks of 512 slices (1,024 by 512
bits), so that the next BILINEAR loads while the current one runs. The queue
behind the homography holds 64 taps, because every slice takes a homography
slot and the homography now takes about 45 cycles. With 32 slots ``make
perf-smp`` fell to 0.64 slices per cycle. The queue is a ``bw_ram_1r1w`` of 64
by 121 bits, so it takes two macros.

Layout
------

The layout build of ``bw_top`` is impractical in its present form. At
``MX_DIM=8`` and ``GGU_PIPES=8`` the units that do not scale with these
parameters still add up to about 1.7 million cells (``bw_smp``, ``bw_vec``,
``bw_spm``, ``bw_wr``, ``bw_dcache``), and the eight pipelines of ``bw_ggu``
add about 3.2 million more, together with the 56 scratchpad macros. That is far
past the 40,000 cells at which a layout is taken unit by unit.

To check ``syn/config.mk`` and the flow, we laid out ``bw_tile`` alone with
``pnr_run`` (``DESIGN_NAME=bw_tile`` and ``CORE_UTILIZATION=10``, because its
6,306 port bits need a die perimeter of at least 605 um):

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - standard cells after routing (without fill and taps)
     - 39,134
   * - cell area
     - 4,453 um2
   * - router DRC violations, antenna violations
     - 0, 0
   * - worst setup slack, WC
     - -97 ps (recovery of ``rst_n``), 5 endpoints
   * - worst hold slack, BC
     - -68 ps (removal of ``rst_n``), 2,698 endpoints
   * - worst register-to-register hold slack, BC
     - -29 ps (``tag_dest`` shift register)

Setup of the data paths is met at WC. The reset port fails recovery and
removal because its input delays do not allow for the clock tree, and hold
at BC still fails after the flow's repair. Both must be fixed in
``syn/bw_top.sdc`` and ``syn/config.mk`` before a unit layout can pass. The
equivalence check of the routed ``bw_tile`` netlist was started but its
result is not recorded here.

Not run
-------

* The full-size synthesis of ``bw_top`` did not finish. Two flat runs stopped
  at the memory limit described above. A third flat run was still in
  word-level optimization after 25 minutes with 6 GB in use, and a run with
  ``bw_mx_pe`` and ``bw_ggu_pipe`` kept as modules was killed without a
  message after about 15 minutes, most likely for lack of memory on a 24 GB
  machine that other jobs shared.
* ``bw_mx`` at full size was started twice with ``make synth-mx`` and
  stopped after about 25 minutes each, still in synthesis, on a machine
  shared with other runs. A third run with two threads, after the weight
  ring handshake, ended after about nine minutes in synthesis with a
  nonzero exit and no message and wrote no results. Only its layout size
  has a row. ``bw_ggu``
  as a whole was not synthesized alone, and ``bw_reg`` and the top-level
  glue have no figure at low effort.
* ``make pnr`` on ``bw_top`` was not run, for the reason given above.
* No gate-level simulation of a synthesized netlist was run.
