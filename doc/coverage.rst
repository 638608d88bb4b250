Coverage
========

We measure line and branch coverage of the RTL with Verilator. CI does not
run it, because the flow has not been shown to fit the two-core budget of
CI (see "Cost in CI"). Each unit test target is built with ``--coverage-line --coverage-user``
under ``build/cov/`` and runs unchanged, with the same sources and
arguments, and every run writes its own data file. In the CI form of the flow
(``make ci-checks``) these runs are the unit tests, so the unit tests are
built and run once. The top level is
built the same way at the layout size (``MX_DIM=8``, ``GGU_PIPES=8``) and
runs a short fixed list of top-level cases in Verilator. The data files are
merged with ``verilator_coverage --write``, and ``dv/cov/report.py`` counts
the points that lie in files under ``rtl/``. Files outside ``rtl/``
(testbenches, bound checkers and models) are left out of the figures, apart
from the cover points of the top-level testbench.

How the figures are counted
---------------------------

* A line is covered when every block that spans it has run at least once.
* Branches are the arms of ``if`` and ``else`` (an implicit ``else``
  included), of ``?:`` and of ``case`` statements.
* Points are merged over instances and parameter sets, so a line counts as
  covered when any instance ran it.
* Continuous assignments carry no line point in Verilator. A datapath written
  as ``assign`` statements adds few lines, and only its ``?:`` arms count as
  branches.
* A unit passes when its files in ``rtl/<unit>/`` reach 90% of lines and 90%
  of branches, and the merged figure over all units must reach 90% of each
  as well.

Exclusions are listed in ``dv/cov/exclusions.txt``, one per line, as the
file, the line range (or ``all`` for the whole file) and the reason. A range
may only be excluded for a reason that holds for the code itself, such as a
simulation model of a macro. The only entry is ``rtl/top/bw_top.v``, which
holds instances and continuous assignments only, so Verilator gives it no
point. A unit whose files are all excluded is reported as excluded instead
of failing as unmeasured.

Cover points
------------

The cover points of the test plan are covergroups in the top-level
testbench (``dv/tb/bw_tb.sv``), listed in ``doc/verification.rst``. Verilator
returns zero from ``get_coverage()``, so the report reads the count of every
bin from the merged data file. It prints each bin with its count and then the
bins that no run hit. A bin that is not hit does not fail the report, because
some bins need runs that the coverage flow leaves out (see below).

When the report fails
---------------------

``make coverage`` and ``make coverage-report`` fail when:

* a unit or the merged figure is below 90% of lines or of branches,
* a unit has no data, or the merged data file is missing,
* a line of a data file cannot be parsed,
* a unit test or a top-level test that feeds the figures failed or did not
  write its closing line.

The report is also written to ``build/cov/report.txt``.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make coverage``
     - Every unit test and the top-level list with coverage, then the
       merged report.
   * - ``make coverage-units``
     - Every unit test with coverage.
   * - ``make coverage-top``
     - The top-level build with coverage and its list of cases.
   * - ``make coverage-build-top``
     - The top-level build with coverage alone.
   * - ``make test-other``
     - The tests of ``make test`` that the two targets above do not run:
       the model's self-tests, the multiply-add vectors of the Gaussian
       unit and every top-level test in the team simulator. Together the
       three targets run every test of ``make test`` once.
   * - ``make coverage-report``
     - The merged report over the data already in ``build/cov/``.
   * - ``make coverage-<unit>``
     - The unit's own tests, with figures for ``rtl/<unit>/`` only.

The CI form of the flow makes the cases first (``make ci-cases``), runs the
three targets inside ``make ci-checks`` and then ``make coverage-report``,
which fails as listed above. ``.ci/run`` does not call it yet, and runs
``make test`` without coverage instead. The team simulator's
runs inside the unit test targets run there as well but write no coverage
data. Each test target prints its wall time and its CPU time.

Top-level runs in Verilator
---------------------------

Only the default build is built, because the minimal build differs only in
generate branches and constant selects. The unit tests of ``bw_dcache`` and
``bw_tile`` build their minimal branches in Verilator, while the
``bw_ggu`` core without SH bands 2 and 3 runs only in the team simulator.

The build runs in two steps (``make coverage-build-top``). Verilator writes
the C++ and exits, and make then compiles it in 24 groups with two
compilers (``COV_TOP_GROUPS``, ``COV_TOP_JOBS``). Under ``--build`` the
front end stayed resident while its two default groups compiled, which took
about 11 GB and did not finish on the shared machine. In two steps the
front end peaks at 4.0 GB and each compiler at 0.8 GB.

At the layout size Verilator simulates about 300 cycles per CPU second, so
the list is kept short:

* the register test (``+test=regs``),
* the 26 fault and control cases of ``COV_TOP_CASES`` (``dv/cov/cov.mk``)
  at 60 cycles of latency with backpressure patterns 1 and 2, each fault
  case followed by ``dma_roundtrip`` without a reset,
* the fault cases of ``COV_TOP_SLOW_CASES`` at 200 cycles with pattern 1
  and at 400 cycles with pattern 3, for the cover points of faults by
  latency,
* the five runs of ``make test-top-reset``, for the reset cover points.

Left out of the Verilator runs are the encoder jobs (``e2e_small`` alone runs
for 601,232 cycles at 60 cycles of latency, about 35 CPU minutes there), the
cases of the minimal build and ``test-top-jobs``. All of them run whole in
the team simulator in the same CI run, and their RTL is covered by the unit
tests.

Note that a run writes its data file only when the simulation ends without a
failed check. A run stopped by a time-out, by a failure or by hand leaves no
coverage behind, and its failed case fails the report.

Results
-------

The figures below come from ``make coverage-report`` over the data of
``make coverage-units`` and ``make coverage-top`` on this RTL. Every unit
test and every top-level run passed (the top level gave 75 passed, 0
failed), and the report passed. The merged columns count the unit's files
over every test, and the own columns over the unit's own tests alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines, merged
     - Branches, merged
     - Own lines
     - Own branches
   * - bw_cmd
     - 99.6% (251/252)
     - 98.8% (159/161)
     - 99.2%
     - 98.8%
   * - common
     - 99.3% (1140/1148)
     - 100.0% (1241/1241)
     - 99.2%
     - 100.0%
   * - bw_dcache
     - 99.3% (140/141)
     - 95.8% (92/96)
     - 99.3%
     - 95.8%
   * - bw_dma
     - 100.0% (286/286)
     - 99.6% (235/236)
     - 100.0%
     - 99.6%
   * - bw_ggu
     - 99.8% (875/877)
     - 98.7% (471/477)
     - 99.8%
     - 98.3%
   * - bw_mx
     - 93.7% (384/410)
     - 92.8% (309/333)
     - 92.9%
     - 91.6%
   * - bw_reg
     - 100.0% (92/92)
     - 98.7% (75/76)
     - 100.0%
     - 98.7%
   * - bw_smp
     - 99.2% (377/380)
     - 96.5% (330/342)
     - 99.2%
     - 96.2%
   * - bw_spm
     - 100.0% (33/33)
     - 100.0% (24/24)
     - 100.0%
     - 100.0%
   * - bw_tile
     - 98.1% (684/697)
     - 96.5% (638/661)
     - 98.1%
     - 96.5%
   * - bw_vec
     - 99.3% (845/851)
     - 97.6% (643/659)
     - 99.3%
     - 97.3%
   * - bw_wr
     - 100.0% (103/103)
     - 98.8% (79/80)
     - 100.0%
     - 98.8%
   * - All units
     - 98.9% (5210/5270)
     - 97.9% (4296/4386)
     -
     -

The lowest unit is ``bw_mx`` with 93.7 percent of lines and 92.8 percent
of branches. The top level adds points that no unit test builds, such as
the parts of ``bw_ggu`` at eight pipelines, so a merged total can exceed
the unit's own total.

The only exclusion is ``rtl/top/bw_top.v``, as listed above. The files
with no point at all (``bw_fp16_mac``, ``bw_mul_csa``, ``bw_prefix_add``,
``bw_mx_array`` and the three ``bw_vec_lanes_*`` modules) hold only
instances and continuous assignments. Two more, ``bw_ggu_queue`` and
``bw_ggu_round_fp``, were in the file list of the Gaussian unit but
instantiated nowhere. The measurement found them, and they were deleted
after it.

The cover points hit 64 of 74 bins. The ten bins not hit are:

* ``cg_axi_response``: a record write and a plain write answered with
  DECERR, because no short-list case maps a write address to an
  undecoded region,
* ``cg_counter``: ``dc_lookups``, ``dc_hits`` and ``smp_slices``, because
  the sampler and the depth cache run only in encoder jobs, which the
  Verilator list leaves out,
* ``cg_job``: no backpressure at any latency (the testbench draws none
  outside the throughput targets), and light backpressure at 400 cycles.

Cost in CI
----------

CI must finish within 90 minutes on two cores. On this RTL we measured the
parts of the coverage flow one at a time on six cores of the shared machine
at a load average of about 10, so CPU times (user plus system) are the
figures that count. The flow was not run as a whole on two cores.

.. list-table::
   :header-rows: 1

   * - Part
     - Make target
     - CPU time
     - Wall time
   * - Top-level build with coverage, Verilator front end
     - ``make coverage-build-top``
     - 194 s, 4.0 GB
     - 200 s
   * - Top-level build with coverage, C++ in 24 groups
     - ``make coverage-build-top``
     - 663 s, 0.8 GB per compiler
     - 1,015 s, mostly with one compiler
   * - Top-level runs with coverage (the register test, the two case lists
       and five reset runs), three simulations at once
     - ``make coverage-run-top``
     - 746 s
     - 857 s
   * - The twelve unit tests with coverage
     - ``make coverage-units``
     - 4,265 s (``test-smp`` 1,103 s, ``test-vec`` 850 s, ``test-tile``
       635 s)
     - run one after the other
   * - Merged report
     - ``make coverage-report``
     - under 10 s
     -

The top-level part adds about 27 CPU minutes to CI. The unit tests with
coverage replace the unit tests of ``make test``, and their cost without
coverage was not measured on this RTL, so only the top-level part is a
known addition. The earlier figures below come from the CI form of the
flow as it then was.

We ran the CI form of the
coverage flow (``.ci/run`` as it then was) under
``taskset -c 0,1`` in a clean clone with an empty HOME, on the shared
machine at a load average of 25 to 33 on its eight cores, so wall times are
far above those of an idle machine and CPU times (user plus system) are the
figures that count. CPU time also grows under such a load, so each figure is
an upper bound.

.. list-table::
   :header-rows: 1

   * - Part
     - Make target
     - CPU time
     - Wall time
   * - Verilator lint of one build at full size
     - ``make lint-default``
     - 138 s when the kernel stopped it for lack of memory (8 GB); a whole
       run of ``make lint-minimal`` took 445 s in an earlier measurement
     - 220 s until stopped
   * - ``bw_mx`` alone at ``DIM=32``, Verilator ``-Wall``
     - ``verilator --lint-only -Wall`` of ``rtl/common/common.f`` and
       ``rtl/mx/mx.f`` with ``--top-module bw_mx -GDIM=32``
     - 238 s and 5.0 GB, against 16 s at ``DIM=8``
     - 270 s
   * - ``test-ggu`` with coverage
     - ``make coverage-run-ggu``
     - 361 s
     - 429 s
   * - ``test-mx`` with coverage
     - ``make coverage-run-mx``
     - 495 s
     - 919 s
   * - ``test-smp`` with coverage
     - ``make coverage-run-smp``
     - 670 s
     - 1,015 s
   * - ``test-common`` with coverage
     - ``make coverage-run-common``
     - 263 s
     - 535 s
   * - ``test-cmd`` with coverage
     - ``make coverage-run-cmd``
     - 97 s
     - 276 s
   * - ``test-tile`` with coverage
     - ``make coverage-run-tile``
     - 938 s
     - 1,826 s
   * - The Gaussian unit's multiply-add vectors
     - ``make test-ggu-efma``
     - 19 s
     - 44 s
   * - The model's self-tests
     - ``make test-model``
     - 125 s
     - 284 s
   * - Top-level register, job and reset tests in the team simulator
     - ``make test-top-regs``, ``test-top-jobs``, ``test-top-reset``
     - 79, 85 and 97 s
     - 146, 162 and 177 s
   * - Proofs
     - ``make formal``
     - 219 s
     - 424 s
   * - Design read of both builds
     - ``make elab``
     - 16 s
     - 46 s
   * - All 125 cases from the model
     - ``make cases``
     - 373 s, of which CI makes only the cases it runs
     - 413 s at ``-j2``
   * - Top-level build with coverage, Verilator front end
     - ``make coverage-run-top``
     - 341 s and 3.6 GB for Verilator itself. With the default grouping its
       C++ came in two groups of about 3.5 GB each, which had taken 264 s
       each when the build was stopped by a lack of memory. A second try in
       twelve groups was stopped by hand when the machine had no memory
       left.
     - 674 s until stopped
   * - One fifteen-row set of mutant short tests
     - ``python3 dv/mutants/run.py`` on the rows of ``dv/mutants/quick.mk``
     - 0 to 30 s a row, 110 s for the fifteen rows
     - 1 to 33 s a row

The levers of that flow are these, and the last three are in ``.ci/run`` as well:

* The unit tests run once, with coverage, as the unit tests of CI and as the
  start of the mutant copies.
* Every check runs in one make call (``make ci-checks``), so the cores stay
  busy to the end. The two lints and the top-level coverage build run one
  after the other in one job, because each takes several gigabytes.
* The team simulator runs its two-state part in its fast forms, which took
  ``compute_mix`` from 54 to 31 CPU seconds at the same cycle count.
* Each top-level target makes only the cases it runs.
* Fifteen mutant rows run the simulator runs of their unit's test alone,
  each seen to kill its row, and every mutated copy is read by slang
  (about a second) in place of a Verilator lint of the unit, which had
  taken over 50 s of CPU time for ``bw_ggu`` with its 32 default pipelines
  and was still running.

The two-core run did not finish before the end of this release, so its
length is not known. It was stopped after the parts above, with the unit
tests of bw_dcache, bw_dma, bw_reg, bw_spm, bw_vec and bw_wr, the mutant
proofs, the top-level cases in the team simulator and the mutants still to
run. The parts above add up to 60 CPU minutes. From the
measurements above and earlier ones, a whole run needs about 145 CPU minutes
on this machine under this load, so two cores need at least 73 minutes. The
longest chain is the lints and the top-level coverage build, which run one
after the other (about 15 minutes of lint and at least 15 of build), and
the longest single unit test is ``test-tile`` with coverage (16 CPU
minutes).

Note that make puts a target whose prerequisites are still being made
behind every later target of the same call. In this run the top-level cases
waited for the cases that the stopped lint chain had also asked for, and had
not started after an hour. ``make ci-checks`` now goes after
``make ci-cases``, a step of its own, and runs the lints and the coverage
build in one recipe (``ci-heavy``), which this run did not have and which
have not been run since.

Testbench faults found in Verilator
-----------------------------------

Two faults of the testbench kept the top level from running in Verilator.
The case runner aborted with ``free(): invalid pointer`` when a task that
waits was called with a ``?:`` of two strings, which is now assigned to a
variable first. Verilator's ``$sscanf`` returns -1 rather than the count of
items read when a line ends before the format, so the counter file of every
case was rejected. Each line kind is now read with its own format.

With both fixed, ``fence_only`` passes in Verilator (91 checks, 0 failed).

On this RTL ``e2e_small`` ran to its end in the plain Verilator build at the
layout size (the default build of ``TOP_ENGINE=vl``), three runs at once
through ``dv/tb/run_cases.sh``:

.. list-table::
   :header-rows: 1

   * - Latency and seed
     - Result
     - Cycles
     - CPU time
   * - 60, seed 1
     - 187 checks, 0 failed, 188,480 bytes equal to the model's
     - 591,676
     - 1,992 s
   * - 60, seed 2
     - 187 checks, 0 failed, 188,480 bytes equal to the model's
     - 593,926
     - 2,007 s
   * - 400, seed 3
     - 187 checks, 0 failed, 188,480 bytes equal to the model's
     - 659,353
     - 2,212 s

The three runs wrote the same memory and took 61 minutes together, and
each simulator used 52 MB. The seed sets both the
backpressure pattern and Verilator's random start values
(``+verilator+seed``). The ``bw_mx`` checker ``a_idle_quiet``, which fired
once in an earlier Verilator run of ``e2e_small`` with an unrecorded seed,
fired in none of these runs, so its first report stays unexplained.

The plain build took 254 s and 3.96 GB in Verilator's front end and 659 s
and 3.56 GB to compile its four C++ groups with one compiler.
