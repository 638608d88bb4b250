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

Results
-------

The table gives the merged figures of ``make coverage`` for each unit. The
last two columns give the unit's own tests alone. Every measured unit test
passed under coverage.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
     - Result
     - Own tests, lines
     - Own tests, branches
   * - bw_cmd
     - 98.0% (199/203)
     - 99.3% (150/151)
     - pass
     - 98.0%
     - 99.3%
   * - common
     - 100.0% (1040/1040)
     - 100.0% (1094/1094)
     - pass
     - 100.0%
     - 100.0%
   * - bw_dcache
     - 99.3% (136/137)
     - 94.8% (91/96)
     - pass
     - 99.3%
     - 94.8%
   * - bw_dma
     - 100.0% (243/243)
     - 100.0% (209/209)
     - pass
     - 100.0%
     - 100.0%
   * - bw_mx
     - 100.0% (245/245)
     - 98.4% (184/187)
     - pass
     - 100.0%
     - 98.4%
   * - bw_reg
     - 100.0% (88/88)
     - 98.6% (71/72)
     - pass
     - 100.0%
     - 98.6%
   * - bw_smp
     - 98.7% (232/235)
     - 96.5% (246/255)
     - pass
     - 98.7%
     - 96.5%
   * - bw_spm
     - 100.0% (33/33)
     - 100.0% (24/24)
     - pass
     - 100.0%
     - 100.0%
   * - bw_tile
     - 96.4% (185/192)
     - 96.5% (195/202)
     - pass
     - 96.4%
     - 96.5%
   * - bw_vec
     - 91.2% (2501/2741)
     - 61.7% (403/653)
     - below 90%
     - 91.2%
     - 61.7%
   * - bw_wr
     - 100.0% (103/103)
     - 98.7% (77/78)
     - pass
     - 100.0%
     - 98.7%
   * - Overall
     - 95.2% (5005/5260)
     - 90.8% (2744/3021)
     -
     -
     -

The overall figure covers the eleven units above only. Two were not
measured:

* bw_ggu, whose coverage build was not started in the time available.
* The top level (``rtl/top/``), whose default and minimal coverage builds
  had not finished, so no top-level test has run with coverage yet. The
  figures above therefore come from the unit tests alone.

``bw_mx_array`` and ``bw_vec_alu`` have no coverage point because they
contain only instances and continuous assignments.

Units below 90%
---------------

bw_vec is the only measured unit below the target, at 61.7% of branches.
Nearly all of the misses are in the reciprocal table.

* ``rtl/vec/bw_vec_inv_rom.v`` holds 1/n for n from 1 to 256, one ``case``
  arm per entry. The tests reach only 21 of the 257 arms, so 236 lines and
  236 branches are uncovered. Without this table the unit would stand at
  99.8% of lines and 96.5% of branches. A directed test that reaches every
  entry through the operations that scale by 1/n closes the gap.
* ``rtl/vec/bw_vec.v`` has 13 uncovered branches: the null commits of an
  operation that commits without computing (``ST_NULLS``), a read outside
  the buffer range into the P register, the ``ZNONE`` clear, masked lanes of the reduction tree, the retire and abort states
  waiting for a pending commit, and a NaN operand of the max function.
* ``rtl/vec/bw_vec_prog.v`` misses only the ``default`` arm of its
  microcode table.

Remaining misses
----------------

The other measured units pass, and their remaining misses are small. We list
them for the designers who want to close them.

.. list-table::
   :header-rows: 1

   * - File
     - Uncovered code
   * - ``rtl/tile/bw_tile.v``
     - The ``default`` arm of the operation decode (an illegal path
       operation), GATHER with the batch bit set, with a pixel beyond the map
       and with a destination out of range, COORD past the end of the write
       region, DECIDE with a zero-length read region, and the ``default``
       arm of the state register.
   * - ``rtl/cmd/bw_cmd_fetch.v``
     - A discard or stop while the request state machine holds no request.
   * - ``rtl/cmd/bw_cmd_decode.v``
     - A DECERR response to an instruction fetch.
   * - ``rtl/cmd/bw_cmd_issue.v``
     - The ``default`` arm of the path-select decode.
   * - ``rtl/dcache/bw_dcache_cam.v``
     - A lookup that waits for its lagged commit for more than one cycle,
       and the ``default`` arm of the state register.
   * - ``rtl/dcache/bw_dcache_dot.v``
     - A stall (``en`` low) in the product and valid pipelines.
   * - ``rtl/dcache/bw_dcache_floor.v``
     - Saturation of a negative value too large for the floor conversion.
   * - ``rtl/smp/bw_smp_ctl.v``
     - SLVERR and DECERR responses to a fill, and the ``default`` arm of
       the state register.
   * - ``rtl/smp/bw_smp_dot.v``
     - A stall (``en`` low) in the product and valid pipelines.
   * - ``rtl/smp/bw_smp_gen.v``
     - A pixel whose tap mask is empty, the wait for a marker at the end of
       a cost-mode group of 16 hypotheses, and the ``default`` arm of the
       state register.
   * - ``rtl/mx/bw_mx.v``
     - An opcode that is neither CONV nor GEMM reaching the decode, and the
       abort state waiting for a busy fetch or drain.

The ``default`` arms of state registers can only be reached from an unused
encoding. They are left in the count rather than excluded.
