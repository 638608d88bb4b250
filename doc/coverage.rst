Coverage
========

We measure line and branch coverage of the RTL with Verilator. Each unit
test target is built with ``--coverage-line --coverage-user`` under
``build/cov/`` and runs unchanged, with the same sources and arguments, and
every run writes its own data file. The top level is built the same way at
the layout size (``MX_DIM=8``, ``GGU_PIPES=8``) and runs the top-level tests
in Verilator. The data files are merged with ``verilator_coverage --write``,
and ``dv/cov/report.py`` counts the points that lie in files under ``rtl/``.
Files outside ``rtl/`` (testbenches, bound checkers and models) are left out
of the figures, apart from the cover points of the top-level testbench.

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
file, the line range and the reason. A range may only be excluded for a
reason that holds for the code itself, such as a simulation model of a
macro. The list is empty at present.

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
     - Every unit test and the top-level tests with coverage, then the
       merged report.
   * - ``make coverage-units``
     - Every unit test with coverage.
   * - ``make coverage-top``
     - The top-level tests in Verilator with coverage.
   * - ``make test-other``
     - The tests of ``make test`` that the two targets above do not run
       whole: the model's self-tests, ``test-top-cases`` in the team
       simulator and the multiply-add vectors of the Gaussian unit.
       Together the three targets run every test of ``make test`` once.
       CI runs ``make test`` instead, because the top-level runs in
       Verilator would take it past its time limit.
   * - ``make coverage-report``
     - The merged report over the data already in ``build/cov/``.
   * - ``make coverage-<unit>``
     - The unit's own tests, with figures for ``rtl/<unit>/`` only.

The team simulator's runs inside the unit test targets run there as well
but write no coverage data. Each test target prints its wall time and its
CPU time.

The top level runs ``test-top-regs``, ``test-top-jobs``, ``test-top-reset``
and ``test-top-cases`` in Verilator. The default and the minimal build are
built one after the other, because each takes several gigabytes. At the
layout size Verilator simulates a
few hundred cycles a second, so ``test-top-cases`` runs the cases of
``COV_TOP_CASES`` (``dv/cov/cov.mk``) once each, at 60 cycles of latency and
backpressure pattern 2, and the fault cases of ``COV_TOP_SLOW_CASES`` once
more at 400 cycles with pattern 3. The encoder jobs are left out, because
``e2e_small`` alone runs for 601,232 cycles at 60 cycles of latency, which is
over half an hour in Verilator. Their RTL is covered by the unit tests.

Note that a run writes its data file only when the simulation ends without a
failed check. A run stopped by a time-out, by a failure or by hand leaves no
coverage behind.

Results
-------

On the RTL of this release every unit has figures of its own tests, and
each is above 90 percent of its lines and branches. They come from ``make
coverage-units`` in a run of the CI flow with coverage in a clean clone, on
the RTL before the tile checker took its fault register from the PATH
sequencer (a change of the checker only), read per unit with
``dv/cov/report.py``. That run was stopped during the top-level runs in
Verilator, so the top level, the merged figure and the cover points were not
measured on this RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Own lines
     - Own branches
     - Tests under coverage
   * - bw_cmd
     - 99.2% (250/252)
     - 98.8% (159/161)
     - 10 passed, 0 failed
   * - common
     - 99.2% (1133/1142)
     - 100.0% (1231/1231)
     - 14 passed, 0 failed
   * - bw_dcache
     - 99.3% (140/141)
     - 95.8% (92/96)
     - 5 passed, 0 failed
   * - bw_dma
     - 100.0% (273/273)
     - 99.6% (223/224)
     - 40 passed, 0 failed, 2 known issues
   * - bw_ggu
     - 99.7% (791/793)
     - 96.6% (402/416)
     - 17,641 passed, 0 failed
   * - bw_mx
     - 92.9% (380/409)
     - 91.6% (305/333)
     - 27 passed, 0 failed
   * - bw_reg
     - 100.0% (92/92)
     - 98.7% (75/76)
     - 4 passed, 0 failed
   * - bw_smp
     - 99.2% (366/369)
     - 94.2% (322/342)
     - 5 passed, 0 failed
   * - bw_spm
     - 100.0% (33/33)
     - 100.0% (24/24)
     - 4 passed, 0 failed
   * - bw_tile
     - 98.1% (684/697)
     - 96.5% (638/661)
     - 52,784 passed, 0 failed
   * - bw_vec
     - 99.3% (845/851)
     - 97.3% (641/659)
     - 16 passed, 0 failed
   * - bw_wr
     - 100.0% (103/103)
     - 98.8% (79/80)
     - 22 passed, 0 failed

The figures that follow are from an intermediate RTL of this release.

The figures below come from ``make coverage-units``, stopped during
``test-smp`` because the machine was overloaded, and read with ``make
coverage-report``. Each unit's figure merges its own tests with those of the
other units that ran, and the last two columns count its own tests only. The
report failed, as it must, because five units and the top level have no
finished run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Own lines
     - Own branches
     - Tests under coverage
   * - bw_cmd
     - 100.0% (252/252)
     - 99.4% (160/161)
     - 99.2%
     - 98.8%
     - 10 passed, 0 failed
   * - common
     - 100.0% (1062/1062)
     - 100.0% (1180/1180)
     - 100.0%
     - 100.0%
     - 10 passed, 0 failed
   * - bw_dcache
     - 99.3% (140/141)
     - 95.8% (92/96)
     - 99.3%
     - 94.8%
     - 5 passed, 0 failed
   * - bw_dma
     - 100.0% (273/273)
     - 99.6% (223/224)
     - 100.0%
     - 99.6%
     - 40 passed, 0 failed, 2 known issues
   * - bw_ggu
     - 99.7% (764/766)
     - 97.9% (423/432)
     - 99.7%
     - 96.7%
     - 17,641 passed, 0 failed
   * - bw_mx
     - 93.4% (382/409)
     - 92.4% (306/331)
     - 92.9%
     - 91.5%
     - 25 passed, 0 failed
   * - bw_reg
     - 100.0% (92/92)
     - 98.7% (75/76)
     - 100.0%
     - 98.7%
     - 4 passed, 0 failed

Not measured in this release:

* bw_smp, bw_spm, bw_tile, bw_vec and bw_wr, whose coverage runs did not
  start or were stopped. Their figures in the report (for example 61.3% of
  the lines of bw_tile) come from other units' tests only and do not count.
* The top level. ``test-top-regs`` passed in Verilator with coverage (3
  passed, 0 failed), and ``test-top-jobs`` was stopped. ``rtl/top`` holds no
  line point, because ``bw_top`` is instances and continuous assignments.
* The cover points. The partial data hit 28 of 74 bins. That build told a
  fetch apart only inside the ``ring`` region of a case, so the ring reads
  of ``test-top-regs`` and ``test-top-jobs`` counted as other reads. The
  testbench now takes the ring from the ring registers as last written.

Top-level runs in Verilator
---------------------------

Two faults of the testbench kept the top level from running in Verilator.
The case runner aborted with ``free(): invalid pointer`` when a task that
waits was called with a ``?:`` of two strings, which is now assigned to a
variable first. Verilator's ``$sscanf`` returns -1 rather than the count of
items read when a line ends before the format, so the counter file of every
case was rejected. Each line kind is now read with its own format.

With both fixed, ``fence_only`` passes in Verilator (91 checks, 0 failed),
and ``e2e_small`` at 60 cycles of latency with backpressure seed 2 ran to
its end in 601,232 cycles with all 188,480 expected bytes equal to the
model's. That run used the build before the second fix, so its two counter
lines were rejected. The ``bw_mx`` checker ``a_idle_quiet``, which fired
once in an earlier Verilator run of ``e2e_small``, did not fire in that run,
in a run at 400 cycles with seed 3 that was stopped past 600,000 cycles, or
in a run at 60 cycles with seed 1 stopped at 200,000 cycles.
