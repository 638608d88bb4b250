Coverage
========

We measure line and branch coverage of the RTL with Verilator. Each unit
test target and the top-level test targets are built a second time with
``--coverage-line --coverage-user`` under ``build/cov/``. The tests run
unchanged with the same sources and arguments, and every run writes its own
data file. The data files are merged with ``verilator_coverage --write``, and
``dv/cov/report.py`` counts the points that lie in files under ``rtl/``.
Files outside ``rtl/`` (testbenches, bound checkers and models) are left
out of the figures.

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
  of branches.

Exclusions are listed in ``dv/cov/exclusions.txt``, one per line, as the
file, the line range and the reason. A range may only be excluded for a
reason that holds for the code itself, such as a simulation model of a
macro. The list is empty at present.

Cover points come from ``cover property`` statements in the bound checkers
and from covergroups, and the report lists each one with its hit count. The
checkers contain no cover statement yet, so no cover points are reported.

Running it
----------

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make coverage``
     - Every unit test and the top-level tests of the regression, then the
       merged table. It fails when a unit is below 90% or was not measured.
   * - ``make coverage-<unit>``
     - The unit's own tests, with figures for ``rtl/<unit>/`` only.
   * - ``make coverage-report``
     - The merged table over the data already in ``build/cov/``.

A failing test does not stop the flow. Its closing line appears in the table,
and the test itself is reported by ``make test``. The simulator runs inside
the test targets are repeated as well but write no coverage data.

The top level runs ``test-top-regs``, ``test-top-jobs``, ``test-top-reset``
and ``test-top-cases`` in Verilator. At the layout size Verilator simulates a
few hundred cycles a second, so ``test-top-cases`` runs the cases of
``COV_TOP_CASES`` (``dv/cov/cov.mk``) once each, at 60 cycles of latency and
backpressure pattern 2 (``COV_TOP_RUNS``). The list holds the error and
fault cases, the short directed cases and ``e2e_small``, which takes about
816,000 cycles.

Note that a run writes its data file only when the simulation ends. A run
stopped by a time-out or by hand leaves no coverage behind.

Results
-------

The figures below were measured in this release with ``make
coverage-<unit>`` for each unit. The overall row merges the data files of
these units with ``verilator_coverage`` and counts them with
``dv/cov/report.py``, as ``make coverage-report`` does. Every measured unit
test passed under coverage, apart from the read-streaming rate of ``make
test-dma`` at 400 cycles of latency, which is a known issue of that target
(a rate, not a wrong result).

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
     - Tests under coverage
   * - bw_cmd
     - 99.2% (249/251)
     - 98.8% (159/161)
     - pass
     - 10 passed, 0 failed
   * - common
     - 100.0% (1057/1057)
     - 100.0% (1170/1170)
     - pass
     - 10 passed, 0 failed
   * - bw_dcache
     - 99.3% (140/141)
     - 94.8% (91/96)
     - pass
     - 5 passed, 0 failed
   * - bw_dma
     - 100.0% (273/273)
     - 100.0% (224/224)
     - pass
     - 40 passed, 0 failed, 2 known issues
   * - bw_ggu
     - 99.7% (727/729)
     - 96.4% (377/391)
     - pass
     - 17,641 passed, 0 failed
   * - bw_mx
     - 93.8% (364/388)
     - 91.2% (291/319)
     - pass
     - 22 passed, 0 failed
   * - bw_reg
     - 100.0% (92/92)
     - 98.7% (75/76)
     - pass
     - 4 passed, 0 failed
   * - bw_smp
     - 99.0% (285/288)
     - 94.8% (273/288)
     - pass
     - 4 passed, 0 failed
   * - bw_spm
     - 100.0% (33/33)
     - 100.0% (24/24)
     - pass
     - 4 passed, 0 failed
   * - bw_tile
     - 97.9% (613/626)
     - 96.1% (585/609)
     - pass
     - 49,140 passed, 0 failed
   * - bw_wr
     - 100.0% (103/103)
     - 98.7% (77/78)
     - pass
     - 22 passed, 0 failed
   * - Overall
     - 98.9% (3936/3981)
     - 97.4% (3346/3436)
     -
     -

The overall figure covers the units above only. ``rtl/ggu/bw_ggu_queue.v``
and ``rtl/mx/bw_mx_array.v`` have no coverage point in their unit tests.
Two parts were not measured in this release:

* bw_vec, whose coverage run was queued behind the others and did not
  finish in the time available.
* The top level (``rtl/top/``). Its Verilator builds at the layout size did
  not finish in the time available (one was lost to the full disk), so no
  top-level test has added to the figures yet.

The figures were taken before the last changes of this release to common,
bw_cmd, bw_dma, bw_ggu, bw_mx, bw_smp and bw_tile, so those units must be
measured again.

Verilator and the case runner
-----------------------------

The case runner of the top-level testbench used to abort in Verilator with
``free(): invalid pointer`` when the first case of a batch returned. The task
that runs a case was called with a ``?:`` of two strings as its argument.
Verilator makes each task that waits a C++ coroutine, and gcc 12 destroys the
string of the branch that was not taken when such a call returns. The
argument is now assigned to a variable first. Every batch run was affected,
so no top-level case had run to its end in Verilator before.

The abort was reproduced on the earlier build with ``dma_roundtrip`` alone,
and a small testbench with the same call aborts with the ``?:`` and runs to
the end with the variable. The generated code of the new build no longer
holds the ``?:``, but no top-level case has yet run in a Verilator build with
the change.

Remaining misses
----------------

The measured units pass, and their remaining misses are small. We list them
for the designers who want to close them.

.. list-table::
   :header-rows: 1

   * - File
     - Uncovered code
   * - ``rtl/cmd/bw_cmd_decode.v``
     - A DECERR response to an instruction fetch.
   * - ``rtl/cmd/bw_cmd_issue.v``
     - The ``default`` arm of the path-select decode.
   * - ``rtl/cmd/bw_cmd.v``
     - A fence that ends exactly at the end of the ring, so the head wraps
       to zero.
   * - ``rtl/dcache/bw_dcache_cam.v``
     - A lookup that waits for its lagged commit for more than one cycle,
       and the ``default`` arm of the state register.
   * - ``rtl/dcache/bw_dcache_dot.v``
     - A stall (``en`` low) in the product and valid pipelines.
   * - ``rtl/dcache/bw_dcache_floor.v``
     - Saturation of a negative value too large for the floor conversion.
   * - ``rtl/ggu/bw_ggu.v``
     - The second lane of the two-wide input (``gin_take[1]``) and the
       second word of a two-word queue entry, which the top level ties off.
   * - ``rtl/ggu/bw_ggu_f32_fix.v``, ``rtl/ggu/bw_ggu_align.v``
     - Shifts wider than the output in the fixed-point conversion and the
       alignment.
   * - ``rtl/ggu/bw_ggu_pipe.v``
     - The early-sigmoid arms, which the default parameters never select.
   * - ``rtl/ggu/bw_ggu_shrot.v``
     - The ``n < 7`` arm at line 73.
   * - ``rtl/mx/bw_mx_drain.v``
     - Most arms of the sigma table (``d`` = 160, 224, 288 and 800 among
       them), because the tests use few head dimensions.
   * - ``rtl/mx/bw_mx.v``, ``rtl/mx/bw_mx_bfetch.v``
     - An opcode that is neither CONV nor GEMM reaching the decode, the
       abort state waiting for a busy fetch or drain, and a fault on the
       weight fetch.
   * - ``rtl/reg/bw_reg.v``
     - Saturation of a performance counter at ``32'hFFFF_FFFF``.
   * - ``rtl/smp/bw_smp_ctl.v``
     - SLVERR and range faults of a fill, and the ``default`` arms of the two
       state registers.
   * - ``rtl/smp/bw_smp_gen.v``
     - A pixel whose tap mask is empty, and the wait for a marker at the end
       of a cost-mode group of 16 hypotheses.
   * - ``rtl/smp/bw_smp.v``, ``rtl/smp/bw_smp_dot.v``
     - A stalled entry stage (``entry_ready`` low), and a stall (``en``
       low) in the product and valid pipelines.
   * - ``rtl/tile/bw_tile.v``
     - The ``default`` arms of the operation decode and the state register,
       the batch bit on GATHER, COORD and DECIDE, COORD past the end of the
       write region, a zero probe count, and the wait for an idle SAES.
   * - ``rtl/tile/bw_tile_lane.v``
     - The lane source selects ``BW_TL_SRC_B0``, ``BW_TL_SRC_ONE`` and
       ``BW_TL_SRC_OWN``.
   * - ``rtl/wr/bw_wr.v``
     - The ``2'b00`` arm of the response accumulator load (line 248), taken
       when no write response is valid at that moment.

The ``default`` arms of state registers can only be reached from an unused
encoding. They are left in the count rather than excluded.
