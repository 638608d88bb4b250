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

The table was taken on the RTL of this release, with synthesis aiming at
0.88 of the period (``SYN_AIM``). Every slack is measured against 2,604 ps.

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
     - 12,776,728
     - 1,665,176
     - 1,755,995
     - -81
     - +291
     - +202
   * - ``bw_mx`` (1,024 elements)
     - 4,300,830
     - 734,467
     - 610,005
     - -294
     - +407
     - +166
   * - ``bw_vec``
     - 1,330,621
     - 220,642
     - 233,438
     - +231
     - +345
     - +292
   * - ``bw_tile``
     - 1,100,821
     - 160,468
     - 174,471
     - +95
     - +213
     - +307
   * - ``bw_smp``
     - 851,405
     - 165,901
     - 206,480
     - -27
     - -145
     - +164
   * - ``bw_spm``
     - 353,234
     - 39,019
     - 204,481
     - +791
     - -7
     - +33
   * - ``bw_dma``
     - 159,453
     - 38,149
     - 44,996
     - +376
     - +149
     - +118
   * - ``bw_wr``
     - 126,023
     - 35,484
     - 19,190
     - +352
     - +262
     - +252
   * - ``bw_dcache``
     - 136,722
     - 22,770
     - 37,701
     - +139
     - +29
     - +158
   * - ``bw_cmd``
     - 59,702
     - 16,269
     - 9,063
     - +234
     - +300
     - +314
   * - ``bw_reg``
     - 20,781
     - 5,726
     - 3,486
     - +974
     - +132
     - +316
   * - ``bw_top`` glue
     - 15
     - 0
     - 0
     - none
     - none
     - +318
   * - Whole block
     - 21,003,527
     - 3,094,290
     - 3,270,012
     - -558
     - -382
     - +33

The ``bw_ggu`` row was taken again with ``make synth-part-ggu`` (the
``bw_ggu`` part of ``make synth``) after the changes below, and the total
row is still the sum of the ``make synth`` run before them. In that run the worst
path of the block (-558 ps) ran from the dispatcher's record head
(``u_core.meta_head``) into the first stage of every pipeline
(``s1_negated_logit``), a broadcast to 32 pipelines that the pipeline alone
does not see, and the input paths ended in ``u_core.view`` from ``job_cfg``
(-382 ps). We changed two things:

* the dispatcher now hands an accepted pair of items to a dispatch register,
  of which each group of eight pipelines reads its own copy, and the
  pipelines take it one enabled cycle later (``make perf-ggu`` still gives
  2.001 Gaussians per cycle at the unit's ports);
* ``job_cfg`` is registered as it enters, and the conversion of the view
  rotation to fixed point, which missed by 481 ps from those registers, is
  split into an aligning shift and one add that rounds and applies the sign.

The next run met the clock from the inputs (+334 ps) and to the outputs
(+284 ps). Its worst register-to-register path (-48 ps, 20.9 ns of total
negative slack) lay inside the pipelines, in the sum stage of a
``bw_ggu_mul`` of band 2 (``u_mul.partials`` to ``u_mul.y``), which the same
pipeline RTL met alone (+165 ps in ``make synth-ggu-pipe``). That stage
adds the six partial products and propagates the carry in one cycle. The
run was stopped by the kernel for lack of memory while it wrote its last
reports, so its input-to-output group and endpoint listing are missing.

The sum stage of ``bw_ggu_mul`` is now a 3:2 tree (``bw_csa_tree``) and a
prefix add (``bw_prefix_add``), written out, with the same results
(``make test-ggu``, 18,002 checks). The row above is the run that followed,
on the RTL of this release. No sum stage of ``bw_ggu_mul`` fails any more,
but the unit misses by 81 ps register to register (27.9 ns of total
negative slack), on other stages of the pipelines and one stage outside
them:

.. list-table::
   :header-rows: 1

   * - Path
     - Worst (ps)
     - What the stage holds
   * - ``u_local.factor`` to ``u_local.u_mul.partials``
     - -81
     - the products of operand pieces of a 50 by 49 product, each with its
       carry-propagate add
   * - ``u_shrot.g_sum[*]``, shift to ``low_sum`` and ``op_d`` to
       ``product``
     - -65
     - a shift and an add, and a 41 by 12 SH product and its add
   * - ``u_add.s4_y`` to ``u_recip.s1_seed``
     - -56
     - leading zeros, normalizing shift and seed table of the reciprocal
   * - ``u_core.g_view[*].u_view``, ``s1_sign`` to ``s2_y``
     - -56
     - the add that rounds the view rotation and applies its sign
   * - ``g_sh23.u_band3.g_lane[*].u_lane.g_scale[*].u_high.partials``
     - -41
     - the products of pieces of a constant product

Every pipeline path in the table is a stage that holds more than one step
of the stage rule, and most of these groups had failed before, with other
figures, in runs of the pipeline alone (see the failing paths below). The
run peaked at 4.8 GB with 216 s of processor time and wrote every report.
The pipeline alone meets the clock by 190 ps on this RTL (``make
synth-ggu-pipe``) with 396,498 cells, against 381,217 in the run before the
sums were written out.

In the ``make synth`` run ``bw_mx`` at full size missed by 294 ps in the third
stage of the elements' ``bw_fp16_mac``, as at the layout size, and its drain
by 274 ps. On the RTL of this release its part meets the clock by 50 ps
(``make synth-part-mx``, see the units below). In the same ``make synth``
run ``bw_smp`` missed by 27 ps in the same stage of its matching-cost
multiply-adds and by 145 ps from an input, and ``bw_spm`` by 7 ps from input
to output, while ``bw_vec``, ``bw_tile``, ``bw_dma``, ``bw_wr``,
``bw_dcache``, ``bw_cmd`` and ``bw_reg`` met the clock.

The glue has no registers. With the units as black boxes none of its paths
is timed, and its estimate only counts the nets between the units.

``make synth`` ran from start to end in one call, at ``-j2`` with two threads
a part, in 24 minutes beside other work. ``bw_ggu`` peaks at 4.3 GB in
synthesis and reached 7 GB in its timing reports after the changes above. Its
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
     - 59,999
     - 16,306
     - 9,085
     - +243
     - +549
     - +316
   * - ``bw_reg``
     - 20,732
     - 5,727
     - 3,483
     - +1,044
     - +150
     - +318
   * - ``bw_dma``
     - 159,998
     - 38,149
     - 44,995
     - +155
     - +42
     - -14
   * - ``bw_spm``
     - 351,570
     - 39,019
     - 204,466
     - +620
     - -68
     - +8
   * - ``bw_ggu_backproj``
     - 11,176
     - 1,363
     - 1,458
     - +125
     - +134
     - +243
   * - ``bw_ggu_extrinsic``
     - 12,502
     - 1,435
     - 1,628
     - +212
     - +220
     - +290
   * - ``bw_vec``
     - 1,333,556
     - 220,642
     - 233,684
     - +244
     - +152
     - +325
   * - ``bw_dcache``
     - 137,692
     - 23,489
     - 37,948
     - +143
     - +49
     - +135
   * - ``bw_tile``
     - 1,103,541
     - 160,468
     - 174,668
     - +168
     - +112
     - +279
   * - ``bw_wr``
     - 128,059
     - 35,484
     - 19,171
     - +219
     - -78
     - +39
   * - ``bw_smp``
     - 837,039
     - 170,781
     - 207,099
     - +124
     - +84
     - +190
   * - ``bw_ggu_pipe`` (one of 32)
     - 396,498
     - 50,215
     - 53,946
     - +190
     - +360
     - +328
   * - ``bw_mx`` at ``DIM=8``
     - 453,050
     - 83,078
     - 67,776
     - +26
     - +728
     - +293
   * - ``bw_mx`` at ``DIM=32``
     - 4,480,326
     - 783,864
     - 634,464
     - +50
     - +824
     - +231
   * - ``bw_mx_pe`` (one of 1,024)
     - 3,806
     - 645
     - 513
     - +257
     - +670
     - +370
   * - ``bw_fp32_fma``
     - 4,940
     - 375
     - 605
     - +278
     - +172
     - +339

The rows of ``bw_dcache``, ``bw_smp``, ``bw_vec``, ``bw_ggu_pipe``,
``bw_ggu_backproj``, ``bw_ggu_extrinsic``, ``bw_mx`` at ``DIM=8`` and
``DIM=32``, ``bw_mx_pe``, ``bw_tile`` and ``bw_fp32_fma`` were taken last,
with synthesis aiming at 0.88 of the period (``SYN_AIM``). Their slacks are still measured
against 2,604 ps. Without the aim the tool judged each path by its own layout
estimate, which had room, and left chained adders and unbuffered fan-out
that its report then failed. With it, ``bw_dcache``, ``bw_vec``,
``bw_ggu_pipe``, ``bw_ggu_backproj`` and ``bw_ggu_extrinsic`` meet the clock
register to register, for at most 3 percent more cells. ``bw_mx`` at ``DIM=8`` had missed by 172 ps with the aim, from the
normalizing count of ``bw_fp16_mac`` to its result in the elements, and now
meets the clock (+26 ps, in the add of the elements' second stage) after the
changes described below. The
other rows were taken at the full period, and the paragraphs below describe
those runs, the ``bw_mx`` run at the full period included (-340 ps).

The ``bw_reg`` row was taken with ``make synth-reg`` and the synthesis aim,
after BUSY moved into the register block. The BUSY register is the one
register it has more than its part of the whole-block table, which was
synthesized before that change. Its worst input path runs from the counter
events (``perf_inc``) into the performance counters under the unit-alone
port budget.

The ``bw_smp`` row was taken with ``make synth-smp`` after the channels
moved into ``bw_smp_channels``, at high effort, which the Makefile sets for
that target. The unit meets the clock on every path. Its worst
register-to-register path (+124 ps) lies in the third stage of a multiply-add
with an addend (``u_mac11``, ``u_core.s2_zeros`` to ``u_core.s3_y``), which
holds the normalizing shift, the window select and the rounding increment.
The worst input path (+84 ps) runs from ``wnote_dram_base`` through the end
address of the write note into ``u_ctl.inval_pending``. The run took 868 s
of processor time on four threads and peaked at 4.7 GB. At the default
medium effort the same RTL gave 870,273 cells, -14 ps in the same stage of
``u_mac10`` (one endpoint) and -5 ps on the same input path. Before the
channels moved, a medium-effort run had given 872,064 cells and +42 ps in
that stage, so the stage sits within the spread between runs. ``make
synth`` builds its sampler part at medium effort, so that part can show
the miss.

An earlier run on this release, before the exponent difference of
``bw_fp32_fma`` was written out (see the ``bw_mx`` rows below), met the
clock on every path: +81 ps register to register in the same stage, +61 ps
from an input and +188 ps in the estimate, with 871,943 cells. The change
does not touch that stage, so the stage sits within the spread between runs
and is not fixed. The stage would lose its increment if every multiply-add
of a row left its rounding to the next operation, as the elements of
``bw_mx`` do: ``u_mac00`` and ``u_mac01`` to ``u_mac10`` and ``u_mac11``,
and those two to a rounding stage of their own ahead of the row add (one
more cycle of ``T_SMP``). That change was not made in this release.
Before ``bw_fp16_mac_core`` brought the window exponents and the copies of
the count to this stage, it missed by 80 ps on 34 endpoints.

Earlier runs of ``bw_smp`` registered the job fields at the unit's input,
because without that register the unit missed by 70 ps from ``job_cfg``
through the sample address into the write data of its output queue. The
``bw_dcache`` row was taken with ``make synth-dcache``, with the signature
ring in one single-port RAM, which leaves the unit seven macros. It was taken
again after the commit queue was made to hold 256 commits and the unit gained
the ``fault_pending`` input, under which it takes and drops every commit.
Its worst register-to-register path (+143 ps) runs in the hash's dot product,
from the normalizing count to the result of a ``bw_fp16_mac``
(``u_core.s2_zeros`` to ``u_core.s3_y``). Its worst input path (+49 ps) runs
from ``commit_depth`` into the seed of the reciprocal under the unit-alone
port budget. Before these changes the same paths were at +208 ps and +24 ps
(then from ``job_cfg`` into the entry ranks), with 134,733 cells.

The ``bw_mx`` row at ``DIM=8`` is the layout size, from ``make
synth-mx-dim8`` at medium effort and with the memory limit at the default
4,096 bits, which it passes. Three changes to the elements took it from
-172 ps to +26 ps with values unchanged (``make test-mx`` and the top-level
MAC-array cases):

* The rounding increment of the FP16 sum is left to the next multiply-add of
  the same sum and made by the drain at the end (see the arithmetic notes).
  Stage 3 then holds the shift and the window select only. A run with this
  change alone gave -40 ps on 63 endpoints, from the normalizing count through
  the shifter and a chain of full adders that synthesis built for the
  exponent after the window select.
* The exponent of each of the three windows and its overflow flag are now
  formed from registered copies of the top exponent beside the shifter, so
  only a select follows the shift, and each half of the kept shifter bits has
  its own copy of the count.
* The accumulator register is cleared a cycle ahead of a slot's first
  operands, from the issue's read stage, in place of a select in front of
  stage 1. In a ``DIM=32`` run before this change that select was the worst
  path (-213 ps).

The element grew from 3,605 to 3,806 cells and from 599 to 645 registers
alone (``make synth-mx-pe``), and the whole unit at ``DIM=8`` by 4 percent
in cells. The earlier history of this row follows. It was taken again after ``bw_fp16_mac`` stopped
shifting its multiplier operand. Before that change the worst path (-535 ps)
ran from an element's operand register (``u_pe.a_q``) into the first stage of
the multiply-add, where each operand bit drove 50 partial-product gates
behind the shift. Now the first and second stages of the elements pass, and
the worst path (-340 ps, 497 failing endpoints) runs from the normalizing
count (``u_mac.s2_zeros``) through the shifter and the rounding increment to
``u_mac.s3_y``. The report counts the count's fan-out of about 80 pins from
unbuffered inverters (550 ps), and synthesis built the increment as a chain
of about 20 gates because its own layout estimate had room for it (+64 ps for the
whole unit). A second attempt gave each quarter of the shifter its own copy
of the count and rounded the three windows side by side. The fan-out delay
fell to 270 ps, but synthesis chained the three increments instead, and the
unit gave -352 ps with 449,210 cells and 1,550 failing endpoints, so the
first structure was kept. The remaining misses of the drain lie inside
shared operators (the second stage of ``bw_fp32_fma``, -204 ps, and the
first stage of ``bw_int32_to_fp32``, -170 ps). The figures that follow
describe the run before the retimed operators. Its area includes two macros (the activation
banks), because the weight banks of 4,096 bits stay in flops at this size.
Every failing register-to-register path lies inside a shared FP block: the
second stage of ``bw_fp16_mac`` in the elements (-387 ps, a shift decode of
high fan-out ahead of a 25-bit add), the first stage of ``bw_fp32_mul`` in
the drain (-262 ps, the whole 24x24 product in one stage) and the second
stage of ``bw_fp32_fma`` in the drain (-233 ps). The element paths moved
between -237 and -387 ps over three runs in which the element's RTL did not
change. The drain now
registers its ReLU result and its FP16 result, because the narrowing and the
write queue behind the scale and bias stage had failed by 382 ps at full size.
The operand registers of every element are kept apart in synthesis, because
joining the equal registers of a row had made one register drive the whole
row.

The drain rounds a score by sigma_d (or multiplies by one) on ``bw_fp32_mul``
and then applies scale and bias on one ``bw_fp32_fma`` per lane, which is
three cycles shorter than the unfused multiply-add. Every lane keeps its own
register of that factor (``lane_factor``). With one register for all lanes
the factor drove the partial products of every lane, and that path was the
worst of the drain (-335 ps). It no longer fails, and the layout estimate
(+6 ps) now ends in the first product stage of ``bw_fp32_mul``.

The row at ``DIM=32`` is ``make synth-part-mx``, the part of ``make synth``,
with the element kept so that it is built once for its 1,024 places. It was
run with ``SYN_EXTRA_mx=endpoints=2000``, because a listing of every failing
endpoint had taken an earlier run past the memory of the shared machine.
Every path meets the clock. The worst register-to-register path (+50 ps) is
the carry-propagate add in the second stage of one lane's ``bw_fp32_fma``
(``s1_addend`` to ``s2_magnitude``). The run peaked at 2.5 GB, with 234 s of
processor time in synthesis.

Before the last two changes the drain missed on a few endpoints, and each
run of the part moved the miss to another lane:

.. list-table::
   :header-rows: 1

   * - RTL
     - Worst (ps)
     - Failing endpoints
     - Where
   * - before the changes below
     - -5
     - 3
     - count register of the integer conversion in two lanes, from the
       lane's sign bit through its complement and the leading-zero count,
       and the first stage of one lane's ``bw_fp32_fma`` (-1 ps)
   * - count on the differences of neighbouring bits
     - -25
     - 32
     - first stage of ``bw_fp32_fma`` in two lanes, from the exponent of the
       product operand through the exponent difference into the alignment of
       the addend
   * - with the exponent difference written out
     - -39
     - 4
     - count register of the conversion in one lane, whose sign bit drove
       32 complement gates and an inverter with 36 loads (570 ps) ahead of
       the count
   * - with the complement behind the count register
     - +50
     - 0
     - none

The changes, each bit-identical (``make test-common``, ``make test-mx``,
the unit tests of the other users of ``bw_fp32_fma`` and ``make
test-top-cases``):

* With its count stage (``SHIFT_STAGE``), ``bw_int32_to_fp32`` counts the
  leading zeros of ~a on the differences of neighbouring bits of a, which
  give the same count, and registers a itself. The complement is formed
  behind the count register, in front of the shift, so the sign bit of a
  lane drives a few loads ahead of the count. Only the drain uses this
  stage.
* ``bw_fp32_fma`` forms the exponent difference of its first stage as a
  3:2 tree and a prefix add, written out, because synthesis had built it as
  a chain of about twelve full adders ahead of the shift decode. This
  changes every user of the operator.

The drain had missed by 274 ps in the whole-block run, in the first stage of
the integer conversion (``bw_int32_to_fp32``) of 15 of its 32 lanes. The
sign bit of a lane drove 33 loads and its inverse 48, and the count drove
about 50 shifter inputs per bit, each unbuffered before repair. The drain
alone at ``DIM=32`` met the clock (+63 ps), so the miss comes with the size of
the whole unit. The drain's conversions now register their count ahead of
the shift (``SHIFT_STAGE``, one cycle more in the drain), and the values are
unchanged. In the run of ``make synth-part-mx`` that followed this change
alone, the elements still missed (-213 ps, from ``first_q`` through the select
of the accumulator into the alignment of c), and that run was stopped for
lack of memory while it listed the failing endpoints. We timed its netlist
again with the synthesis tool, path by path into the drain: the worst
conversion path had +39 ps and the worst drain path -5 ps, in the first stage
of ``bw_fp32_fma``. Nets that synthesis leaves to the layout to buffer (the
stage enable ``advance`` of the drain and the factor select of its
multipliers) are timed unbuffered in such a re-timing, so they were left out
of those figures. The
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
  second add. The anticipated count is a tree of two-way selects, and each
  ten-bit slice of the magnitude select reads its own register of the
  subtract flag;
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
the RTL the worst register-to-register path was the anticipation's
leading-zero count in stage 2, at +133 ps in the report and +214 ps in the
estimate. The worst input path (-193 ps) ran from the exponent of ``a``
into the alignment shifter under the unit-alone port budget, and most of its
loss was the unbuffered fan-out of the shift amount.

Inside units that place many of these operators, stage 2 still missed:
``bw_dcache`` by 177 ps and ``bw_vec`` by up to 131 ps, from the subtract
flag of stage 1 (``s1_subtract``), which drove all 78 bits of the magnitude
select and the anticipation. With eight copies of the flag, one per slice of
the select and marked to be kept apart in synthesis, the worst path of
``make synth-dcache`` moved to the anticipation itself (-151 ps, from
``s1_addend`` to ``s2_zeros``), because synthesis had built the count of 79
bits as a chain. The count is now written out as a tree of two-way selects,
and no path of the multiply-add fails in ``make synth-dcache``. Alone
(``make synth-fp32-fma``, without the synthesis aim) the operator had 4,946
cells, 375 registers and 607 um2, its worst register-to-register path was
+307 ps (in the magnitude select), the worst input path -125 ps (the same
alignment path) and the estimate +14 ps.

The exponent difference of stage 1 is now a 3:2 tree and a prefix add,
written out, because synthesis had built it as a chain of full adders ahead
of the shift decode (see the ``bw_mx`` rows above). The row above is ``make
synth-fp32-fma`` on this RTL, with the synthesis aim. The input path from
the exponent of ``a`` now meets the clock (+172 ps), the worst
register-to-register path is the add of stage 2 (+278 ps), and the estimate
has +339 ps.

The rows of ``bw_cmd``, ``bw_dma`` and ``bw_tile`` come from ``make
synth-cmd``, ``make synth-dma`` and ``make synth-tile`` at the default medium
effort. The ``bw_cmd`` row was taken again after decode gained the commit rule
and the read-write overlap check. Both sit in the second decode stage and
compare registered sums, because a range end and its compare in series would
not fit the first. The worst register-to-register path (+243 ps, +173 ps
before) runs from the system-memory base of the second stage through the sum
of its range end into the issue queue. The unit grew by 294 cells and 37
registers. The ``bw_dma`` row was taken after each load engine's queue of runs
in flight grew from four to eight entries, and again after the scratchpad lane
moved into ``bw_dma_lane``. Before that move the unit had 160,082 cells, its
worst input path (-28 ps) ran from ``fill_req_valid`` through the read
arbitration into the head register of a client's burst order, and its
estimate was -7 ps. After it, the estimate (-14 ps) is the combinational path
from ``fill_req_valid`` through the fill queue's ready and the read
arbitration to ``fetch_req_ready``, which the report times at -196 ps (-15 ps
before the move). Both budgets of that path are the unit-alone port budgets.

The area of ``bw_spm`` includes its 56 macros (156,408 um2), and that of
``bw_dma`` its 8 macros (22,015 um2). ``bw_dma`` has four load engines, one per
stream, and a read buffer of 64 bursts, which together doubled its logic and
its macros. The row of ``bw_spm`` is from ``make synth-part-spm``, with the
15 lanes that ``bw_top`` gives it at every size, after the arbiter change
described under "Layout". The row of ``bw_wr`` is from the synthesis step of
``make pnr-wr``, after the pixel-table change described there. Its worst
input path (-78 ps before repair) runs from ``wr_in_kind[1]`` into
``chunk_beat``, where synthesis shares one adder among the three beat sums,
and the routed layout meets it. Both rows were taken at the full period,
before synthesis aimed inside the clock (``SYN_AIM``).

The rows of ``bw_ggu_backproj`` and ``bw_ggu_extrinsic``, the two halves of
the extended-precision position chain, come from ``make synth-ggu-chain``.
Each half has one ``bw_ggu_efma``, which takes an operand set every cycle and
hands the rounded E48 result to its consumer five cycles later
(``BW_GGU_EFMA_LAT``). Its stages are the 24 by 48 product reduced to
carry-save form beside the exponent arithmetic, the carry-propagate add of
the product and the shift onto the 128-bit window (the addend is complemented
there for a subtraction), the signed sum (p + c or p - c beside c - p), the
normalizing shift, and the rounding. The product and the sign decision used
to sit in front of the adders of their stages. The rounding to FP32 is one
module (``bw_ggu_e48_round``) shared by the extrinsic half and the
pipeline's position chain. In the tile scheduler the back-projection uses phases 0 to 15 of
its chain and the extrinsics phases 0 to 13, two of them for the rounding to
FP32. The Gaussian pipeline runs both halves on one multiply-add
(``bw_ggu_position``, see below).

The chain missed the clock by about 90 to 130 ps (and by 3,331 ps in
``bw_tile`` as one multiply-add a cycle), mostly on the path from the phase
through the operand select into the multiplier. With the select of the first
operands taken from registers, the back-projection misses by 31 ps between
registers and the extrinsics meet the clock, and both meet the layout
estimate. Their worst paths then started at the inputs (the pixel and the
camera rotation), which carry the unit-alone port budget and come from
registers in the tile scheduler. A sixth stage in the multiply-add would give
it margin, but then the three dependent steps of the back-projection no
longer fit one 16-cycle stage.

In ``bw_tile`` the same multiply-add missed by 412 ps, from the signs of
stage 2 through the select of the addend into the stage 3 adder. The
multiply-add now complements the addend at the end of stage 2, reduces its
product to carry-save form in stage 1, decides the sign of the sum in stage
4 from registered flags and decodes the rounding carry from the kept bits.
Over four runs of ``make synth-ggu-chain`` during these changes the
back-projection missed by 12 to 83 ps and the extrinsics by 30 to 79 ps
between registers, the worst path lying in the 130-bit add of stage 3 or in
the rounding of stage 5, and both halves met the layout estimate in every run
(by 1 to 72 ps). The path from the signs of stage 2 is gone from the failing
paths. The last of those runs, at the full period, gave -83 ps for the
back-projection and -30 ps for the extrinsics. The rows above are from
``make synth-ggu-chain`` on the same RTL with synthesis aiming at 0.88 of the
period, and both halves now meet the clock between registers and from their
inputs. ``make synth-tile`` was not run on this multiply-add here.

``bw_tile`` keeps the addresses of the current operation, the queue-row
coordinates and the writer beats, and hands the rest to modules of their
own: the sequencer of the four PATH operations (``bw_tile_sequencer``), the
scratchpad lane with its arbiter, read tags and gather write queue
(``bw_tile_port``), the clipped geometry, tile index and first slot of
PATH.BEGIN (``bw_tile_geometry``), the probe set and pixel queue
(``bw_tile_queue``), and the L0 and L1 emission side (``bw_tile_sparse``),
which reads the probe and pixel features and holds the soft-assignment
engine (``bw_tile_saes``).

The lane sends every request from registers. A request that the lane takes
from the sequencer waits in its output register until the scratchpad
accepts it, so the pixel queue and the band arithmetic end at that register
and not at ``spm_req_valid``. A read counts as in flight from the cycle the
lane takes it, which adds one cycle to each read, and only a gather read
needs room in the write queue for its data. An operation retires only once
a write held in the lane has gone to the scratchpad, because the scoreboard
releases its ranges at retirement. The engine is most of the unit.
Its tile-level program (tile constants on a fused multiply-add and a
reciprocal, probe offsets, representatives and their read-out) is
``bw_tile_program``. Absorbed pixels stream through the engine in stages,
and a new pixel enters every frame of F cycles, where

  F = max(S max(\|P\|, L_add), \|P\| + 2, ceil((\|P\| - 1) L_fma / 4) + 1, ceil(L_chain / 2), max(9, L_fma + 3))

with S = C/32, L_add and L_fma the latencies of the shared FP32 adder and
fused multiply-add, and L_chain the back-projection half of the position
chain plus two cycles. The stages are the 32-lane distance datapath
(``bw_tile_dist``), the kernel, the scan for the minimum of z, the shifted
exponential, the serial sum of k and its reciprocal, the weights with the
scan for the winner, the serial sum of the interpolated depth, the position
chains (``bw_tile_position``) and the moments. The first level of the
distance tree squares the even lane of each pair on a multiplier and fuses
the square of the odd lane into it, with the odd lane held in registers for
the multiplier's latency. Each of the ten probe lanes (``bw_tile_lane``) has
its own multiplier and fused multiply-add for the kernel, an adder and the
exponential for the shifted kernel and a multiplier for the weights. The
scaled spatial term needs only the pixel's coordinates, so the multiplier
forms it when the pixel enters and it waits in a ring of eight for the
pixel's distance. The kernel then fuses the feature term into it and adds
the L1 offset on the same fused operator as e times one, which rounds like
an add, so the kernel takes two fused operations after the distance. The
moments run on the lane's adder, multiplier and fused multiply-add, which
also run the tile-level program,
and the mixing products have a fused multiply-add of their own. The first
moments are added on the fused operator as t times one, which gives the same
bits as the add of the specification, so the adder only takes the offsets
and the weight sum and the nine moment products of a pixel follow each other
on the fused operator. Every lane operator takes its operands from a
register of its own. Each serial sum has four engines (``bw_tile_fold``) on
a fused multiply-add that take the pixels in turn. The sum of k takes each k
times one, and the interpolated depth starts at the rounded product of
probe 0 and fuses r times the depth of every further probe, reading each
lane's r before the next pixel's weight replaces it. Two position chains
take the pixels in turn, and each back-projects one pixel while the
extrinsics of the one before run on a copy of its results. The pixel
features are double-buffered, so the next pixel's slices arrive while the
current one is fed to the distance datapath.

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
     - 14.6
   * - L1, T = 16 and 32, C = 32
     - 10 and 12
     - 14.1
   * - L0, T = 32, C = 64
     - 20
     - 23.8
   * - L1, T = 16, C = 128
     - 32
     - 35.6

With the present latencies (adder 4, multiply 4, fused multiply-add 4,
back-projection phases 0 to 15) the lanes take a pixel every \|P\| S cycles
whenever \|P\| S is at least \|P\| + 2, which is C = 64 and up at every T.
At C = 32 the frame is the two scans over the probes (\|P\| + 2, so 10 at
T = 16 and 12 at T = 32), or the moment stage and half the span of a
position chain (10 at T = 8). The moment stage needs the nine fused
moment operations, and also the multiply latency plus six cycles, because
the last second moment (Q_22) reads the offset delta_2 a lane multiply
after its product did and the next pixel's offsets must not land before
that read. ``bw_tile_saes`` derives this span from the library latencies.
A batch also ends with the latency from its last pixel's entry to that
pixel's alias (about 200 cycles), because the batch's flush must follow its
aliases, and this adds about three cycles per pixel. The serial sums in probe order are the largest part of it. An L0 or
L1 EMIT at 32 channels therefore takes about 4.8 times as long per pixel as
a Full EMIT, and the record rate of a Full tile is not reached.

The ``bw_tile`` row is from ``make synth-tile`` on the RTL of this
release, with synthesis aiming at 0.88 of the period. It meets the clock
(+168 ps register to register, worst in the rounding of the extrinsic half
of a position chain, +112 ps from ``job_cfg`` and +279 ps by the estimate).
The run before it, after the extended multiply-add of the position chain
was retimed and the FP32 operators were changed, met the clock by 95 ps
(worst in the seed stage of a lane's reciprocal), and the gather loop no
longer failed. The run before that, at the full period and before
those two changes, is described next. It was taken on the RTL with the
registered lane requests, the sequencer in its own module and the queue
flags compared per candidate head. Its worst register-to-register path
(-347 ps) runs from the operand registers of the back-projection half of a
position chain into the first stage of its extended multiply-add
(``g_chain[0].u_position.u_backproj.u_fma``), and the extrinsic half
follows at -298 ps. The library operators behind the lanes miss by up to
293 ps (the second stage of a subtracting fused multiply-add, the seed stage
of the reciprocal from an operand register of its own, the second stage of
the multipliers). The scheduler's own logic fails on the gather loop: from
the queue position through the band arithmetic, the read request and its
take in the lane, back to the queue's past-the-tile flag (-314 ps), to the
lane's write queue (-288 ps) and to the enables of the lane's output
registers (-208 ps), with 566 endpoints in all, and to the sequencer's
state at -106 ps. The register that selects the forwarded slice sum of
the distance datapath misses by 233 ps into the first stage of its adder.
A run on the RTL before the queue change gave -341 ps worst, -127 ps on the
same loop and -30 ps in the estimate, and the library paths moved by up to
150 ps between runs. Requests leave the lane from registers, so the layout
estimate no longer fails on ``spm_req_valid`` (-141 ps before), and its
worst path (-38 ps) lies inside a multiplier of the distance datapath. The
lane's output register adds one cycle to each read, and a Full EMIT takes
3.1 cycles per pixel instead of 3.0, because each group of 16 depths waits
that cycle. The fused multiply-adds
of the distance pairs, the kernels, the serial sums and the scalar
constants, and the ring of spatial terms, took the unit from 906,463 to
985,504 cells.

The vector unit streams one beat a cycle through a chain of stages, each
with 32 FP32 lanes: a fused multiply-add, the exponential, an add, the
reciprocal beside one root, a multiply and a second fused multiply-add, all of
them the shared blocks. The second multiply-add is also the accumulator adder.
It takes the accumulator, read from its RAM a cycle ahead, as its addend, so
every sum of products fuses each product into its lane. The chain takes 37
cycles. Every stage of the chain carries 1,024 bits, and a stage
that a step does not use delays them in registers. Beats that use no stage
and accumulate nothing leave by a short path beside the chain. The 32
accumulators of 1,024 bits are a RAM, and the eight step sequencers, the
result queue (64 entries of 1,103 bits, a RAM) and the commit queue (32
entries of 83 bits) come on top, so ``bw_vec`` holds about 219,000 register
bits and 1.32 million cells (``make synth-vec``). The ``bw_vec`` row of the
whole-block table above is from before this change.

Before this change the operand selects in front of the exponential and the
first two multipliers ended in the first product stage of those blocks
(-237, -67 and -56 ps), and the selection of a beat among the sequencers
missed by 49 ps. We took the unit's own logic out of those paths:

* The operands of the first multiply-add are selected ahead of its input
  registers, and the hypothesis index now arrives beside the read data. A step
  with no first multiply or add runs x times one plus -0 there, so the
  exponential reads the multiply-add alone, and a step with no product in the
  multiplier multiplies by one, so the last multiply-add reads the multiplier
  alone.
* The operands of the multiplier and of the last multiply-add come from
  registers loaded a cycle ahead, and the selects that remain are kept as one
  register per lane. The select of the multiplier's first operand (the
  reciprocal, the root or the bypass) is kept as one register per byte of
  each lane, because with one per lane it drove 32 bits and missed by 65 ps
  into the multiplier's first stage. Only the accumulator lanes reach the last multiply-add
  straight from the RAM, through one select.
* Each step sequencer offers its next beat from registers and runs its
  counters one beat ahead. The range limits and pixel counts that a beat is
  checked against are registered once per operation, the word offset and
  first pixel of a slot are kept in registers, and the accumulator spacing is
  read from one registered bit per slot, so the pick among the sequencers
  sees neither the step decode nor the address adders. The abort input gates
  the registered run state only, because through the pick it had reached the
  sequencer counters (-311 ps under the unit-alone port budget).

After these changes no failing register-to-register path started or ended
in the unit's own logic. Every failing path lay inside a shared block: the
second stage of the four-stage multiplier (-200 ps), a late stage of the
exponential (-189 ps), the root (-147 ps), the second stage of the fused
multiply-add (-131 ps in the last multiply-add, -117 ps in the first) and the
last stage of the reciprocal (-119 ps). The retimed library's carry-save
operators took the unit from 1.07 to 1.31 million cells. The run before that
library was merged had failed by 394 ps, in the second stage of the earlier
fused multiply-add.

We then changed the shared operators (see FP operators below) and took
``make synth-vec`` three times:

* With the carry-save adds written out as prefix trees and the copies of the
  multiply-add's subtract flag, the unit failed by 66 ps in 20 endpoints:
  the multiplier's product add, which synthesis had turned back into a
  48-bit chain of full adders, the multiplier's operand select
  (``m2_recip`` into ``u_mul.s1_norm_exp``, -65 ps) and the root's stage 5
  (-4 ps). No path of the exponential, the reciprocal or the multiply-add
  failed.
* With the multiplier's add split into halves and the operand select held
  as one register per byte, the unit failed by 15 ps in one endpoint, the
  root's stage 5 (``u_rsqrt.s4_square_sum`` to ``u_rsqrt.s5_factor``), and
  from an input by 16 ps (``spmw_req_ready`` into the address of the result
  queue's RAM, under the unit-alone port budget).
* With the root's stage 5 picking between two sums by the carry of the low
  half, the unit met the clock. The worst register-to-register path
  (+54 ps) lay in the exponential's stage 6, the worst input path (+27 ps)
  was the same path from ``spmw_req_ready``, and the layout estimate met the
  clock with 66 ps to spare.

Between runs of the same flow on nearly the same RTL these figures moved by
up to 200 ps, so a margin of 54 ps may not hold in every run. Every run
above was taken at the default (medium) effort, with synthesis aiming at the
clock itself.

The row above was taken again with ``make synth-vec`` on the RTL of this
release, with synthesis aiming at 0.88 of the period and with the exponent
difference of ``bw_fp32_fma`` written out. The unit meets the clock by
244 ps register to register, still in the exponential's stage 6, and by
152 ps from an input, on the same path from ``spmw_req_ready``. The layout
estimate meets the clock with 325 ps to spare.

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

The schedule is in the Gaussian conversion specification. With the present
latencies (exponential 9, add 4, reciprocal 6) the sigmoid ends in phase 3 of
stage 2, where it is written directly.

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
brought it to 353,766. At ideal clocks its register-to-register paths missed
by up to 381 ps (the partial products of ``u_cov.u_scaled``, whose squared
scale drove every piece, then the SH rotation sums and the band 2 group
sums), and the paths from ``phase`` by up to 494 ps, through the operand
select of the extrinsic multiply-add into its first stage.

We then moved the position chain onto one multiply-add and took the phase
decodes and the widest fan-outs off those paths:

* stage 1 and stage 2 share one ``bw_ggu_efma`` (``bw_ggu_position``)
  instead of one each, in fifteen issue slots of the sixteen phases (table
  below);
* every operand of the multiply-add is loaded into a register in the phase
  before its slot, and the slot is decoded a phase ahead into a one-hot
  register, so neither the phase nor an operand select stands in front of the
  multiplier, and the pixel x of the first slot is taken from the input at
  the stage shift;
* the exponential takes the widened and negated logit from a register loaded
  at the stage shift, and the seed slot of the norm, which selects the
  operand of the shared reciprocal, is a register in four copies;
* the covariance holds four copies of each squared scale and of each doubled
  exponent shift, each driving a quarter of its product pieces or of its
  shifter, the SH rotation three copies of each exponent shift, the world
  rotation two copies of each B operand (one per piece of G), and the
  Wigner-D lanes two copies of their product selects and negations (one per
  half of the product bits) and of each truncated group sum (one per piece
  of its constant).

The two halves of the position chain that the tile scheduler keeps
(``bw_ggu_backproj`` and ``bw_ggu_extrinsic``) now also take the select of
their first operands from registers, decoded from the phase of the next
enabled cycle.

The results are bit-identical (``make test-ggu``, 17,641 checks), because
every multiply-add takes the same operands in the same order.

We also tried a ``bw_ggu_mul`` in the form of the stage rule, with radix-4
Booth rows reduced to carry-save form in the first cycle and one add in the
second. With plain partial-product rows it gave 381,777 cells, with Booth
rows 358,142 cells and -319 ps, and with the final add split at half width
364,809 cells and -307 ps, the adds of 65 to 105 bits being the slowest
paths of each run, against 346,821 cells and -175 ps with the multiplier of
operand pieces on nearly the same RTL. It was bit-exact against random
products but larger and not faster, so ``bw_ggu_mul`` keeps its partial
products of operand pieces.

``bw_ggu_mul`` therefore breaks the stage rule in both of its stages. The
first forms each product of operand pieces together with its
carry-propagate add, and the second reduces up to nine shifted products and
adds them over 65 to 105 bits. A form that keeps to the rule needs at least
one more cycle for every wide product, and the schedule of the pipeline was
not rebuilt for it.

``make synth-ggu-pipe`` then gave 354,905 cells and 46,928 registers. The
layout estimate met the clock with 40 ps to spare. At ideal clocks the paths
from ports met it by 355 ps, and the register-to-register paths missed by up
to 200 ps, on 493 endpoints with a total negative slack of -21,594 ps. Before
the copies of the truncated sums and of the SH shifts, which added 7,773
cells, the worst path was a truncated band 3 group sum driving its constant
products (-341 ps). Between runs on nearly the same RTL the worst path moved
by up to 180 ps, so the groups below matter more than the single figure:

.. list-table::
   :header-rows: 1

   * - Path
     - Worst (ps)
     - What the stage holds
   * - ``u_shrot.g_sum[*].product``
     - -200
     - a 41 by 12 SH product and its add
   * - ``u_position.u_fma.s1_*``
     - -177
     - the 24 by 24 products of the shared multiply-add, from registers
   * - ``u_cov.total``
     - -140
     - the exponent shift and the sum of three products
   * - inside ``bw_fp32_exp`` and ``bw_fp32_recip``
     - -131
     - the library operators of the sigmoid
   * - ``g_sh23.u_band3.g_lane[*]``, ``g_sh23.u_band2.g_lane[*]``
     - -122
     - a group sum of up to eleven products, and the sum of the constant
       products
   * - ``g_sh23.u_band2.g_product[*]``, ``g_sh23.u_band3.g_product[*]``
     - -122
     - the sum of the partial products of a 41 by 41 product
   * - ``u_cov`` rounding
     - -114
     - the leading-zero count and alignment of a 166-bit sum
   * - ``u_shrot.g_sum[*]`` sums
     - -84
     - four shifted products in one sum
   * - ``u_rot.g_product[*]``
     - -78
     - partial products of R = G B

Every remaining miss was a stage that holds a reduction and its
carry-propagate add, a shift and an add, or a product and its add.

On the RTL of this release, with the library changes merged since, the same
target gave 367,464 cells, 47,537 registers and -260 ps on 769 endpoints.
Most failing paths then started at a register with a fan-out of 40 to 70
(the covariance shift, an SH factor, an operand of a shared Wigner-D
product), whose buffering took 500 to 800 ps before the first gate of the
datapath. We made these changes, each bit-exact (``make test-ggu``):

* the extended multiply-add reduces its product to carry-save form in stage
  1 and adds it in stage 2, complements the addend for a subtraction at the
  end of stage 2, and has no select behind its rounding increment;
* the operands of the shared band 2 and band 3 products and of R have three
  and two copies, one per piece of the other operand (``ACOPIES`` and
  ``BCOPIES`` of ``bw_ggu_mul``), the covariance shift has twelve copies and
  every SH factor a second copy for the low half of its D entry;
* the covariance registers its three shifted terms ahead of their sum, so it
  takes ten cycles, and its last entry passes straight to the next stage at
  the shift;
* the Newton step of the reciprocal norm runs its two products on the
  multiplier of B in phases 11 and 14 of stage 1, in which B issues nothing,
  so two multipliers (49 by 26 and 26 by 50) and the rho stage register go;
* the SH rotation keeps one alignment per colour. The FP16 coefficient is
  rounded from the FP32 sum rounded to odd, which gives the same bits
  because FP32 keeps 13 more bits, so the second 84-bit alignment goes;
* the E48 to FP32 rounding of the position is one module
  (``bw_ggu_e48_round``) for the pipeline and the extrinsic half of the tile
  scheduler.

The runs, each of ``make synth-ggu-pipe`` (slack register to register at
ideal clocks, estimate from the layout estimate):

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Registers
     - Worst (ps)
     - Failing endpoints
     - Estimate (ps)
   * - start of this round
     - 367,464
     - 47,537
     - -260
     - 769
     - +25
   * - multiply-add, covariance shift and SH factor copies, one copy set
       of the band products
     - 376,901
     - 48,605
     - -133
     - 36
     - +78
   * - with copies of the R operands and twelve shift copies
     - 381,952
     - 50,338
     - -155
     - 168
     - +6
   * - with the Newton step on B, one SH alignment and both copy sets of
       the band products
     - 377,843
     - 49,895
     - -141
     - 278
     - +12
   * - with the covariance shift registered
     - 377,841
     - 50,359
     - -99
     - 96
     - -6
   * - with the shifted covariance terms registered in carry-save form
     - 376,943
     - 50,194
     - -81
     - 119
     - +32
   * - with the sign and the rounding carry of the multiply-add moved (the
       final RTL)
     - 376,501
     - 50,197
     - -120
     - 206
     - +31

Changes far from a path moved its slack by up to 100 ps between these runs
(the quaternion squares went from -25 to -95 ps, and the form select of B
from meeting to -122 ps, with no change in either), so only the groups of
paths below are meaningful. The last two runs differ only inside the
multiply-add of the position chain, yet the SH products moved from -81 to
-120 ps. On the final RTL the paths from ports meet the clock by 221 ps, and
the register-to-register paths miss by up to 120 ps with a total negative
slack of -6,301 ps. These figures were taken without the synthesis margin
inside the clock:

.. list-table::
   :header-rows: 1

   * - Path
     - Worst (ps)
     - What the stage holds
   * - ``u_shrot.g_sum[*].product``
     - -120
     - a 41 by 12 SH product and its add
   * - ``u_shrot.g_sum[*]`` sums
     - -107
     - four shifted products in one sum
   * - ``u_cov`` rounding
     - -96
     - the leading-zero count of a 166-bit sum
   * - ``g_sh23.u_band2.g_lane[*]`` and ``g_sh23.u_band3.g_lane[*]``
     - -87
     - the partial products of a lane constant and their sum, and the sum
       of the constant products
   * - ``u_rot.g_product[*]`` and ``u_local.u_mul``
     - -79
     - partial products of R and of B
   * - ``u_cov.total``
     - -68
     - the carry-propagate add of a 166-bit sum
   * - ``g_sh23.u_band2.g_product[*]``
     - -43
     - the sum of the partial products of a shared 41 by 41 product

The remaining misses are still stages that hold a shift and an add (the SH
rotation sums), a product and its add (the partial products of operand
pieces, the lane constants), or a select and a four-operand add (the form of
B). Closing them needs one more cycle in the SH rotation, the lanes and B,
which moves the band and SH rotation phases that the stage loads depend on.

The split below was taken before this round and was not taken again. One
pipeline split as follows, from ``make synth-ggu-pipe
SYN_KEEP="bw_ggu_mul bw_ggu_position bw_ggu_quat bw_ggu_norm bw_ggu_local
bw_ggu_rot bw_ggu_cov bw_ggu_wigner bw_ggu_wigner_lane bw_ggu_shrot
bw_fp32_exp bw_fp32_add bw_fp32_recip"``, whose per-module figures add up to
366,841 cells because the kept boundaries stop some optimization:

.. list-table::
   :header-rows: 1

   * - Part
     - Modules
     - Cells
     - Registers
   * - wide multipliers (48)
     - ``bw_ggu_mul``: 17 of 41 by 41 (band 2 and 3), 22 of 41 by 24 or
       25 (lane constants), 3 of 41 by 41 (R), 3 of 82 by 23 (Sigma), 1 of
       50 by 49 (B), 2 of the Newton step
     - 160,584
     - 12,047
   * - operand selects and tables
     - ``bw_ggu_wigner`` without lanes and products, ``bw_ggu_rot``,
       ``bw_ggu_local``, ``bw_ggu_norm`` and ``bw_ggu_quat`` (ten 11 by 11
       products with their shifts) without their ``bw_ggu_mul``
     - 40,940
     - 6,876
   * - group sums and rounding
     - ``bw_ggu_wigner_lane`` without products (six lanes), ``bw_ggu_shrot``
       (21 products of 41 by 12 and the three colour sums)
     - 80,505
     - 7,732
   * - FP32-class set
     - ``bw_ggu_position`` (the shared multiply-add), ``bw_ggu_cov`` without
       its products, ``bw_fp32_exp``, ``bw_fp32_add`` and ``bw_fp32_recip``
     - 34,022
     - 3,837
   * - stage registers and control
     - ``bw_ggu_pipe`` itself (stage data, SH loads, valids)
     - 50,790
     - 16,683

The largest parts of the SH chain, synthesized alone before this round so
that their timing is not hidden behind the worst path of the pipeline (not
taken again on the final RTL):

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
     - 113,273
     - 10,812
     - -61
     - +28
   * - SH rotation (``bw_ggu_shrot``, with the FP32 copies)
     - ``make synth-ggu-shrot``
     - 54,972
     - 5,419
     - -161
     - -38

The budget is 300,000 cells, and the pipeline is 76,501 over it on the
final RTL, 9,037 more than at the start of this round. The run that added
the Newton step on the multiplier of B, the single SH alignment and the
second copy set of the band products was 4,109 cells smaller than the one
before it, and the copies, the carry-save product of the multiply-add and
the registered covariance terms account for the growth. Of the other ways to share operators over the interval, R (three
41 by 41 products in phases 0 to 8) and Sigma (phases 0 to 5) overlap in
time, and band 2 and band 3 issue in every phase of their own stages, so
merging them needs a joint schedule of both bands that the table generator
does not make. These parts of the fold are not built:

* Sigma and the sigmoid on the multiply-add of the position chain. Sigma is
  rounded once from the exact sum of three 105-bit products, which a
  multiply-add that rounds to 48 bits at each step does not give, so it
  keeps its own three 82 by 23 products and its own rounding. The
  exponential and the reciprocal of the sigmoid are table and Newton blocks
  of the common library, and only its add (1,211 cells) could move into the
  free slot of phase 15;
* the constants K applied by shifts and adds or folded into tables (they
  are 41-bit operands of 41 by 48 products, each split into a 41 by 24 and
  a 41 by 25 product, read from the lane tables).

The constants are irrational and differ from entry to entry, so shifts and
adds do not help, and they can be folded into a table only if the
specification moves the truncation of U, V' and W' behind the constant,
which changes every D entry. The multipliers alone are 160,584 cells and the
stage registers and control 50,790, so the budget needs fewer or narrower
multipliers, which the fraction widths of the SH target do not allow at the
present schedule.

The multipliers and the library operators issue in these phases of the stage
their Gaussian is in (a result is written a fixed latency after its issue, as
the Gaussian conversion specification gives):

.. list-table::
   :header-rows: 1

   * - Operators
     - Stage
     - Phases
   * - ten 11 by 11 (quaternion), exponential
     - 1
     - 0
   * - shared reciprocal
     - 1
     - 3 (norm seed), 13 (sigmoid sum)
   * - Newton step, on the multiplier of B
     - 1
     - 11 and 14
   * - position multiply-add, 24 by 48
     - 1 and 2
     - stage 1: x and y chains in 0, 1, 5, 6, 10 and 11, the u_i in 12 to
       14; stage 2: the v_i in 2 to 4 and the w_i in 7 to 9; 15 free
   * - B, 50 by 49
     - 2
     - one entry a phase, entries 0 to 8
   * - R, three 41 by 41
     - 3
     - 0 to 8
   * - band 2, six 41 by 41
     - 4
     - 0 to 14, the first three also R_ik R_jk of Sigma in 0 to 5
   * - Sigma, three 82 by 23 and three 11 by 11
     - 4
     - 0 to 5
   * - band 2 constants, three pairs
     - 4
     - 4 after each issue
   * - band 3, eleven 41 by 41
     - 5 and 6
     - 7 to 15, then 0 to 5
   * - band 3 constants, eight pairs
     - 5 and 6
     - 4 after each issue
   * - SH rotation, 21 of 41 by 12
     - 6 and 7
     - 14 and 15, then 0 to 12

The ``bw_tile`` row was taken again after the lane requests were
registered (see the paragraphs on the tile scheduler above). Before that
change its worst path (-412 ps) lay inside the fused multiply-add of the
extrinsic half of a position chain (``u_position.u_extrinsic.u_fma``, from
the sign of stage 2 to stage 3), and the estimate missed by 141 ps on the
``spm_req_valid`` output.

The table below was taken before the retimed operators were merged, so its
``bw_smp``, ``bw_vec`` and ``bw_dcache`` rows are out of date (see the rows
of the units table).
The worst register-to-register paths elsewhere, which do not depend on port
budgets:

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack (ps)
     - Start point
     - End point
   * - ``bw_smp``
     - -358
     - ``u_homo.u_comp_u.s4_y``
     - ``u_homo.g_weight[*].u_mul.s1_product`` (24 by 24 product, first stage of ``bw_fp32_mul``)
   * - ``bw_smp``
     - -297
     - ``u_homo.u_recip.s1_seed``
     - ``u_homo.u_recip.s2_error`` (reciprocal, the error product alone)
   * - ``bw_smp``
     - -260
     - ``u_exec.g_channel[*].u_mac10.s1_shift``
     - ``u_exec.g_channel[*].u_mac10.s2_near_mag`` (FP16 multiply-add, near path)
   * - ``bw_vec``
     - -200
     - ``u_chain.u_m2.g_lane[*].u_mul.s1_product_sum``
     - ``u_chain.u_m2.g_lane[*].u_mul.s2_product`` (multiplier, second stage)
   * - ``bw_vec``
     - -189
     - ``u_chain.g_exp[*].u_exp.s7_refined_sum``
     - ``u_chain.g_exp[*].u_exp.s8_half_up`` (exponential, refinement)
   * - ``bw_vec``
     - -147
     - ``u_chain.u_rsqrt.s2_product_sum``
     - ``u_chain.u_rsqrt.s3_error`` (root, error product)
   * - ``bw_dcache``
     - -115
     - ``g_cache.u_hash.feature_q``
     - ``g_cache.u_hash.u_dot...u_mac.s1_product`` (FP16 product, first stage)
   * - ``bw_dcache``
     - -115
     - ``g_cache.u_cam.u_recip.s2_error``
     - ``g_cache.u_cam.u_recip.s3_seed_error`` (reciprocal, T × R product alone)
   * - ``bw_dcache``
     - -48
     - ``g_cache.u_cam.u_position.s1_addend``
     - ``g_cache.u_cam.u_position.s2_zeros`` (fused multiply-add, second stage)
   * - ``bw_mx`` (``DIM=8``)
     - -387
     - ``u_issue.u_array...u_pe.u_mac.s1_shift``
     - ``u_issue.u_array...u_pe.u_mac.s2_near_mag`` (FP16 multiply-add, second stage)
   * - ``bw_mx`` (``DIM=8``)
     - -262
     - ``u_drain.s0_value``
     - ``u_drain.g_mul[*].u_mul.s1_product`` (FP32 multiply, first stage)
   * - ``bw_mx`` (``DIM=8``)
     - -233
     - ``u_drain.g_fma[*].u_fma.s1_addend``
     - ``u_drain.g_fma[*].u_fma.s2_zeros`` (fused multiply-add, second stage)

Most of these lie in the shared FP32 units (``bw_fp32_add``,
``bw_fp32_mul``, ``bw_fp16_mac``, ``bw_fp32_recip``), so a fix there serves
every unit.

The ``bw_smp`` and ``bw_dcache`` rows were taken with ``make synth-smp`` and
``make synth-dcache`` at the default effort, after the homography and the
committed position moved to ``bw_fp32_fma``. The ``bw_dcache`` and ``bw_smp`` rows were taken
again on the final RTL of this release, with the retimed operators. The
``bw_smp`` row was taken once more after ``bw_fp16_mac`` stopped shifting its
multiplier operand. Before that change its worst path (-223 ps) lay between
the second and third stages of an FP16 multiply-add of the matching cost
(``u_exec.g_channel[*].u_mac11``). It still does, now from the normalizing
count to the rounded result (``u_mac11.s2_zeros`` to ``u_mac11.s3_y``, -368 ps,
and -356 ps in ``u_mac10``), as in the MAC array. The unit lost 40,697 cells
with the smaller multiply-add. The worst
path of ``bw_dcache`` (-177 ps) ran from the subtract flag of the
fused multiply-add's first stage (``u_position.s1_subtract``) into the
leading-zero count of its second stage, the same fan-out that ``make
synth-vec`` reported, while alone the operator met the clock with +133 ps.
After the subtract flag was copied per slice and the count written as a
tree (see the fused multiply-add below), ``make synth-dcache`` gave the
``bw_dcache`` row above. Its only failing register-to-register paths now lie
in the first stage of the hash's FP16 multiply-adds, from ``table_q`` to
``u_mac.s1_sum`` (-73 ps) and ``u_mac.s1_carry`` (-44 ps), taken before
``bw_fp16_mac`` stopped shifting its operand. No path of an FP32
operator fails. Its failing input paths (-463 ps) start at ``job_cfg`` and
``commit_depth`` under the unit-alone port budget.
The retimed operators are larger, so ``bw_smp`` had grown from 697,170 to
872,516 cells. Every failing register-to-register
path of both units lies inside a shared FP operator (``bw_fp32_mul``,
``bw_fp16_mac``, ``bw_fp32_add``, ``bw_fp32_recip``, ``bw_fp32_fma``). The
failing paths from inputs start at ``job_cfg`` or ``commit_depth``, under the
unit-alone port budget.

The tap-cache tags had paths of their own from the lookup set (``t_set``)
through the hit, the miss pick and the victim to every slot of the tables.
When the tags had two ways, the LRU bit missed by 30 ps, and with only that
bit written a cycle late the same lookup missed by up to 140 ps into the
pending, zero and key tables and by 91 ps into the fill queue. The lookup
therefore writes an allocation into the slot tables and the LRU state a cycle
after it (``upd_*``, ``rank_pend``), and a lookup of the same set in the next
cycle reads the pending line and the moved ranks through a bypass, so every
lookup sees the tables as before. A fill request waits a cycle in a register
in front of its queue. The line addresses and range checks of all four groups
are formed beside the lookup, which only selects among them, and the region
word is added behind that register.

The tags of each bank group are now sixteen sets of eight ways (``bw_smp_tagset``),
with a 3-bit LRU rank per way and a pin flag per slot (``line_pinned``) kept
beside the pin counts, so the victim choice reads one bit per way rather than
an 11-bit count. The set is ``(x + 4 y + 3 p) mod 16`` of the line column
``x``, the line row ``y`` and the plane ``p`` (view and slice), so the twelve
planes of one position and the neighbouring lines of a sweep land in
different sets. The regions of 64 and 128 words use two and four ways of one
set. Together with the alternating hypothesis direction of consecutive
operations, this took the hashed row of ``make perf-smp`` from 0.776 to 0.912
slices per cycle. The other rows give 0.959, 0.958, 0.520 and 0.982.
The ``bw_smp`` row of the units table was taken on the eight-way tags (see
above).

Through the top level (``make perf-smp-top``, four full sweeps of 8 by 8
blocks, 200 cycles of latency) the case first placed its 4,096-word tap-cache
region at word 1,024, so slots 96 to 127 of every group lay in the weight
banks. There the bank is the word within the line, and the four lanes of a
tap often meet in one bank. The eight-way tags spread the lines evenly over
the sets, so sets 12 to 15, a quarter of all lines, sat in the weight banks,
where the two-way tags had put only the planes with view-slice 6 and 7 (two of
twelve). That run took 420,598 busy cycles (0.935, 1,169 read bursts) against
404,600 (0.972, 1,454 bursts) with the two-way tags. Counters bound into the
sampler for these runs (not kept in the project) show the tap-queue head
waiting 19,562 cycles on refused scratchpad reads against 2,476, nearly all of
them refused because another sampler lane held the bank, while the waits on
fills were 3,492 and 4,582 cycles. With the region at word 0, wholly in the
feature banks, the eight-way tags take 402,467 busy cycles (0.977) and the
two-way tags 403,261 (0.975), every byte equal to the model. The tags
therefore cost nothing once the region keeps to the bank groups, and the case
now places it there, with the reference words in the weight banks. These
runs were taken at ``MX_DIM=8`` in the team simulator. The first of them gave
the same 420,598 busy cycles as the full-size run of ``make perf-smp-top``,
which now gives 0.977 (393,216 slices in 402,467 busy cycles, 1,169 read
bursts) with every byte equal to the model.

These misses come from the difference between the two timing models, not from
the depth of the stages. Synthesis sizes each stage against its own layout
estimate, which meets the clock in both units (by 30 ps and 68 ps), and builds carry chains as
ripple adders wherever that estimate allows. The fan-out based report then
times the same chains about 10 percent slower. Splitting a stage only moves
the miss. After the reciprocal's last product and add were split, its worst
path became the bare T × R product (-174 ps in ``bw_smp``), and a trial that
moved the adder's alignment into its first stage made that stage the worst
path of ``bw_dcache`` (-286 ps), so the trial was not kept. Alone, the three
table-based functions reported -88 ps (reciprocal), -89 ps (root) and -62 ps
(exponential) on stages that held one product each, before their products
were registered in carry-save form (see FP operators below). A trial synthesis of
``bw_dcache`` that aimed 12 percent inside the clock met every
register-to-register path (+13 ps) for 0.25 percent more area. That setting
would go into the synthesis script and has not been adopted.

The sampler's reference store holds two banks of 512 slices (1,024 by 512
bits), so that the next BILINEAR loads while the current one runs. The bank
also travels with each tap as the operation's name, so the next operation's
taps can follow the current one's into the pipeline. The queue behind the
homography holds 64 taps, because every slice takes a homography slot and the
homography takes 41 cycles at the present operator latencies (a multiply, a
fused multiply-add, an add and a second fused multiply-add per row, then the
reciprocal, the two products of the division, the floor and the weights).
With 32 slots and the former latency of 45 cycles ``make perf-smp`` fell to
0.64 slices per cycle. It is a ``bw_ram_1r1w`` of 64 by 122 bits, so it takes two
macros. The tap queue holds 1,024 entries of 137 bits in eight macros (two copies
of four, as in every macro-backed ``bw_ram_1r1w``). With 512
entries the sample row of ``make perf-smp`` ran at 0.889 slices per cycle,
and with 1,024 at 0.962. The unit holds 32 macros in all.

The homography marks a tap as zero when ``q_2 > 0`` is false, when ``u`` or
``w`` is NaN, or when either has a magnitude of 2^15 or more. The floor keeps
17 bits, which is enough for every map but not for such a tap. A zero tap
needs no line, so it causes no fill and no range violation. Its weights are
cleared at the FP16 weight register. Weights formed from a cut floor or a
non-finite position reach infinity or NaN for magnitudes of 2^17 and above,
and would turn the zero neighbours into NaN.

FP operators
~~~~~~~~~~~~

Every product in the library operators is reduced to carry-save form by a
tree of 3:2 compressors (``bw_mul_csa`` over ``bw_csa_tree``) and registered
as a pair of words. The add of the pair is done in the next stage, together
with the terms that follow it, so no stage holds a product and its
carry-propagate add. Left as a plain sum, these adds met the clock when
each operator was synthesized alone, but inside ``bw_vec``, which places
hundreds of them, synthesis built them as carry chains that met its own
layout estimate and missed the clock in its timing report by up to 200 ps.
The refinement adds of the reciprocal and the exponential, the error add of
the root and the near subtract of the adder are now a parallel-prefix carry
tree written out in ``bw_prefix_add``. Synthesis still turned that tree into
a 48-bit chain of full adders in the multiplier of ``bw_vec`` (-66 ps), so
the multiplier adds its pair in two halves instead (see below).
The operators and their stages:

* ``bw_fp32_mul``: reduction; the add of the lower 24 bits and of the upper
  24 bits with and without the lower carry; the pick of the upper half and
  the normalizing shift; rounding. This is the only latency that changed
  (from 3 to 4 cycles). The unfused multiply-add
  that followed it has left the library, because every multiply followed by
  an add is now one ``bw_fp32_fma``.
* ``bw_fp32_add``: a near path for differences of operands whose exponents
  differ by at most one, and a far path for everything else. The far path
  aligns in stage 2, adds in stage 3 and rounds with at most a one-bit shift
  in stage 4. The near path subtracts exactly in stage 2 and normalizes in
  stage 3.
* ``bw_fp16_mac``: the stages of ``bw_fp32_fma`` in a 74-bit window, with
  its last two stages joined. Stage 1 reduces the 11 by 11 product of the raw
  significands to carry-save form beside the exponent difference and the
  alignment of c, so the product is never shifted. Stage 2 merges the three
  words and adds them with and without a carry-in, beside a leading-zero
  anticipation whose count is a tree of pairs. Stage 3 shifts by that count,
  corrects it by one bit either way and rounds with one increment. Only the
  27 bits from the lowest guard bit up leave the shifter, and the bits under
  them reach the sticky bit through a mask that has its own copy of the count.
* ``bw_fp32_recip``, ``bw_fp32_rsqrt``, ``bw_fp32_exp``: each product of the
  algorithm has its own reduction stage. The reciprocal and the exponential
  multiply the parts of their exact carry-save squares as rows, with the carry
  out of the lower parts as one more row, so the square needs no add. Their
  refined values always have their leading one at the same bit, so half an ulp
  is added as a row of the last product, also for a subnormal result, and the
  last stage only selects the rounded bits. The root keeps its separate
  rounding stage.
* ``bw_int32_to_fp32``: the count, the normalizing shift of the complement
  and the rounding add with half an ulp, in two stages.

Each operator is synthesized alone with the common library by ``make
synth-fp-<name>`` (``make synth-fp`` runs the seven), with the script and
constraints of ``make synth`` at medium effort. The inputs of an operator
alone are ports with the 40 percent budget of the block's ports, so its first
stage is timed from an input. In every unit the operands come from a
register.

.. list-table::
   :header-rows: 1

   * - Operator
     - Latency
     - Cells
     - Registers
     - Area (um2)
     - Worst register to register (ps)
     - Worst from an input (ps)
     - Estimate (ps)
     - Target
   * - ``bw_fp32_mul``
     - 4
     - 3,457
     - 330
     - 450
     - +890
     - -47
     - +14
     - ``synth-fp-mul``
   * - ``bw_fp32_add``
     - 4
     - 1,650
     - 270
     - 218
     - +558
     - +102
     - +191
     - ``synth-fp-add``
   * - ``bw_fp16_mac``
     - 3
     - 2,834
     - 286
     - 346
     - +109
     - -96
     - +46
     - ``synth-fp-mac``
   * - ``bw_fp32_recip``
     - 6
     - 6,339
     - 515
     - 828
     - +424
     - -97
     - +48
     - ``synth-fp-recip``
   * - ``bw_fp32_rsqrt``
     - 8
     - 7,290
     - 617
     - 940
     - +45
     - -144
     - +33
     - ``synth-fp-rsqrt``
   * - ``bw_fp32_exp``
     - 9
     - 11,646
     - 1,013
     - 1,539
     - +176
     - +252
     - +196
     - ``synth-fp-exp``
   * - ``bw_int32_to_fp32``
     - 2
     - 675
     - 107
     - 89
     - +422
     - +32
     - +42
     - ``synth-fp-i2f``

The worst register-to-register path of each operator:

.. list-table::
   :header-rows: 1

   * - Operator
     - Start point
     - End point
   * - ``bw_fp32_mul``
     - ``s2_zeros``
     - ``s3_exp`` (normalizing shift)
   * - ``bw_fp32_add``
     - ``s2_near_difference``
     - ``s3_near_value`` (near normalize)
   * - ``bw_fp16_mac``
     - ``s2_zeros``
     - ``s3_y`` (normalizing shift and rounding)
   * - ``bw_fp32_recip``
     - ``s5_refined_carry``
     - ``s6_y`` (refinement add and rounding select)
   * - ``bw_fp32_rsqrt``
     - ``s4_square_carry``
     - ``s5_factor`` (correction factor)
   * - ``bw_fp32_exp``
     - ``s5_table_sum``
     - ``s6_table`` (table value add)
   * - ``bw_int32_to_fp32``
     - ``s1_negate_one``
     - ``s2_y`` (rounding add)

The failing input paths of ``bw_fp16_mac``, ``bw_fp32_recip`` and
``bw_fp32_rsqrt`` run through the first stage, which holds the exponent
difference and the alignment of c in the multiply-add, and the leading-zero
count and the shift of the significand ahead of the seed table in the
reciprocal and the root.
The failing input path of ``bw_fp32_mul`` (-47 ps) runs from the exponent of
``a`` through the operand leading-zero counts into ``s1_norm_exp``. Its first
stage did not change, and it met with +92 ps in the run before. Each miss is
far smaller than the input delay of 1,042 ps that the budget puts in front of
the stage.

The rows of the multiplier, the adder, the reciprocal, the root and the
exponential were taken again after their adds changed. In that run the root
missed by 6 ps in stage 5, whose add of the upper halves of the square waited
for the carry out of the lower half. The stage now forms the factor with and
without that carry and picks one, and the root meets the clock with +45 ps.

Two operators needed more than one attempt. The first version of
``bw_fp32_exp`` applied the sign of the scaled operand in its second stage
(-87 ps, the complement feeding a 60-bit add of three words). With the
complement and the bias merged in stage 1, the same 60-bit add still missed
(-43 ps), because synthesis built it as a carry chain that just met its own
estimate, and the rounding stage with its subnormal shift missed by 70 ps.
Splitting the add into halves, with the upper half for both carries, and
rounding by selecting bits gave +89 ps. ``bw_fp16_mac`` first missed in its
second stage (-28 ps, a four-word add), and again after the merge moved into
stage 1 (-36 ps). The halves of the add then gave +209 ps. That version
shifted the multiplier operand ahead of its reduction and missed by 535 ps in
the MAC array, so the product now stays in place and c alone is aligned (see
the ``bw_mx`` rows). Stage 3 first missed by 66 ps alone, because synthesis
chained the rounding increment and the count drove the whole shifter. Keeping
only the rounding bits of the shifter, a masked sticky bit and a tree for the
anticipation's count gave +109 ps. Wide adds elsewhere
(48 bits in ``bw_fp32_mul``, 50 and 53 bits in the reciprocal and the root)
are left whole, since they meet the clock.

Stage contents that go beyond the rule of one reduction, one add or one shift:

* the first stage of the reciprocal and the root holds the leading-zero count,
  the normalizing shift and the seed table;
* the last stage of ``bw_fp16_mac`` in the sampler and the depth cache shifts
  by the anticipated count and then rounds with a 23-bit increment. Three
  stages leave no room for a rounding stage of its own. In the MAC-array
  elements the increment is left to the first stage of the next multiply-add
  of the same sum, and the drain makes the last one (see the arithmetic
  notes). Their last stage then holds the shift and the window select only,
  and their first stage the increment of c (24 bits) ahead of its alignment
  shift, beside the product reduction;
* the last stage of the reciprocal adds the refinement pair and selects the
  rounded bits, and the second stage of the integer conversion does the same
  with its magnitude.

Layout
------

The whole block at the layout size (``MX_DIM=8``, ``GGU_PIPES=8``) is
millions of cells. The units that do not scale with these parameters add up
to about 1.7 million (``bw_smp``, ``bw_vec``, ``bw_spm``, ``bw_wr``,
``bw_dcache``), and the eight Gaussian pipelines to about 4.5 million more.
That is far past the 40,000 cells at which a layout is taken unit by unit, so
``make pnr`` lays out each unit of ``bw_top`` on its own, from the one
``syn/config.mk`` and ``syn/bw_top.sdc``:

* ``make pnr-<unit>`` synthesizes the unit at the parameters that ``bw_top``
  gives it at the layout size, runs the flow to the final layout, and proves
  the routed netlist equal to the RTL. The units are ``reg``, ``cmd``,
  ``wr``, ``dma``, ``dcache`` and ``spm``.
* Units that are too large for a flat layout are laid out in two levels,
  as described under "Hierarchical layout" below. Their repeated modules are
  elements, each laid out once, and the unit (the parent) places their
  abstracts as macros:

  * ``bw_mx`` at ``DIM=8`` places 64 ``bw_mx_pe`` (``make pnr-mx_pe``,
    ``make pnr-mx``).
  * ``bw_ggu`` at ``PIPES=8`` places eight ``bw_ggu_pipe`` (``make
    pnr-ggu_pipe``, ``make pnr-ggu``). The pipeline keeps its large stages
    as modules, so that its proof can go module by module.
  * ``bw_vec`` places its five chain operators, each 32 lanes or two blocks
    of 16 (``bw_vec_lanes_fma`` twice, ``bw_vec_lanes_add``,
    ``bw_vec_lanes_mul``, ``bw_vec_lanes_exp`` and ``bw_vec_lanes_recip``,
    ``make pnr-vec_lanes_<operator>``, ``make pnr-vec``).
  * ``bw_tile`` places its ten probe lanes ``bw_tile_lane`` (``make
    pnr-tile_lane``, ``make pnr-tile``).
  * ``bw_smp`` places four groups of eight sampler channels
    ``bw_smp_channels`` and the matching-cost dot product ``bw_smp_dot``
    (``make pnr-smp_channels``, ``make pnr-smp_dot``, ``make pnr-smp``). The
    channels were written inline in ``bw_smp_exec`` and now stand in
    ``bw_smp_channels`` with the same registers and cycle timing.

  The flat netlists of ``bw_vec``, ``bw_tile`` and ``bw_smp`` have 1.33, 1.1
  and 0.84 million cells, and the eight Gaussian pipelines about 4.5 million,
  far past what one layout job can hold in memory.
* ``make pnr`` lays out the elements and the other units first, then the
  units that place elements, and then runs ``make pnr-report``. A unit that
  fails does not stop the others, and the target fails at the end.
  ``PNR_JOBS`` (1 by default) sets how many layouts run at once within each
  of the two rounds. ``make pnr-report`` runs ``syn/pnr_table.py``, which
  reads each unit's reports and writes the table below to
  ``build/pnr/table.rst``. Any of
  the misses listed under "Checks of the layout table" fails the target.

Hierarchical layout
~~~~~~~~~~~~~~~~~~~

A unit that is too large for a flat layout is laid out in two levels, from
the same ``syn/config.mk`` and ``syn/bw_top.sdc``. Its repeated module is an
element, laid out once, and the unit (the parent) places the element's
abstract as a macro at each of its instances. The Makefile keeps the unit
settings in one block:

.. list-table::
   :header-rows: 1

   * - Variable
     - Meaning
   * - ``PNR_UNITS``
     - every layout of ``make pnr``, elements and parents included
   * - ``PNR_TOP_<unit>``
     - the module laid out (``bw_<unit>`` by default)
   * - ``PNR_PARAMS_<unit>``
     - its parameters at the layout size
   * - ``PNR_MACROS_<unit>``
     - the elements that the unit places as macros, which makes it a parent
       (``PNR_MACROS_mx := mx_pe``)

An element is laid out with its power grid and its signal routes on M5 and
below (``LAYOUT_ELEMENT=1``), so that the parent can run its M6 stripes over
it. When its flow has finished, ``make pnr-abstract-<element>`` writes
``build/pnr/<element>/abstract/`` from the router's final database:

* ``<module>.lef``, the abstract with every used layer blocked over the die;
* ``<module>_WC.lib`` and ``<module>_BC.lib``, timing models of the routed
  and extracted layout at each corner, written from the final SDC without
  its port drives, because those name the slow library;
* ``<module>.gds``, the final GDS.

``make pnr-<element>`` writes the abstract as its last step, also where the
element's proof or a check of its row fails, so the parent can still be laid
out while the element's own row reports the miss.

``make pnr-<parent>`` first makes any abstract that is missing by laying out
the element. It then synthesizes the parent with each element module as a
black box bound to the element's WC model and LEF, runs the flow with the
abstracts added to the LEFs, to the Liberty files of each corner and to the
GDS, and proves the routed parent equal to the parent RTL with the element
modules black boxes on both sides, compared at their pins. The element's
own proof is its own row. A parent gets its own power grid
(``syn/pdn_parent.tcl``): M6 stripes over the elements joined to their M5
grid, and M5 stripes over any RAM, whose supply pins are on M4. The
stitched gate-level netlist takes a parent's elements from their own layout.

Macro placement is automatic unless the unit names a script. ``bw_mx``
places its elements with ``syn/macro_grid.tcl`` in an 8 by 8 grid in the
order of the RTL's array (column ``g_col[j]``, row ``g_row[i]``), with 10 um
channels on whole rows and whole M5 stripe pitches, and its two activation
RAMs in a column to the left of the grid. The automatic placer had left
channels of uneven width, and in one of them a RAM stood 1 um from another
macro, where the power grid could not reach the rows (PDN-0179).

The figures come from a report that ``syn/pnr_report.tcl`` writes at the end
of the flow (``POST_FINAL_REPORT_TCL``): the worst setup and hold slack at
each corner, the period of each clock, the inputs and outputs without a
minimum or a maximum delay and the unconstrained endpoints, the timing
exceptions found in the constraints as the router holds them, the cells
without fill and taps, the macros, their area and the core utilization, the
nets other than power and ground with pins but no wire, and the antenna
violations. The port and endpoint figures are counted from the router's own
constraint check (``check_setup``, written to ``6_check_setup.rpt``), which
also runs its checks of clocks and loops, and any other finding of it stops
the report. DRC violations are counted in the router's own report.

Checks of the layout table
~~~~~~~~~~~~~~~~~~~~~~~~~~

We planted each miss in a copy of the ``bw_reg`` layout folder (``make
pnr-reg``) and ran ``syn/pnr_table.py`` on the copy. Misses of the
constraints were planted in the copy's ``6_final.sdc``, and of the routing in
its ``6_final.odb``, and the report of ``syn/pnr_report.tcl`` was then
written again in the router. The table fails on every row below. The rows
marked "passed before" went through the table before this round's changes
to the two scripts.

.. list-table::
   :header-rows: 1

   * - Planted miss
     - Message of the table
     - Before
   * - setup slack of -12.3 ps at WC, hold of -1 ps at BC
     - ``setup at WC``, ``hold at BC``
     - failed
   * - a setup slack between -0.05 and 0 ps, which the report printed as -0.0
     - ``setup at WC``
     - passed before
   * - a negative slack at a third corner
     - ``setup at TC``
     - passed before
   * - a report line, or the whole report, missing
     - ``no figure for ...``, ``missing report ...``
     - failed
   * - one unrouted signal net
     - ``unrouted nets``
     - failed
   * - the wire of the clock net ``clknet_0_clk`` removed
     - ``unrouted nets``
     - passed before
   * - one DRC violation, or a DRC line of another form
     - ``DRC violations``, ``unparsed line``
     - failed
   * - one antenna violation
     - ``antenna violations``
     - not counted before
   * - proof exit code 1, 2, 3, 137, empty or missing
     - ``not equivalent``, ``proof undecided``, ``proof did not run``,
       ``unparsed exit code``, ``missing report``
     - failed
   * - no minimum delay on ``apb_psel`` and ``apb_pready``
     - ``1 inputs without a minimum or maximum delay``, and the same for
       outputs
     - passed before
   * - no output delay on any output
     - ``2685 outputs without a minimum or maximum delay``, ``2685
       unconstrained endpoints``
     - passed before
   * - ``set_false_path -hold`` over the clock
     - ``no hold path timed at WC`` and at BC, ``1 timing exceptions``
     - passed before (hold slack read as 1e30)
   * - ``set_false_path -from apb_psel``
     - ``1 timing exceptions``
     - passed before
   * - clock period doubled to 5,208 ps
     - ``clock clk at 5208 ps, not 2604``
     - passed before
   * - ``6_final.v`` deleted
     - ``missing file``
     - passed before
   * - synthesis run again, the layout or the proof left from the run before
       (a stopped synthesis, a stopped layout, a proof older than the routed
       netlist)
     - ``... is older than ..., so it is left from an earlier run``
     - passed before

The order of the files is taken from their times of change, so a copy of a
layout folder must keep them (``cp -a``). The proof itself was probed on
copies of the ``bw_reg`` netlists with ``tools/equiv.sh``: a routed output
buffer turned into an inverter and the reset and set pins of the
``job_start`` register swapped each failed the second job, and the same swap
or an inverter on that register's data input in the synthesized netlist
failed the first job. Each ended with exit code 1.

We laid out ``bw_reg``, ``bw_cmd``, ``bw_wr``, ``bw_dma``, ``bw_mx_pe``
and ``bw_dcache`` again on two threads, on the RTL of this release and
before the hierarchical layout flow was merged. Each gave the figures of the
results table below (hold at BC of ``bw_reg`` now reads +21 ps, printed from
21.454 ps), no antenna violation, no timing exception, one clock of 2,604
ps and no port or endpoint without a constraint, and each routed netlist was
proved in both jobs. Their reports were then written again in the router
from their final layouts with the present ``syn/pnr_report.tcl``, after the
merge. The other rows were not laid out again, and the table has no antenna
figure for them. The probes above were run again on the present scripts.

The table cannot see the following, and they are in the known issues:

* It checks the units that the Makefile lists. ``make pnr`` passes without
  a layout of ``bw_ggu``, ``bw_vec``, ``bw_tile`` and ``bw_smp`` around
  their elements, and of the top-level glue.
* ``make pnr`` runs no gate-level test. ``make gate-reset`` and ``make
  gate-top`` are separate targets.
* A net counts as routed when it has any wire, so a route that leaves a pin
  open is not checked by the table.

Constraints
~~~~~~~~~~~

The clock is 2,604 ps, with 50 ps of uncertainty for setup and 20 ps for
hold. Every port has separate minimum and maximum delays, and a drive or a
load:

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay (ps)
     - Minimum delay (ps)
     - Drive or load
   * - inputs and ``rst_n``
     - 1,042 (40 percent of the cycle)
     - 60
     - ``BUFx2_ASAP7_75t_R``
   * - outputs
     - 1,042 (40 percent of the cycle)
     - -20
     - 5 fF
   * - ``clk``
     -
     -
     - 20 ps transition

The delays count from the clock root. The 5 fF load is about four
``BUFx2`` inputs (0.51 fF each) and 15 um of wire. In release 1.0 no port
had a drive or a load, so the port paths were timed with ideal edges and
unloaded outputs.

* The minimum input delays start at the clock tree's lowest insertion delay
  (40 ps), because every input, the reset included, is launched by a
  register on a tree balanced with ours. The routed ``bw_reg`` has an
  insertion delay of about 97 ps at BC and 155 ps at WC, so the figure is
  conservative.
* Hold is timed with 20 ps of uncertainty, not 50 ps. Launch and capture
  share one edge, so jitter drops out, and after the clock tree the skew is
  in the propagated latencies. With 50 ps, hold repair on ``bw_cmd`` reached
  its limit of inserted buffers (13,504 after the clock tree and 16,197 after
  global routing) and left 12,206 endpoints short, the worst by 50 ps at BC.
* Hold is repaired to 20 ps past zero (``HOLD_SLACK_MARGIN``), because the
  repair after global routing is timed on estimated wires.

The reset has the same budget as the data inputs. A first trial on
``bw_tile`` alone, with the reset at 40 percent of the cycle but with a
minimum delay of 20 ps from the clock root, failed reset recovery by 97 ps
and removal by 68 ps at 2,698 endpoints. Release 1.0 therefore cut the
reset's maximum delay to 40 ps plus a quarter of the cycle (691 ps). We laid
out ``bw_wr`` at both budgets, with the port drives and loads in place and
the minimum delay at 60 ps:

.. list-table::
   :header-rows: 1

   * - Reset maximum delay (ps)
     - Worst recovery at WC (ps)
     - Worst removal at BC (ps)
     - Worst setup at WC (ps)
   * - 691
     - +1,279 (``record_count[11]``)
     - +141
     - +187
   * - 1,042
     - +947 (``u_comb.mask[1][47]``)
     - +144
     - +11

The recovery checks keep more than 900 ps at the common budget, so the cut
was dropped. Over the layouts of this round the worst recovery at WC is +661
ps (``bw_dma``) and the worst removal at BC +41 ps (``bw_tile_lane``). The
worst setup check at both budgets is an input path from ``wr_in_kind`` into
``chunk_beat``, and its figure moves with the placement. The layout of
release 1.0 had its worst check at WC on the recovery of ``tile_first[18]``
(+29 ps at 691 ps), through buffers that hold repair had put in for removal
at BC. We did not trace why that check had about 1.25 ns less slack than in
the new layouts.

Macro placement
~~~~~~~~~~~~~~~

The automatic macro placer handles the few macros of ``bw_dcache`` in
seconds. On the 56 macros of ``bw_spm`` it took 6 minutes and foresaw 4,575
wires too many in the passages between macros. ``bw_spm`` therefore places
its macros with ``syn/macro_columns.tcl`` (``MACRO_PLACEMENT_TCL``), and the
placer leaves them where they are:

* The macros stand in columns along the left and right edges of the core,
  as many to a column as the core height holds (seven on the 647 um die,
  four columns a side). The pins of a macro lie on one vertical edge, so the
  left columns are mirrored and every column has its pins towards the middle.
* Every column has a 12 um channel on its pin side, and the outermost keeps
  one from the core edge, so that the ports on those edges can climb past the
  macros to M5.
* The low half of every bank word (``g_col[0]``) goes to the left and the
  high half (``g_col[1]``) to the right. The data bits of the two halves never
  meet, so each half of the crossbar stays on its own side.

With the halves split, global placement reached a lower weighted wire
length than under the automatic placer (1.38e7 against 1.58e7 um at its
60th step). With both macros of a bank word in one column it reached
2.00e7 um.

``bw_spm`` is placed at 50 percent utilization (``UTILIZATION_bw_spm``) and
may add hold buffers up to half its instances (``HOLD_BUFFER_PERCENT_bw_spm``).
At 40 percent the die was 723 um a side, and its clock tree had a latency of
809 to 836 ps at WC. At 50 percent the die is 647 um, the middle between the
columns about 250 um wide, and the tree 733 to 759 ps (2,772 buffers). We
kept the middle that wide because the arbiter and the response crossbar sit
there, and global routing was already far over capacity on the larger die.
The last ``make pnr-spm`` ended global placement at a wire length of 2.02e7
um, with a routing estimate of 1.64 times the target in its worst 1 percent
of the die. That run stopped before global routing (Not run, below), so
the arrangement still has no routed result.

Results
~~~~~~~

Every row was synthesized with the aim inside the clock (``SYN_AIM``), as
``make synth-<unit>`` does, and taken with the make target in its last
column and ``make pnr-report``. The rows of ``bw_wr`` and ``bw_dma`` were
laid out on two threads under the constraints above. The first rows of
``bw_tile_lane`` and ``bw_smp_dot`` were laid out before elements were laid
out on M5 and below and before the report counted unconstrained ports, so
they were not laid out under the flow of this table. The five elements of ``bw_vec``, ``bw_smp_channels`` and
the second row of ``bw_smp_dot`` were laid out as elements.
``bw_mx_pe`` and ``bw_mx`` were laid out on four threads with
``make pnr PNR_UNITS="mx_pe mx" PNR_THREADS=4``, and the proof of ``bw_mx``
was run again with ``make pnr-equiv-mx`` after the stage files of the proof
got the declarations of the black boxes. The generated table has two more
columns, the macros (66 in ``bw_mx``, the elements and two RAMs) and the
unconstrained ports and endpoints (0 in every row that has the count).
A run of ``make pnr-tile_lane`` after the effort was set in the Makefile
gave the same figures. The rows of
``bw_reg``, ``bw_cmd`` and ``bw_dcache`` were laid out again after their RTL
changes, as their paragraphs below describe. The rows of the units that were
not laid out read "not run" in the generated table and are left out here:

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
     - Target
   * - ``bw_reg``
     - 27,221
     - 3,993
     - 46.2
     - +204
     - +71
     - +416
     - +22
     - 0
     - 0
     - proved
     - ``make pnr-reg``
   * - ``bw_cmd``
     - 76,621
     - 10,512
     - 46.4
     - +671
     - +65
     - +1127
     - +18
     - 0
     - 0
     - proved
     - ``make pnr-cmd``
   * - ``bw_wr``
     - 149,746
     - 21,088
     - 44.0
     - +11
     - +70
     - +272
     - +21
     - 0
     - 0
     - proved
     - ``make pnr-wr``
   * - ``bw_dma``
     - 206,681
     - 49,266
     - 43.8
     - +26
     - +66
     - +265
     - +11
     - 0
     - 0
     - proved
     - ``make pnr-dma``
   * - ``bw_mx_pe``
     - 4,232
     - 552
     - 43.3
     - +542
     - +40
     - +1270
     - +19
     - 0
     - 0
     - proved
     - ``make pnr-mx_pe``
   * - ``bw_mx`` (64 ``bw_mx_pe``)
     - 355,284
     - 149,133
     - 65.9
     - +33
     - +35
     - +421
     - +18
     - 0
     - 0
     - proved
     - ``make pnr-mx``
   * - ``bw_tile_lane`` (earlier RTL, flat, before its read port was
       registered)
     - 110,731
     - 14,165
     - 49.5
     - -19
     - +57
     - +214
     - +15
     - 0
     - 0
     - proved
     - ``make pnr-tile_lane``
   * - ``bw_smp_dot``
     - 120,313
     - 14,571
     - 46.4
     - +730
     - +45
     - +1160
     - +18
     - 0
     - 0
     - proved
     - ``make pnr-smp_dot``
   * - ``bw_smp_channels``
     - 92,913
     - 11,126
     - 45.3
     - +359
     - +52
     - +984
     - +14
     - 0
     - 0
     - proved
     - ``make pnr-smp_channels``
   * - ``bw_dcache``
     - 163,788
     - 40,617
     - 42.5
     - +148
     - +37
     - +336
     - +11
     - 0
     - 0
     - proved
     - ``make pnr-dcache``
   * - ``bw_ggu_pipe``
     - 562,270
     - 68,582
     - 50.0
     - +29
     - +38
     - +820
     - +17
     - 0
     - 0
     - undecided
     - ``make pnr-ggu_pipe``
   * - ``bw_vec_lanes_fma``
     - 193,678
     - 23,403
     - 50.9
     - +473
     - +58
     - +1228
     - +18
     - 0
     - 0
     - proved
     - ``make pnr-vec_lanes_fma``
   * - ``bw_vec_lanes_add``
     - 71,482
     - 9,014
     - 52.9
     - +866
     - +53
     - +1297
     - +16
     - 0
     - 0
     - proved
     - ``make pnr-vec_lanes_add``
   * - ``bw_vec_lanes_mul``
     - 137,101
     - 16,448
     - 49.3
     - +337
     - +54
     - +980
     - +18
     - 0
     - 0
     - proved
     - ``make pnr-vec_lanes_mul``
   * - ``bw_vec_lanes_exp``
     - 195,387
     - 25,133
     - 45.0
     - +358
     - +49
     - +1000
     - +15
     - 0
     - 0
     - proved
     - ``make pnr-vec_lanes_exp``
   * - ``bw_vec_lanes_recip``
     - 102,546
     - 13,201
     - 43.4
     - +188
     - +50
     - +897
     - +16
     - 0
     - 0
     - proved
     - ``make pnr-vec_lanes_recip``

``bw_reg`` was laid out again with ``make pnr-reg`` after BUSY became a
register of the unit, set by the START write and cleared with DONE or a fault
bit. Every net is routed, the router reports no DRC violation, and both
proof jobs end with a proof. Setup at WC keeps +204 ps, on an input path
from ``perf_inc[20]`` into ``perf_count[10][0]``, and hold at BC keeps +22 ps,
from ``job_word[33][8]`` to ``job_cfg[618]``. The reset meets recovery at WC
by 992 ps and removal at BC by 61 ps. ``make gate-reset-reg`` passes with the
routed netlist as ``GATE_NETLIST``.

``bw_wr`` meets every target under the constraints of this round. Its worst
setup check at WC is the input path from ``wr_in_kind[0]`` into
``chunk_beat[34]`` (+11 ps), the worst recovery of the reset +947 ps and the
worst removal at BC +144 ps. Between registers the worst is +92 ps
(``tile_first[0]`` into ``chunk_data[254]``). The layout at the cut reset
budget, on the same netlist, gave +187 ps on the same kind of input path.
An earlier RTL of the unit missed setup at WC by 9 ps, from the input
``wr_in_aux[0]`` through the 32-bit add of a pixel-table entry
(``tile_first`` plus the offset in ``wr_in_aux``) into ``chunk_data``. The
chunk register now holds the base value and the offset, and the add is made
behind it, on the way into the combining store, so no add follows that
port.

``bw_dma`` meets every target (+26 ps setup at WC, +11 ps hold at BC). Its
worst setup check is the input-to-output path from ``wr_aw_valid`` to
``wr_aw_ready``, and between registers it keeps +402 ps. The worst recovery
of the reset is +661 ps at WC and the worst removal +70 ps at BC. The worst
hold check is the data input of a beat-array macro
(``u_rob.r_data_q[108]``). Under the earlier constraints it had +74 ps and
+16 ps.

The processing element of ``bw_mx`` (``make pnr-mx_pe``) is laid out as an
element, with its grid and routes on M5 and below, and meets every target
(+542 ps setup at WC, +19 ps hold at BC, on a die of 39.8 um a side). None
of its registers takes the reset and its worst paths lie between registers.
In the layout before the element settings it had +451 ps, with the worst
setup path at WC in the 32-bit add of the INT8 sum (``int_c_s2[0]`` into
``int_sum_s3[31]``). The flow took 17 seconds, the proof under a minute and
the abstract 15 seconds.

``bw_mx`` at ``DIM=8`` (``make pnr-mx``) is laid out with its 64 elements
as macros and meets every target: +33 ps setup at WC, +35 ps hold at WC,
+421 ps setup at BC and +18 ps hold at BC, every net routed, no DRC
violation, and every port and endpoint constrained. The 355,284 cells count
the 64 elements and the two activation RAMs as one each. Synthesis of the
parent around the black boxes gave 206,506 cells (+149 ps between registers
in its own report) in about five minutes, and the flow took 16 minutes on
four threads at a peak of 3.8 GB. The worst setup check at WC is the input path into
``u_afetch.u_queue.count[3]``, and the worst hold check at BC is
``u_drain.mid_scale[2][80]``. Both proof jobs end with a proof
(``make pnr-equiv-mx``), with the 64 elements and the two RAMs compared at
their pins: the RTL against the synthesized netlist in 858 s at 3.0 GB, and
the synthesized netlist against the routed one in 18 s at 0.9 GB. Before
the stage files got the box declarations, the equivalence checker left the
synthesis stages out
and the first job was still searching after about 10 minutes, when it was
stopped.
A run with ``EQ_RSS_GB=3.5`` lost its stages to the memory share after
about 15 minutes. With ``EQ_RSS_GB=4`` the stages were read in part and the job still ended with a
proof.

The clock tree sets the cost of this layout. In the final timing its latency
is 255 to 521 ps at WC and 159 to 313 ps at BC, with the two RAMs reached
first and the transpose banks of ``u_afetch`` and ``u_bfetch`` last. Every input of the unit starts at the 60 ps minimum
delay, and each input bit fans out to many registers (the transpose
entries alone are 16,384 of the 22,920 endpoints that missed hold after the
tree), so hold repair pads each of them by about the tree's latency. We
took these steps, in order:

* At 40 percent utilization the die was 587 um a side and the tree 496 to
  734 ps at WC. Hold repair stopped at its cap of 60,538 buffers (20
  percent of the instances) with hold still missed by up to 653 ps at BC
  (``op_desc[174]`` into ``q_desc[174]``). That layout also left the supply
  pins of the two RAMs unconnected, which the flow's power check reported
  (PSM-0069), and which ``syn/pdn_parent.tcl`` now mends.
* At 60 percent (``UTILIZATION_bw_mx``) the die is 480 um a side. Hold
  repair after the tree again stopped at its cap, with 906 endpoints left.
* Two hooks (``syn/hold_cts.tcl``, ``syn/hold_grt.tcl``) go on with the
  same repair and the same 20 ps margin up to 50 percent of the instances
  in added buffers (``HOLD_BUFFER_PERCENT_bw_mx``). The constraints are
  unchanged.

The final layout holds 80,432 hold buffers, about a quarter of its cells.
Registering the inputs once before their fan-out would cut that number, but
it adds a cycle at the unit's ports and was not done.

``make gate-reset-wr`` and ``make gate-reset-dma`` pass on both the
synthesized netlist and the routed one (``GATE_NETLIST`` set to
``6_final.v`` of the layout). With the reset pin of ``chunk_valid`` tied
off in a copy of the routed ``bw_wr``, the test failed on ``idle`` unknown
in reset, as it should.

The ``bw_cmd`` row is from ``make pnr-cmd`` on two threads, after decode
gained the commit rule and the read-write overlap check, and with the port
drives and loads of the present constraints. It meets every target. The
worst setup check at WC runs between registers, from ``u_decode.s1_ext[0]``
into the issue queue (``u_issue.queue[3][459]``), and the worst hold check at
BC is ``u_issue.head[144]`` into ``u_issue.out_desc[144]``. The slack
figures of the table include the recovery and removal checks of ``rst_n``,
which keep 1,136 ps at WC and 59 ps at BC on ``u_decode.param``. Synthesis
gives 59,920 cells and +214 ps from the same register into the queue, with
+338 ps by the layout estimate. ``make gate-reset-cmd`` passes with the routed netlist
(``6_final.v``) as ``GATE_NETLIST``.

The ``bw_dcache`` row is from ``make pnr-dcache`` on two threads, after
the commit queue grew to exactly 256 commits and the unit gained the
``fault_pending`` input. It meets every target (no unrouted net, no DRC
violation, proved equal in both jobs). The worst setup check at WC is an
input path from ``job_cfg[153]`` into the addend register of the committed
position (``g_cache.u_cam.u_position.s1_addend[0]``), which carries the
unit-alone port budget. The worst hold check at BC (+11 ps) runs from
``hyp_wr_data[87]`` into a macro of the hypothesis table. Recovery of
``rst_n`` keeps +750 ps at WC and removal +115 ps at BC, both on
``g_cache.u_hash.tag_pipe``. Synthesis gives 137,815 cells and +20 ps
(from ``job_cfg[192]`` into the same addend register), and its layout
estimate of +128 ps (+205 ps on the RTL before) lies on the path from
``job_cfg[44]`` to ``slice_ready``. The layout before this one, with the
signature ring already in one single-port RAM, met every target with +105 ps
setup at WC. The first layout, on the RTL with the ring in a
``bw_ram_1r1w``, met routing and timing (+15 ps setup at WC), but its proof
stopped at the ring's second macro copy, which was never written, so
synthesis had removed it.

The vector unit synthesizes to 1.35 million cells (``make synth-vec``), far
past what one layout job can hold, so it is laid out hierarchically. Each
stage of its chain is a row of one shared operator, and these rows are its
elements. Each is laid out once (``make pnr-<element>``), and ``make
pnr-vec`` lays out the rest of the unit with the eight instances as macros:

.. list-table::
   :header-rows: 1

   * - Element
     - Contents
     - Instances in ``bw_vec_chain``
   * - ``bw_vec_lanes_fma``
     - 32 fused multiply-adds
     - ``u_f1``, ``u_f3``
   * - ``bw_vec_lanes_add``
     - 32 adders (the sigmoid's one plus)
     - ``u_a2``
   * - ``bw_vec_lanes_mul``
     - 32 multipliers
     - ``u_m2``
   * - ``bw_vec_lanes_exp``
     - 16 exponentials
     - ``g_exp[0].u_exp``, ``g_exp[1].u_exp``
   * - ``bw_vec_lanes_recip``
     - 16 reciprocals
     - ``g_recip[0].u_recip``, ``g_recip[1].u_recip``

The exponential and the reciprocal are cut into halves, because 32
exponentials are 330,639 cells in synthesis. Half of each stage is one
element placed twice, and each layout stays near 200,000 cells. The root
(one lane), the delay lines, the parameter RAMs, the accumulators with the
reduction tree, the sequencers and the result queues stay in the parent.

Laid out alone, an element sees its ports under the budgets of the unit
(40 percent of the cycle on each side). Two elements missed them on their
first-stage paths from an input, so their lanes now register the operands
at the element boundary, and the chain counts the extra cycle in its slot
latencies (``BW_VEC_FMA_LAT`` and ``BW_VEC_LANES_ADD_LAT``):

* The one-plus lanes missed setup at WC by 7 ps, from ``b`` into the shift
  count of the adder's first stage (``s1_shift``), at medium effort and
  with the routing layers of a unit.
* The multiply-add lanes missed by 36 ps as an element (routing up to M5),
  from ``c`` into the aligned addend (``s1_addend``), where they had met by
  25 ps with every routing layer.

The chain is now three cycles longer (37 cycles), and an accumulator slot
takes a beat every seven cycles instead of six. ``make test-vec`` passes
(16 runs), and so do 25 top-level cases that run the unit (``make
test-top-cases``, 50 runs at ``60:2`` and ``400:3``, 66 passed). ``make
perf-vec`` gives 0.741, 0.812 and 0.802 vector passes per cycle, against
0.730, 0.833 and 0.817 before. ``make synth-vec`` keeps +244 ps between
registers.

Every element meets every target as an element (routed up to M5 with the
block power grid), and each routed netlist is proved equal to its RTL in
both jobs. No reference had an unknown value, so no value was taken as
don't-care:

.. list-table::
   :header-rows: 1

   * - Element
     - Cells in synthesis
     - Worst setup path at WC
     - Layout (min)
     - Layout peak memory (GB)
   * - ``bw_vec_lanes_fma``
     - 141,676 (high effort)
     - ``s1_sum`` into ``s2_magnitude`` (+473 ps)
     - 8.2
     - 2.2
   * - ``bw_vec_lanes_add``
     - 49,017
     - ``s3_exp`` into ``s4_y`` (+866 ps)
     - 3.4
     - 0.9
   * - ``bw_vec_lanes_mul``
     - 101,764
     - input ``b`` into ``s1_norm_exp`` (+337 ps)
     - 5.5
     - 1.6
   * - ``bw_vec_lanes_exp``
     - 165,295
     - input ``a`` into ``s1_value_sum`` (+358 ps)
     - 8.3
     - 2.3
   * - ``bw_vec_lanes_recip``
     - 91,146
     - input ``a`` into ``s1_seed`` (+188 ps)
     - 5.5
     - 1.3

The layouts of the exponential and the reciprocal were started before the
hierarchical flow was in the Makefile, with the same element settings
(routing from M2 to M5, the block power grid) given to the flow's make on
the command line. Their final reports were then written again by the
report step of the present flow, on the same database, and their abstracts
come from ``make pnr-abstract-vec_lanes_exp`` and
``make pnr-abstract-vec_lanes_recip``. The other three were laid out by
their make targets as they stand.

``make pnr-vec`` does not pass. Its one run on this RTL was stopped after
global routing, because the layout had already missed setup and hold by
far and detailed routing could not have ended in the time left. It has no
routed netlist, no DRC count and no proof, and its row in the generated
table fails on the missing reports. The run, on four threads:

* Synthesis with the eight elements as black boxes bound to their WC models
  gave 409,170 cells (137,438 registers), +89 ps between registers, and
  -41 ps at 25 endpoints from ``spmw_req_ready`` into the read address of
  the write-queue RAM (``u_out.u_write_queue``) under the unit-alone input
  budget. Flat, ``make synth-vec`` keeps +256 ps on its worst input path.
* At 60 percent utilization the die is 862 um a side (735,063 um2 of core).
  The automatic macro placer took 15.5 minutes to place the 26 macros, and
  it split the copies of the accumulator RAM and of the write-queue RAM
  between two corners of the die.
* The clock tree has 137,460 sinks, 6,142 buffers and a latency of 714 to
  1,088 ps at WC. Hold repair after the tree inserted about 248,000
  buffers. The step took 19.5 minutes at a peak of 7.8 GB.
* After the tree, setup misses by 342 ps at WC (total -51,691 ps), on the
  path from ``u_out.u_commit_queue`` to the output ``commit_depth[26]``,
  which starts after the tree's latency and must leave 40 percent of the
  cycle. Hold misses by 843 ps at WC from ``spmb_req_ready`` into
  ``u_issue.rd_port_b[0]``, whose clock arrives 1,065 ps after the root
  against a minimum input delay of 60 ps. Between registers, wide buses
  cross the die between the macros, and setup repair stopped at -351 ps on
  ``u_chain.short_y[956]``, which is one select behind ``in_x``.
* Global routing took 22 minutes at about 5 GB and ended with an overflow of
  29,313 tracks, 1.8 percent of the die above capacity.

The unit, with its elements as macros, lands in the situation of
``bw_spm``. Its tree is about seven times that of the routed ``bw_reg``,
so the port budgets, which count from the clock root, fail in both
directions. The macros take about half of the core, because each element
was laid out at 43 to 53 percent utilization. Denser elements, macros
placed along the order of the chain, and the wide delay lines of the chain
(56 stages of 1,024 bits) as RAMs were not tried.

The proof of the parent's synthesized netlist against the RTL, with the
elements as black boxes, was run by hand with the settings of ``make
pnr-equiv-vec`` and ended undecided (exit code 2) within its 30-minute
budget.

The probe lane of ``bw_tile`` (``make pnr-tile_lane``) now registers its
read port. ``rd_data`` follows ``rd_sel`` and ``rd_attr`` by one cycle, and
the tile program (``bw_tile_program``) presents the address of the next step,
so the tile reads the same values in the same cycles as before. This removes
the input-to-output path from ``rd_attr`` to ``rd_data`` that had missed
setup at WC by 19 ps in the flat element layout. ``make test-tile`` passes
(52,784 checks), and 24 top-level cases that use the tile pass at both
points of the CI short list.

The only input-to-output path left in the lane is the mixing select from
``mix_slot`` to ``mix_own``. Synthesis of the lane at high effort
(``make pnr-tile_lane``) gives 82,707 cells, +135 ps between registers,
+137 ps from input to output and +119 ps by its layout estimate.

The lane is now laid out as an element, routed up to M5 only. It has no
passing layout on this RTL:

.. list-table::
   :header-rows: 1

   * - Utilization (%)
     - Global routing overflow
     - Result
   * - 40
     - 2,065
     - setup +0.2 ps at WC after global routing, with 11,189 hold buffers,
       then 184 to 274 DRC violations from detailed iteration 10 to 21,
       where the run was stopped
   * - 30
     - 7,914
     - detailed routing ended with unrouted nets (about 9,400 violations)

``bw_tile`` is set up as a parent of its ten lanes (``PNR_MACROS_tile``),
placed by ``syn/macro_grid.tcl`` at the common utilization of 40 percent
with the hold repair cap of ``bw_mx``. Synthesis of the tile with the lanes
as black boxes, outside the make targets, gave 311,730 cells and +123 ps
between registers. ``make pnr-tile`` was not run, because the lane has no
abstract.

The sampler channels of ``bw_smp`` (``make pnr-smp_channels``, one group
of eight) meet every target: +359 ps setup at WC, +14 ps hold at BC, no
unrouted net, no DRC violation, and both proof jobs end with a proof (84 s
and 8 s). The worst setup check at WC is an input path from ``f10[42]`` into
the aligned addend of a multiply-add with an addend (``u_mac10.s1_addend``),
which carries the unit-alone port budget. Synthesis gives 78,387 cells,
+66 ps between registers and -19 ps on the same kind of input path
(``weight_rest[28]`` into ``u_mac11.s1_addend``), which the layout's repair
closes. A first layout of the group with the settings of a plain unit gave
+434 ps at WC and +16 ps at BC.

The matching-cost dot product (``make pnr-smp_dot``) meets every target
(+730 ps setup at WC, +18 ps hold at BC, no unrouted net, no DRC violation,
proved equal). Synthesis gives 98,003 cells and +106 ps between registers,
on a path from the normalizing count to the result of a product
(``s2_zeros`` to ``s3_y``). The 32 products of the unit add no term, so
synthesis ties 1,921 register bits of their addend path to constants. Laid
out alone, the unit keeps its ``en`` and ``in_valid`` inputs, which
``bw_smp_exec`` ties high, so its layout carries some enable logic that the
sampler does not. Neither reference has an unknown value, so the proofs
leave none free. Both element rows were taken with the element settings
(signals and grid up to M5), and each element wrote its abstract.

The channel group was cut out of ``bw_smp_exec`` with no change of
behaviour. Yosys proved the new ``bw_smp_exec`` equal to the one before
(``equiv_make``, ``equiv_struct``, ``equiv_simple`` and ``equiv_induct``,
22,653 compare points, none open). In both designs the operators
(``bw_fp16_mac``, ``bw_fp32_add``, ``bw_fp32_to_fp16``), ``bw_smp_dot``,
the delay lines, the queue and the RAM wrapper were black boxes, paired by
instance name after the group's names were mapped to the channel numbers
they had before. That check has no make target. ``make test-smp`` (16
passed) and 24 top-level cases that run the sampler (``make
test-top-cases``, 63 runs passed, none failed) pass on the new RTL.

``make pnr-smp`` synthesizes the parent with the two elements as black
boxes bound to their WC models: 473,405 cells (119,576 registers) beside
the 32 RAMs of the tap cache, the reference slices and the queues, +136 ps
between registers and -10 ps from ``wnote_dram_base`` into
``u_ctl.inval_pending`` under the unit-alone port budget. The RAMs and the
five element macros take 227,631 um2 of the core against 79,377 um2 of
standard cells, so the die is set by the macros. At 40 percent utilization
the core was 739,607 um2 (860 um a side) and the clock tree had a latency
of 667 to 1,056 ps at WC with 389 ps of skew. We stopped that run in its
clock-tree step. At 60 percent (``UTILIZATION_bw_smp``) the core is
492,955 um2 (702 um a side) and the tree has 531 to 920 ps with 388 ps of
skew, so the port budgets of the unit alone, which count from the clock
root, fail in both directions as on ``bw_spm``:

* Setup. After the clock tree the worst checks are register-to-output
  paths (``idle``, ``dc_slice_data``, ``dc_slice_last``) at -605 to
  -718 ps, and reads of the reference-slice RAMs into ``u_exec.ref_word``
  also failed before repair.
* Hold. Before repair 55,179 endpoints missed hold, the worst by 872 ps
  into ``map_h``. The second hold repair (``HOLD_BUFFER_PERCENT_bw_smp``)
  inserted 146,817 buffers and brought hold to +5 ps, short of its 20 ps
  margin, but moved setup from -605 to -639 ps. The setup repair after it removed
  18,892 of those buffers and left -718 ps (``dc_slice_data[178]``), and
  24,233 endpoints then missed hold again, the worst by 1,012 ps at the
  returned tap words of the lanes (``u_lanes`` ``ret_word``).

The clock-tree step took 74 minutes on four threads at a peak of 10.6 GB
and ended at -605 ps setup at WC. The global-routing step was then killed
by signal 9 in its design repair at 10.5 GB, 85 minutes in, on a machine
shared with other layouts, so the parent has no routed netlist, no DRC
count and no proof, and ``make pnr-report`` fails on its row. These two
runs are all the layouts of the parent so far.

The ``bw_ggu_pipe`` row is from the layout of the netlist with kept
modules, described at the end of this part. The flat layout before it,
from ``make pnr-ggu_pipe`` on two threads with synthesis on two as well
(``PNR_THREADS=2 SYN_THREADS=2``) and signals up to M7, follows. Every net is
routed and the router reports no DRC violation. Setup at WC keeps +271 ps, on an input path from ``en`` into
``u_position.op_a[30]``. That path carries the unit-alone port budget and
25 hold buffers, which repair put in for the 60 ps minimum input delay.
Hold at BC keeps +17 ps, from ``g_sh23.u_band3.matrix[575]`` into
``shrot_d3[575]``. Recovery of ``rst_n`` keeps +408 ps at WC
(``u_shrot.write_k[1]``) and removal +126 ps at BC (``u_position.load[1]``).
Hold repair inserted 33,506 buffers after the clock tree and 6,154 after
global routing. Synthesis gives 398,513 cells (50,215 registers) and
+130 ps between registers, with +323 ps by the layout estimate on the path
from ``u_local.step[0]`` into ``u_local.form[85]``. The layout of release
1.0, under the earlier constraints, had 471,591 cells and +240 ps at WC.

The routed netlist is equal to the synthesized one. ``synth_routed``
proved it in 10 s at 1.3 GB, with 350 of the 50,215 register bits removed
by the router. The proof from the RTL to the synthesized netlist
(``rtl_synth``) is undecided, so the row reads "undecided":

.. list-table::
   :header-rows: 1

   * - Run
     - Settings beside the defaults
     - Time (s)
     - Peak memory (GB)
     - Result
   * - the check inside ``make pnr-ggu_pipe``
     - none
     - 516
     - 6.9
     - no answer, the shared disk filled and the certificate could not be
       written
   * - ``make pnr-equiv-ggu_pipe``
     - none
     - 1,646
     - 6.9
     - no answer, no relation between the registers found
   * - ``make pnr-equiv-ggu_pipe``
     - ``rst_n`` low for two ticks (``EQ_RESET``), 10 GB, 1,500 s
     - 1,487
     - 7.6
     - no answer within the time, no relation between the registers found

The reference reads past the end of arrays in ``bw_ggu_shrot`` and
``bw_ggu_wigner``, and has x constants and an x in
``u_position.u_fma.fine_zeros``, so ``rtl_synth`` takes its unknown values
as don't-care. In the second run the checker compared the 2,548 output
bits between 51,853 register bits of the reference and 50,215 of the
netlist. It reported that time or memory had run short while it read the
synthesis stages, and suggested naming the reset (``rst_n`` low). With the
reset named the third run also ran out of time. Its ``synth_routed`` job
did not run, because the script was edited while it ran, so the proof of
the routed netlist against the synthesized one is from the second run.

The checker leaves the ladder out on this unit whatever its budget,
because every stage of it is a flat design of 9.2 to 9.7 million against
the checker's limit of 8.4 million ("ladder left out: its stages are too
large"). ``make pnr-ggu_pipe`` therefore keeps the large stages of the
pipeline as modules (``PNR_KEEP_ggu_pipe``), each built in its place with
the times of the whole pipeline (``SYN_KEEP_STYLE=in_place``), and the
proof goes module by module. Each kept module is proved against the
reference of its own module at the parameters of its place, and the
pipeline with the kept modules as boxes on both sides. The second proof,
synthesized against routed, stays as it was.

We first kept the modules with their ports and built each once. That
missed the clock by 138 ps between registers, at many module borders
(``u_shrot``, ``u_quat``, ``u_recip``, ``u_rot``, ``u_cov``). Built in
place the pipeline keeps +57 ps, and with the Wigner-D lanes kept in place
of the whole bands +67 ps (414,703 cells, 50,349 registers, +403 ps by the
layout estimate, against 398,513 cells and +130 ps flat). The proofs of
the synthesized netlists, each job on two threads:

.. list-table::
   :header-rows: 1

   * - Job
     - Unknown values of the reference
     - Time (s)
     - Peak memory (GB)
     - Result
   * - pipeline with 12 boxes (bands kept whole)
     - free
     - 57
     - 0.6
     - proved
   * - ``bw_fp32_add``, ``bw_ggu_norm``
     - free
     - 2 each
     - 0.1
     - proved
   * - ``bw_ggu_quat``, ``bw_fp32_recip``, ``bw_fp32_exp``
     - free
     - 10 to 14
     - 0.2
     - proved
   * - ``bw_ggu_local``
     - free
     - 19
     - 0.2
     - proved
   * - ``bw_ggu_rot``
     - don't-care
     - 23
     - 0.3
     - proved
   * - ``bw_ggu_position``
     - don't-care
     - 32
     - 0.2
     - proved
   * - ``bw_ggu_cov``
     - free
     - 116
     - 0.4
     - proved
   * - ``bw_ggu_wigner`` of band 2, kept whole
     - don't-care
     - 1,800
     - 1.7
     - no answer, 5,041 compare points open
   * - ``bw_ggu_shrot``
     - don't-care
     - 892 of 900
     - 1.4
     - no answer, 1,978 compare points open
   * - ``bw_ggu_shrot`` of the layout netlist
     - don't-care
     - 2,688 of 2,700
     - 2.1
     - no answer, 192 compare points open
   * - ``bw_ggu_wigner_lane``, lanes 0 and 1 of band 2 and lane 0 of band 3
     - don't-care
     - 5 to 150
     - under 1
     - proved
   * - ``bw_ggu_wigner_lane``, lane 1 of band 3
     - don't-care
     - 600 of 600
     - under 1
     - no answer, 622 compare points open (``entry``)
   * - pipeline with 16 boxes (lanes kept, the rest of the bands in the top)
     - don't-care
     - 590 of 600
     - 2.5
     - no answer, 27,844 compare points open, ``out_valid`` among them

The rows up to the first of ``bw_ggu_shrot`` are from the netlist with the
bands kept whole, the rest from the netlist of ``make pnr-ggu_pipe``. Lanes 2 and 3 of band 3
were not run to an end. The shared products of each band, which stay in
the pipeline once only the lanes are kept, stop the proof of the top, and
the band kept whole stops its own. The next step is a band kept with its
lanes kept inside it, which ``tools/split_kept.py`` does not handle yet.
So the pipeline stays undecided. ``synth_routed`` proved the routed
netlist of this run equal to the synthesized one, with the kept modules,
in 24 s at 0.9 GB.

The layout of the netlist with the kept modules (``make pnr-ggu_pipe``,
``PNR_THREADS=4 SYN_THREADS=4``, signals up to M5 as an element) routes
every net with no DRC violation. It has 562,270 cells (68,582 um2, 50.0
percent) and keeps +29 ps setup and +38 ps hold at WC, and +820 ps setup
and +17 ps hold at BC. It peaked at 6.1 GB, and the flow took about 22
minutes. Its own proof inside the target was stopped while lane 1 of band
3 had run 25 of its 30 minutes without an answer, so no abstract of it was
written.

``bw_ggu`` is laid out as a parent (``make pnr-ggu``), at ``PIPES=8``
with its eight pipelines as macros (``PNR_MACROS_ggu``). With the
pipelines as black boxes, synthesis of the rest gives 203,363 cells
(52,051 registers, 30,159 um2) and +254 ps between registers, with every
path group met (+418 ps input to register, +412 ps register to output,
+380 ps input to output). The rest holds the four row queues, the result
queues, the dispatch register and the collector. Each pipeline has 2,181
input and 2,548 output bits, and the unit 12,463 port bits. The pipelines
stand in a 3 by 3 grid (``syn/macro_grid.tcl``) with 40 um channels, at
55 percent utilization, with the hold repair cap of ``bw_mx``. These
settings have not been run: ``make pnr-ggu`` has not been started,
because no abstract of the pipeline was written in time.

The layout time is the sum of the elapsed times of the flow's steps, and
the peak memory the largest that the flow's logs give. Two layouts ran at a
time, except for ``bw_dma`` and ``bw_ggu_pipe``, on a machine shared with
other jobs:

.. list-table::
   :header-rows: 1

   * - Unit
     - Layout (min)
     - Layout peak memory (GB)
   * - ``bw_wr``
     - 4.3
     - 2.1
   * - ``bw_dma``
     - 6.9
     - 2.9
   * - ``bw_mx_pe``
     - 0.4
     - 0.4
   * - ``bw_vec_lanes_fma``
     - 8.2
     - 2.2
   * - ``bw_vec_lanes_add``
     - 3.4
     - 0.9
   * - ``bw_vec_lanes_mul``
     - 5.5
     - 1.6
   * - ``bw_vec_lanes_exp``
     - 8.3
     - 2.3
   * - ``bw_vec_lanes_recip``
     - 5.5
     - 1.3
   * - ``bw_tile_lane``
     - 8.2
     - 1.6
   * - ``bw_smp_dot``
     - 4.7
     - 1.5
   * - ``bw_smp_channels``
     - 4.9
     - 1.2
   * - ``bw_ggu_pipe``
     - 12.3
     - 5.9

The hold slacks include the removal checks of the reset, and the setup
slacks its recovery checks. Hold repair adds many buffers, because a short
path between registers needs 40 ps beyond the register's hold time. The
routed ``bw_reg`` of the table holds 1,683 hold buffers (133 um2). An
earlier layout at the full period held 4,460 (346 um2) with 20 ps of hold
uncertainty, against 14,206 at 50 ps. The cells in the
table exclude fill and taps, and include tie cells and the clock tree.

Equivalence
~~~~~~~~~~~

The reference of ``bw_dma`` has 42,270 register bits and its routed netlist
37,616, so 4,654 have no partner. Synthesis removed 4,136 and merged 37.
The removed ones are mostly fields of queue entries that no consumer reads
(each load engine's two run queues carry the whole walk descriptor, and
each side reads only its part), and the merged ones are copies such as the
``alive`` flags of the queues. The floorplan step of the router then removed
533 registers whose outputs drive nothing (``u_st.prev_word``, 512 bits, 20
high bits of the load engines' word index and one bit of the store walk).
The synthesis stages record the fate of each register that synthesis
dropped, and the check takes them as hints. The counts are the same on the
netlist of this release.

Before this release the reorder buffer read ``head_slot``, ``head_beats``
and ``beat_index`` through the three-bit ``rd_pick`` for six clients, and
the request fields and order pointers through ``ar_pick``. The retire order
and the scratchpad lane read past the end in the same way. The reference
gives an unknown value there, so a check with every unknown value left free
had to prove first that no pick passes the last client. It ended undecided
at its 30-minute budget with 11 compare points open, among them the read
address of the beat array (``u_rob.ram_rd_addr``), and the routed netlist
was then proved in 7 minutes with unknown values taken as don't-care. The
arbiters now take the first request at or after the turn from constant
indices, and the picked head is selected by comparison with each client,
so a pick past the last client selects zeros. Behaviour on every legal pick
is unchanged: ``make test-dma`` (40 runs passed, 2 known issues),
``make formal-dma`` and the seven DMA top-level cases (``make
test-top-cases``, 18 passed) pass. The reference of ``bw_dma`` now has no
read past the end. Its only unknown values are the x constants that the
reference writes as the unused defaults of its parallel muxes, as for
``bw_reg`` and ``bw_cmd``.

The routed netlist of this release was first checked three times in one job
against the RTL, on two threads, on a machine at a load of about 20 on eight
cores:

.. list-table::
   :header-rows: 1

   * - Unknown values of the reference
     - Reset
     - Budget
     - CPU time
     - Result
   * - free
     - none
     - 30 minutes
     - 811 s
     - undecided, no relation between the registers found
   * - don't-care
     - none
     - 30 minutes
     - 1,494 s
     - undecided, no relation between the registers found
   * - free
     - ``rst_n`` low for two ticks
     - 40 minutes
     - 1,314 s
     - undecided, the budget ran out

Their logs were not kept. The synthesis stages lead from the RTL to the
synthesized netlist, so against the routed netlist the checker has to
account through them for every register that the router removed. A trial of
the same job with its verbose log and a memory budget of 2 GB accounted for
113 of the 512 bits of ``u_st.prev_word``. Then the stages passed the share
of the memory budget that the checker gives them, the run started again
without them, 512 register bits of the RTL stayed without a partner, and
the budget ran out (no answer). The old job set no memory budget, so that
share rested on what the checker chose on a shared machine. We take this to
be why the three runs were undecided.

``u_st.prev_word`` is dead in the RTL. On an odd beat the store walk shifts
its two-word window by at least 65 bytes, so the low half, where
``prev_word`` enters, never reaches ``w_data``. Synthesis keeps the register
in a loop through its own hold logic, and the floorplan step of the router
removes it together with that logic. The RTL is unchanged here.

The check now runs two jobs (Tool flow, section "Layout and equivalence"),
and the routed netlist counts as proved only if both pass. Both let the
registers pair freely, start the netlist from any power-up state that the
golden design can also take, compare every output and the pins of the eight
macros, use no reset, and run on two threads with a memory budget of 8 GB
and 30 minutes:

.. list-table::
   :header-rows: 1

   * - Job
     - Golden and candidate
     - Unknown values of the golden
     - Hints
     - Result on ``bw_dma``
   * - ``rtl_synth``
     - RTL reference, synthesized netlist
     - don't-care (the reference has one x finding, ``x Const``)
     - synthesis stages
     - proved in 66 s (101 s of CPU time) at 4.7 GB
   * - ``synth_routed``
     - synthesized netlist, routed netlist
     - free (the netlist has none)
     - none
     - proved in 13 s at 0.8 GB

Both results come from ``make pnr-equiv-dma`` on the routed netlist of
release 1.0, run with a budget of 20 minutes (``EQ_WALL_S=1200``). Each job
compared 1,566 output bits and the 2,136 pins of the eight macros. In
``rtl_synth`` the checker used the synthesis stages to the end, between
42,270 register bits in the RTL and 38,149 in the synthesized netlist. In
``synth_routed`` the 533 register bits without a partner are those that the
router removed. Two earlier trials of ``rtl_synth`` with a
memory budget of 2 GB ran out of memory, once with all 29 stages and once
with six of them, so the job keeps its 8 GB.

``EQ_GOLDEN_X`` and ``EQ_RESET`` still select the stricter settings for both
jobs.

Gate level
~~~~~~~~~~

``make gate-reset`` runs the synthesized netlist of each laid-out unit
(``make gate-reset-<unit>`` for one of ``reg``, ``cmd``, ``wr``, ``dma`` and
``spm``) in the simulator, with the kit's functional cell models, our own
macro models and no timing. ``GATE_NETLIST`` takes another netlist of the
unit, such as the routed one. Every register starts unknown, and each
testbench first checks that some control output is unknown before reset. It
then holds every input idle, asserts reset, and checks in reset and for
eight cycles after release that every control output is known. The
testbenches of ``bw_cmd``, ``bw_wr``, ``bw_dma`` and ``bw_spm`` also check
that no valid or ready is high in reset, and that ``bw_wr`` is idle and
``bw_cmd`` not busy after release. Data outputs fed by unreset
registers are not checked, except the register contents of ``bw_reg``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Control outputs checked
     - Synthesized netlist
     - Routed netlist
   * - ``bw_reg``
     - ``apb_pready``, ``apb_pslverr``, ``irq``, ``job_start``,
       ``ring_head_wr_valid``
     - passed
     - passed
   * - ``bw_cmd``
     - ``busy``, ``done``, ``fault``, ``fault_code``, ``fault_index``,
       ``head``, ``fetch_req_valid``, ``fetch_rsp_ready``, ``op_valid``,
       ``abort``, ``frame_start``, ``wnote_valid``, ``wring_full``,
       ``wring_open``, ``perf_retired``, ``perf_stall``
     - passed (``make synth-part-cmd``)
     - passed
   * - ``bw_wr``
     - ``idle``, ``wr_in_ready``, ``wr_flush_done``, ``wr_flush_resp``,
       ``wr_aw_valid``, ``wr_w_valid``, ``perf_record``
     - passed
     - passed
   * - ``bw_dma``
     - ``idle``, every valid and ready, ``perf_rd_beat``, ``perf_wr_beat``
     - passed
     - passed
   * - ``bw_spm``
     - ``lane_req_ready``, ``lane_rsp_valid``
     - passed (``make synth-part-spm``)
     - not run

With the reset pin of the ``chunk_valid`` register of ``bw_wr`` tied off in a
copy of the netlist, ``make gate-reset-wr`` failed on ``idle`` in reset, as
it should. The same had been done for ``job_start`` of ``bw_reg``.

Stitched layout build
~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs top-level cases on the layout build (``MX_DIM=8``,
``GGU_PIPES=8``) as netlists. Each unit takes its routed netlist where a
layout of it exists under ``build/pnr``, else the netlist synthesized for its
layout, else one that ``make gate-synth-<unit>`` synthesizes at the layout
size. These runs use low effort, because the netlists serve simulation only
and the whole set has to fit beside other work, so their timing is not
quoted. ``make gate-glue`` synthesizes ``bw_top`` with every unit a black box.
Its module is renamed ``bw_top_glue`` and the parameters of the boxes are
dropped, because each unit netlist is built at one size. The shell
``dv/gate/bw_top_gates.sv`` gives the glue the name and parameters of
``bw_top`` and stops a testbench built at another size. The top-level
testbench then runs unchanged, without its bound checkers, which name RTL
signals. The simulator uses lean cell models (below), our macro models and
no timing, and every register starts unknown, so the case also shows that
the block leaves reset from X. ``GATE_CASES`` (``fence_only`` by default)
and ``GATE_RUNS`` (``60:1``) choose the cases and runs, and
``netlists.txt`` beside the logs lists the netlist of each unit.
``make gate-reset-top`` holds the inputs idle, asserts reset and checks that
``apb_pready``, ``apb_pslverr``, every AXI valid and ready and ``irq`` are
known in reset and for 16 cycles after it, that no valid or ready and no
interrupt is high in reset, and that no interrupt follows.

The stitched targets run on cell models that ``dv/gate/cell_models.py``
writes from the Liberty files of synthesis into ``build/gate/cells.v``.
Each combinational output is one continuous assignment of its Liberty
function, and each flip-flop or latch one always block that starts unknown.
The kit's own models also carry the gates and notifiers of their timing
checks, which stay in the design when timing is left out and add about
40 percent to the simulator's memory. On the ``bw_spm``
netlist of ``make gate-synth-spm`` (357,644 cells), ``make gate-reset-spm``
peaks at 773 MB on the kit's models and at 554 MB on the lean ones. The
clock-gating cells have a state table and get no model, so a netlist that
used one would not compile. ``GATE_MODELS=kit`` runs the stitched targets on
the kit's models.

``make gate-cells`` checks every lean model against the kit's model of the
same cell in the simulator. Each combinational cell is driven with every
input value of 0, 1 and X, and each sequential cell with a random walk of
0 and 1 over 400 steps, compared from the step at which the kit's model has left its
unknown start. All 192 models agree (201,736 compares). The first version
of the flip-flop with both set and reset (``DFFASRHQNx1``) missed that
releasing one of them hands the state to the other at once, and the check
caught it. The five unit netlists of ``make gate-reset`` synthesized at low
effort pass their reset testbenches on both sets of models (``make
gate-reset-<unit> GATE_NETLIST=build/gate/syn/<unit>/bw_<unit>.v``, with
``GATE_CELLS=build/gate/cells.v`` for the lean ones).

No layout was in the build folder of this run, so every unit came from
``make gate-synth-<unit>`` at low effort:

.. list-table::
   :header-rows: 1

   * - Unit
     - Kept modules
     - Cells
     - Synthesis peak (GB)
   * - ``bw_ggu`` (8 pipelines)
     - ``bw_ggu_pipe`` kept
     - 3,321,623
     - 2.9
   * - ``bw_vec``
     -
     - 1,371,469
     - 3.9
   * - ``bw_tile``
     -
     - 1,134,989
     - 3.7
   * - ``bw_smp``
     -
     - 894,731
     - 3.1
   * - ``bw_mx`` (8 by 8)
     - ``bw_mx_pe`` kept
     - 461,245
     - 0.8
   * - ``bw_spm``
     -
     - 357,644
     - 1.8
   * - ``bw_dma``
     -
     - 163,147
     - 0.7
   * - ``bw_dcache``
     -
     - 139,580
     - 0.7
   * - ``bw_wr``
     -
     - 129,053
     - 0.8
   * - ``bw_cmd``
     -
     - 59,654
     - 0.4
   * - ``bw_reg``
     -
     - 20,841
     - 0.2
   * - glue of ``bw_top``
     - units as black boxes
     - 15
     - 0.2

The stitched netlist has 8,053,991 cells in 740 MB of netlist text. On the
kit's models an earlier build of it compiled with a peak of about 9 GB and
ran in about 7.9 GB, and every attempt of ``make gate-top`` on it was
stopped for lack of memory before it printed a result. In a trial by hand
with one and two copies of the ``bw_spm`` netlist in one simulation, a cell
instance cost about 1.2 kB on the kit's models and 0.8 kB on the lean ones, and the
simulator kept about three bytes for every byte of netlist text it read,
so we expected about 8.5 GB for the stitched netlist on the lean models.
Both targets ran to the end on the lean models and stayed below that
figure. Times are wall times with the compile, on the shared machine, and
memory is the peak resident size of the make call:

.. list-table::
   :header-rows: 1

   * - Target
     - Result
     - Time (s)
     - Peak (GB)
   * - ``make gate-reset-top``
     - passed
     - 11
     - 5.9
   * - ``make gate-top GATE_CASES=fence_only`` (60 cycles of latency,
       backpressure seed 1)
     - passed, 92 checks, none failed, 186 cycles
     - 22
     - 7.0

In the reset run ``apb_pready``, ``apb_pslverr``, every AXI valid and ready
and ``irq`` were known in reset and for 16 cycles after release, no valid,
ready or interrupt was high in reset, and no interrupt followed. With the
reset pin of the ``ready_q`` register of ``bw_reg`` tied off in a copy of
its netlist, the same testbench on the stitched build failed on
``apb_pready`` unknown in reset, as it should. This run was made by hand
with the command of ``make gate-reset-top`` and the copy in place of the
``bw_reg`` netlist.

Two earlier trials ran by hand on the kit's models, not through a make
target, with the same glue, shell and testbench, but with ``bw_mx``,
``bw_vec``, ``bw_smp``, ``bw_tile`` and ``bw_ggu`` as RTL at the layout size
and the other six units as netlists, ``bw_dma`` routed (about one million
cells):

* ``fence_only`` at 60 cycles of latency and backpressure seed 1 passed,
  with 92 checks and none failed, in 186 cycles and 48 seconds of wall time
  with the compile, at a peak of 2.4 GB.
* The reset testbench of ``make gate-reset-top`` passed in the same build.
  With the reset pin of the ``ready_q`` register of ``bw_reg`` tied off in a
  copy of its netlist, it failed on ``apb_pready`` unknown in reset, as it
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
* ``bw_spm`` has no completed layout. Its synthesis in ``make pnr-spm``
  (15 lanes, with the aim) gave 353,096 cells and 39,019 registers, with a
  layout estimate that meets the clock by 1 ps from ``lane_req_addr[103]``
  to ``lane_req_ready[7]``. The last run took six threads. Global placement
  took 25 minutes at a peak of 5.3 GB on the 647 um die, and its timing
  repair added 14,093 buffers. The clock-tree step was stopped after 53
  minutes at 9.7 GB, in the legalization after hold repair, so global
  routing was not reached on the 647 um die. The earlier run on the 723 um
  die began global routing with an overflow of 10.1 million tracks on 1.53
  million gcell edges and was stopped with 6.9 million left.
  No routed netlist exists, so ``make pnr-equiv-spm`` was not run.
* The clock tree of ``bw_spm`` has a latency of 733 to 759 ps at WC, about
  five times that of the routed ``bw_reg`` (155 ps). The port budgets of the
  constraints count from the clock root and stand for a tree of the latency
  of the other units, so on this die they fail in both directions:

  * Setup. After the tree, setup repair met every endpoint but the 15
    ``lane_req_ready`` outputs. The worst is -862 ps from
    ``lane_req_addr[80]`` to ``lane_req_ready[4]``. A lane's ready depends on
    its own address in the same cycle because a read returns its data a
    fixed four cycles after acceptance (``BW_SPM_RD_LAT``), and the fetch
    units of ``bw_mx``, ``bw_tile``, ``bw_smp`` and ``bw_vec`` count on that.
    A register slice at the port would vary the latency, so we did not add
    one.
  * Hold. The minimum input delay is 60 ps, so before repair 20,551
    endpoints missed hold. Each write-data bit of a lane fans out to all 28
    banks, and the same paths have little setup slack left, so padding them
    by the tree's latency takes setup away. The stock repair stopped at its
    limit of 127,133 buffers with the removal of ``lane_rsp_valid[7]`` from
    ``rst_n`` still 615 ps short. The second pass, with the cap raised to
    half the instances, added 126,574 more and left the inputs up to 577 ps
    short (into ``g_response[9].bank_pipe[0][4]``). The router reported that
    the rows beside the crossbar were packed where 2,993 hold fixes wanted
    their cells, so each fix moved cells that cost setup, and setup at
    ``lane_req_ready`` fell from -862 to -900 ps.

  The constraints were not changed for this unit.
* ``bw_smp`` and ``bw_tile`` were not laid out on this RTL. They synthesize
  to 0.85 and 0.99 million cells, two to three times ``bw_spm``, so neither
  was started on the machine that could not hold the layout of ``bw_spm``.
* ``make pnr-vec`` was stopped after global routing, so ``bw_vec`` has no
  routed layout and no proof of a routed netlist (section "Results" above).
* ``bw_tile`` has no flat layout. Only the probe lane is laid out, and the
  rest of the unit is laid out as the parent of its lanes (see "Layout").
* The probe lane has no passing element layout, because detailed routing up
  to M5 does not clear its DRC violations (``make pnr-tile_lane``, section
  "Layout"). ``make pnr-tile`` was not run.
* ``make pnr-smp`` has no routed result. It fails setup and hold after its
  clock tree under the unit-alone port budgets, and its global routing was
  killed at 10.5 GB (section "Results" above). Making the homography and the lanes
  elements, and laying the elements out denser, were not tried.
* The proof of ``bw_ggu_pipe`` from the RTL to its synthesized netlist is
  undecided, module by module as well as flat, so its row reads
  "undecided" (section "Results" above). Its layout with the kept modules
  meets every other target, and the routed netlist is proved equal to the
  synthesized one.
* ``make pnr-ggu``, the whole of ``bw_ggu`` with its eight pipelines as
  macros, was stopped in its clock-tree step, on the abstract of the pipeline
  layout above. Synthesis gave 203,363 cells around the macros. The die is
  about 1,450 um a side at 55 percent utilization, and the clock tree has a
  latency of 994 to 1,712 ps at WC with 718 ps of skew. Timing repair after
  the tree began at a worst slack of -6,026 ps on 47,307 endpoints (the worst into ``in_item`` of a pipeline
  macro), so the run was ended there, with no global routing and no proof.
* ``make pnr`` as a whole was not run. ``make pnr-report`` fails on the
  undecided proof of ``bw_ggu_pipe``, on the units that miss, and on the
  missing reports of ``bw_tile``, ``bw_ggu`` and the other parents without
  a routed layout.
* ``fence_only`` is the only case of ``make gate-top`` that has run on the
  whole stitched netlist, and neither stitched target has run on the kit's
  cell models (``GATE_MODELS=kit``).
