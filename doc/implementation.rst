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

Two arrays are written in the RTL as plain register arrays rather than
through the RAM wrappers, and synthesis builds both from flops:

* the activation buffer of ``bw_mx`` (``bw_mx_abuf``), which needs one read
  port for each of the ``DIM`` rows, holds 131,072 bits at full size and
  32,768 at the layout size;
* the result queue of ``bw_ggu`` (``bw_ggu_queue``) holds 4,424 bits.

The memory limit of synthesis is raised to 131,072 bits so that both are
accepted. At full size the activation buffer is about 40 percent of the
design's gates by the synthesis tool's own count.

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
     - 58,474
     - 16,144
     - 8,883
     - -249
     - -222
     - +7
   * - ``bw_dma``
     - 74,851
     - 18,384
     - 21,806
     - +51
     - +75
     - +2
   * - ``bw_spm``
     - 286,445
     - 36,239
     - 194,185
     - +674
     - -45
     - +2
   * - ``bw_vec``
     - 477,688
     - 37,097
     - 62,147
     - -485
     - +372
     - -55
   * - ``bw_dcache``
     - 103,053
     - 13,559
     - 32,575
     - -225
     - -235
     - -74
   * - ``bw_tile``
     - 21,756
     - 4,891
     - 3,096
     - +375
     - -373
     - -205
   * - ``bw_wr``
     - 128,001
     - 35,451
     - 19,147
     - +209
     - -280
     - +36
   * - ``bw_smp``
     - 647,607
     - 118,629
     - 138,260
     - -604
     - -348
     - +8
   * - ``bw_ggu_pipe`` (one of 32)
     - 758,144
     - 23,313
     - 97,200
     - -7,648
     - -7,787
     - -6,639
   * - ``bw_mx_pe`` (one of 1,024)
     - 2,611
     - 408
     - 351
     - -20
     - -139
     - +53

The area of ``bw_spm`` includes its 56 macros (156,408 um2).

Failing paths
-------------

In ``bw_ggu_pipe`` the quadratic forms and the degenerate test of the
quaternion (``bw_ggu_quat``) are computed in one cycle, between ``s1_row``
and ``s2_degenerate``, and miss the clock by about 7.6 ns. Because that path
is out of reach, synthesis relaxes the aim for the whole pipeline, so the
other paths of the pipeline (``u_extrinsic``, ``u_backproj``, ``u_cov``,
``u_div``, ``u_shrot``, ``u_rot``) show misses of the same size and must be
timed again once the quaternion stage is pipelined. One pipeline is also
about 758,000 cells, so the 32 pipelines of the full size come to about
24 million cells.

The worst register-to-register paths elsewhere, which do not depend on port
budgets:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start point
     - End point
   * - ``bw_smp``
     - -604
     - ``u_ctl.rb_len``
     - ``u_tap_queue`` macro write data (``wd_in``)
   * - ``bw_smp``
     - -500
     - ``u_exec.u_dot`` adder tree, level 2 ``s2_y``
     - ``u_exec.u_dot`` adder tree, level 3 ``s1_sum``
   * - ``bw_vec``
     - -485
     - ``op_a`` operand register
     - ``u_alu.g_lane[*].u_add.s1_sum`` (FP32 add, first stage)
   * - ``bw_vec``
     - -341
     - ``u_alu.g_lane[*].u_mul.s1_product``
     - ``u_alu.g_lane[*].u_mul.s2_y`` (FP32 multiply, second stage)
   * - ``bw_smp``
     - -440
     - ``u_exec.g_channel[*].u_mac11.u_add.s2_y``
     - ``u_exec.g_channel[*].u_rows.s1_sum``
   * - ``bw_cmd``
     - -249
     - ``u_issue.r_tag``
     - ``u_issue.pend_ring``
   * - ``bw_dcache``
     - -225
     - ``g_cache.u_cam.u_position.u_mul.s1_product``
     - ``g_cache.u_cam.u_position.u_mul.s2_y``
   * - ``bw_dcache``
     - -216
     - ``g_cache.u_hash.u_dot...u_add.s1_sum``
     - ``g_cache.u_hash.u_dot...u_add.s2_y``
   * - ``bw_vec``
     - -186
     - ``u_alu.u_rsqrt.s4_square``
     - ``u_alu.u_rsqrt.s5_value``
   * - ``bw_mx_pe``
     - -20
     - ``u_mac.u_add.s1_sum``
     - ``u_mac.u_add.s2_y``

Most of these lie in the shared FP32 units (``bw_fp32_add``,
``bw_fp32_mul``, ``bw_fp32_rsqrt``), so a fix there serves every unit.

Layout
------

The layout build of ``bw_top`` is impractical in its present form. At
``MX_DIM=8`` and ``GGU_PIPES=8`` the units that do not scale with these
parameters still add up to about 1.7 million cells (``bw_smp``, ``bw_vec``,
``bw_spm``, ``bw_wr``, ``bw_dcache``), and the eight pipelines of ``bw_ggu``
add about 6 million more, together with the 56 scratchpad macros. That is far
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
* ``bw_mx`` as a whole (with the 131,072-bit activation buffer) and ``bw_ggu``
  as a whole were not synthesized alone, and ``bw_reg`` and the top-level
  glue have no figure at low effort.
* ``make pnr`` on ``bw_top`` was not run, for the reason given above.
* No gate-level simulation of a synthesized netlist was run.
