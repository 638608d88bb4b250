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
banks of 1,024 bits for each operand. The result queue of ``bw_ggu`` (``bw_ggu_queue``) goes through
``bw_ram_1r1w`` as two banks of 2,212 bits, one per entry parity, which stay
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
     - 59,028
     - 16,160
     - 8,933
     - +96
     - +205
     - +100
   * - ``bw_dma``
     - 152,123
     - 35,817
     - 43,772
     - +242
     - -6
     - +4
   * - ``bw_spm``
     - 286,445
     - 36,239
     - 194,185
     - +674
     - -45
     - +2
   * - ``bw_vec``
     - 998,096
     - 189,537
     - 157,256
     - -412
     - +266
     - -4
   * - ``bw_dcache``
     - 100,606
     - 14,640
     - 32,526
     - -290
     - -155
     - +41
   * - ``bw_tile``
     - 646,540
     - 74,754
     - 96,239
     - -3,331
     - -1,967
     - -2,243
   * - ``bw_wr``
     - 128,001
     - 35,451
     - 19,147
     - +209
     - -280
     - +36
   * - ``bw_smp``
     - 673,490
     - 132,208
     - 165,389
     - -460
     - -328
     - +35
   * - ``bw_ggu_pipe`` (one of 32)
     - 403,982
     - 20,120
     - 50,633
     - -7,552
     - -8,055
     - -6,789
   * - ``bw_mx`` at ``DIM=8``
     - 322,254
     - 61,878
     - 51,172
     - -355
     - +680
     - +5
   * - ``bw_mx_pe`` (one of 1,024)
     - 2,467
     - 441
     - 342
     - -61
     - +641
     - +0

The ``bw_mx`` row is the layout size, synthesized by ``synth_run`` on
``mx.f`` with ``DIM=8`` at medium effort and with the memory limit at the
default 4,096 bits, which it passes. Its area includes two macros (the
activation banks), because the weight banks of 4,096 bits stay in flops at
this size. Every failing register-to-register path of the row lies inside
``bw_fp32_mul``, ``bw_fp32_madd`` and ``bw_int32_to_fp32`` of the drain
(-354 ps) or inside ``bw_fp16_mac`` of the elements (-355 ps). The ``bw_mx_pe`` row is the element
alone, whose inputs now enter through its own operand registers.

The rows of ``bw_cmd``, ``bw_dma`` and ``bw_tile`` come from ``make
synth-cmd``, ``make synth-dma`` and ``make synth-tile`` at the default medium
effort. The worst input path of
``bw_dma`` (-6 ps) runs from ``fill_req_valid`` through the read arbitration
into the head register of a client's burst order, under the unit-alone port
budget.

The area of ``bw_spm`` includes its 56 macros (156,408 um2), and that of
``bw_dma`` its 8 macros (22,015 um2). ``bw_dma`` has four load engines, one per
stream, and a read buffer of 64 bursts, which together doubled its logic and
its macros.

Most of ``bw_tile`` is the soft-assignment engine of the L0 and L1 paths
(``bw_tile_saes``). It has ten probe lanes (``bw_tile_lane``), each with an
FP32 adder, multiplier, multiply-add, exponential and reciprocal and a
register file of 64 words, the 32-lane squared-distance datapath
(``bw_tile_dist``: 32 subtractions, 32 squares, a five-level adder tree and
the slice accumulator) and a copy of the Gaussian unit's extended-precision
position chain (``bw_tile_position``). The probe features (ten probes of up
to eight slices, 40,960 bits) are a ``bw_ram_1r1w``.

The lanes take one absorbed pixel at a time on a fixed schedule of about
75 + 9 |P| cycles, and only the feature distances of the next pixel overlap
it. ``make perf-tile`` measures the whole batches of 64 pixels of the unit
test (T = 16 and 32, 32 channels) with no backpressure:

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles per pixel
   * - Full
     - 3.0
   * - L0
     - 159.8
   * - L1
     - 155.9

An L0 or L1 EMIT therefore falls far short of the record rate of a Full
EMIT. Overlapping the pixels in the lanes is the remaining work.

The worst register-to-register path of ``bw_tile`` (-3,331 ps) is in its copy
of the E48 position chain (``u_position.u_extrinsic``), which takes one
extended multiply-add a cycle, as it does in ``bw_ggu_pipe``. The next is
the lane command (about -1,850 ps), which decodes the schedule step and the
probe count, selects the operands from the lane register file and starts the
multiplier in one cycle. The fix we plan is a register stage on the command
and one on the operands, with the schedule spaced by two more cycles. By the
synthesis tool's count the lane register files are about half of the unit's
gates.

The vector unit streams one beat a cycle through a chain of stages, each
with 32 FP32 lanes: three adds, three multiplies, the exponential, and the
reciprocal beside one root. It uses its own pipelined copies of the shared
adder (four stages), multiplier (three), exponential and root (seven each)
and reciprocal (eight), which give the same results bit for bit and are
compared with the shared units by ``make test-vec``. Every stage of the
chain carries 1,024 bits, and a stage that a step does not use delays them
in registers, so ``bw_vec`` holds about 190,000 register bits and is about
twice the size of the micro-programmed unit that it replaced (477,688
cells). Two paths still miss the clock. The sequencer decodes a beat,
checks its write range and reserves room in the write queue in one cycle,
and the reciprocal's refinement product (16 by 34 bits) sits in one stage.
The beat fields need a register stage ahead of the request register, and
the product needs to be split like the root's.

Failing paths
-------------

The row of ``bw_ggu_pipe`` comes from ``make synth-ggu-pipe``. The first
run gave 758,144 cells. Since then the nine dividers have become one
reciprocal (``bw_ggu_norm``, on the reciprocal that the sigmoid uses) and one
product a cycle (``bw_ggu_local``), the fixed-point widths have shrunk to
those of the arithmetic specification, the quaternion, scale and SH
coefficients enter their multipliers as 11-bit significands, and the
Wigner-D lanes are sized to the entries they compute (25 products of 41 by 41
bits a cycle instead of 48). The pipeline is still 2.7 times its budget of
150,000 cells, and its paths still miss the clock by about 7.5 ns.

The stages still hold whole sums of wide products in one cycle: the
quadratic forms and the degenerate test (``bw_ggu_quat``), three 41 by 41
products and their sum (``u_rot``, ``u_cov``), one 50 by 49 product
(``u_local``) and the recurrence sums of ``bw_ggu_wigner_lane``. The
extended-precision position chain (``u_backproj``, ``u_extrinsic``) has the
same shape. Because those paths are out of reach, synthesis relaxes its aim
for the whole pipeline, so every path of the pipeline shows a miss of about
the same size. Splitting the products into 24 by 24 bit steps over the 16
phases, with the operands in small register files, is the remaining work.

The worst register-to-register paths elsewhere, which do not depend on port
budgets:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start point
     - End point
   * - ``bw_smp``
     - -460
     - ``u_exec.u_dot...u_mac.u_add.s2_y``
     - ``u_exec.u_dot...u_add.s1_sum`` (FP32 add, first stage)
   * - ``bw_smp``
     - -417
     - ``u_exec.g_channel[*].u_mac10.s1_product``
     - ``u_exec.g_channel[*].u_mac10.u_add.s1_sum`` (FP16 multiply-add)
   * - ``bw_smp``
     - -388
     - ``u_homo.g_row[*].u_mul_x.s1_product``
     - ``u_homo.g_row[*].u_mul_x.s2_y`` (FP32 multiply, second stage)
   * - ``bw_smp``
     - -98
     - ``u_tag.t_set``
     - ``u_tag.last_use`` (tap-cache lookup)
   * - ``bw_vec``
     - -412
     - ``g_context[1].u_seq.step``
     - ``wq_reserved`` (beat decode, write range check and queue reservation)
   * - ``bw_vec``
     - -327
     - ``u_chain.g_recip[*].u_recip.s4b_seed``
     - ``u_chain.g_recip[*].u_recip.s5_value`` (refinement product)
   * - ``bw_dcache``
     - -290
     - ``g_cache.u_hash.u_dot...u_mac.u_add.s2_y``
     - ``g_cache.u_hash.u_dot...u_add.s1_sum`` (FP32 add, first stage)
   * - ``bw_dcache``
     - -257
     - ``g_cache.u_hash.table_q``
     - ``g_cache.u_hash.u_dot...u_mac.s1_product`` (FP16 multiply-add, first stage)
   * - ``bw_dcache``
     - -238
     - ``g_cache.u_cam.u_recip.s4_error``
     - ``g_cache.u_cam.u_recip.s5_value``
   * - ``bw_mx_pe``
     - -61
     - ``b_q`` operand register
     - ``u_mac.s1_product`` (FP16 product, first stage of ``bw_fp16_mac``)

Most of these lie in the shared FP32 units (``bw_fp32_add``,
``bw_fp32_mul``, ``bw_fp32_rsqrt``), so a fix there serves every unit.

The ``bw_smp`` and ``bw_dcache`` rows were taken with ``make synth-smp`` and
``make synth-dcache`` at the default effort. In both units every failing
register-to-register path lies inside ``bw_fp32_add``, ``bw_fp32_mul``,
``bw_fp16_mac`` or ``bw_fp32_recip``, except the tap-cache lookup of
``bw_smp`` (-98 ps). The sampler's reference store holds two banks of 512
slices (1,024 by 512 bits), so that the next BILINEAR loads while the current
one runs.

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
  shared with other runs. Only its layout size has a row. ``bw_ggu``
  as a whole was not synthesized alone, and ``bw_reg`` and the top-level
  glue have no figure at low effort.
* ``make pnr`` on ``bw_top`` was not run, for the reason given above.
* No gate-level simulation of a synthesized netlist was run.
