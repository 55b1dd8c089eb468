Coverage
========

Line and branch coverage of the RTL is measured with Verilator's own instrumentation (``--coverage-line`` and ``--coverage-user``) while the existing tests run.
No test is written twice for it.
``make coverage`` runs the ``test-<unit>`` target of every ``dv/<unit>/test.mk`` that defines one, and ``test-top``, with ``BUILD`` set to ``build/coverage`` and the coverage options added to ``VERILATOR_SIM``.
Every seed, binary and check is therefore the same as in ``make test``.
The data files are merged with ``verilator_coverage --write``, and ``dv/coverage/mar_coverage.py`` computes the figures from the merged file.

Collection
----------

Every run of a coverage binary writes its own data file into ``build/coverage/data``, because one test target may run several binaries and seeds from the same directory.
The name is chosen in ``dv/coverage/mar_cov_finish.cpp``, which replaces Verilator's ``$finish`` handler and is compiled into every coverage binary.
A run that ends in ``$fatal`` writes no data, and its test target fails.

The small build of the whole design (``mar_top_small`` inside ``dv/coverage/mar_cov_points.sv``) is also elaborated with coverage and run for zero cycles.
Its data file (``points.dat``) supplies only the list of points, so a file that no test compiles is counted as uncovered instead of being left out.
Its counts are discarded, because they come from evaluating the combinational logic at time zero.

Metrics
-------

Only points in files under ``rtl/`` are counted.
Points at the same file, line and column are one point, whatever the instance or parameter set that reached them.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted as
   * - Lines
     - Every source line spanned by a line or branch point. A line is covered when any point spanning it has a nonzero count.
   * - Branches
     - Every arm of an ``if``, ``else if``, ``else`` (also an implied one), ``case`` item and ``?:`` operator. An arm is covered when it was taken at least once.
   * - Cover points
     - Every ``cover property`` and covergroup bin (Verilator type ``user``). Each must be hit at least once.
   * - Plan points
     - Every row of the cover point table in the verification plan. A row is hit when every top-level case it names passed. A row that names every case except a few is hit when one of the other cases passed.

The target fails when the total line or branch figure is below 90%, when a cover point or plan point was not hit, when a test target fails, or when a figure cannot be computed.
Plan points can only be checked with the top-level cases, so the target fails when they are left out.

Exclusions
----------

Exclusions are listed in ``dv/coverage/exclusions``, one rule per line as a file pattern, a line list and a reason.
The line list is a set of ranges (``12-20,31``), ``SYNTHESIS`` for every region between ``ifndef SYNTHESIS`` and its ``endif``, or a regular expression between slashes that selects the lines it matches.
A rule that matches no instrumented file is an error.

.. list-table::
   :header-rows: 1

   * - Files
     - Lines
     - Reason
   * - ``rtl/*.sv``
     - ``ifndef SYNTHESIS`` regions
     - Assertions, their history registers and elaboration checks are not part of the netlist.
   * - ``rtl/*.sv``
     - An ``if`` or ``case`` arm that ends in ``return``
     - Verilator 5.052 never counts such an arm inside a function, so it reads zero even when taken. This removes the five arms of ``switch_of`` in ``mar_pwr`` and the two saturation arms of ``saturate_int8`` in ``mar_post``.

Cover properties inside these regions are still counted as cover points.

Running
-------

``make coverage COVERAGE_TOP=0`` leaves the top-level cases out, and ``COVERAGE_TESTS`` names the targets explicitly.
The results are placed in ``build/coverage``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``merged.dat``
     - Merged Verilator coverage data of the test runs.
   * - ``points.dat``
     - Every coverage point of the small build.
   * - ``annotate/``
     - Annotated sources from ``verilator_coverage --annotate`` with a threshold of one, so every line marked ``%`` was never reached.
   * - ``uncovered.txt``
     - Uncovered line ranges, largest first, then every branch arm that was never taken.
   * - ``test-<unit>.log``
     - Output of each test target.

Results
-------

The figures below were measured on 2026-12-21 on an eight-core machine shared with other builds, for the units that this release does not change.
They come from ``make coverage COVERAGE_TOP=0 JOBS=2`` with ``COVERAGE_TESTS`` set to the unit targets.
The targets ran in three invocations side by side, each with its own ``BUILD`` (``test-regs test-dma test-spad test-feed``, ``test-array``, and ``test-pwr test-ram``).
Their data files were then merged with ``verilator_coverage --write`` and read by ``dv/coverage/mar_coverage.py`` with the points file of the small build, as the target does.
Every target named passed.
The first invocation was stopped after 75 minutes, once ``test-feed`` had passed, because ``test-array`` ran in the second, and the one data file it had written for ``test-array`` was left out.
The second and third took 53 and 22 minutes, and the largest used 1.9 GB of memory.

A unit's figure counts every point of its files that any of these targets reached, so the feed also counts the points reached by ``test-array-feed`` and the scratchpad those reached by ``test-dma``.
The total and the plan points are not given, because the top-level cases were left out, and the target fails for that reason alone.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - array (``mar_array``, ``mar_cell``, ``mar_cell_fp_add``)
     - 100.0% (318/318)
     - 100.0% (145/145)
   * - fp8 (``mar_fp8_mul``, inside the cell)
     - 100.0% (5/5)
     - 100.0% (5/5)
   * - common (FIFO, RAM, clock gate and synchronizer wrappers)
     - 73.0% (27/37)
     - 85.7% (24/28)
   * - dma
     - 100.0% (417/417)
     - 100.0% (154/154)
   * - feed
     - 99.5% (413/415)
     - 99.1% (227/229)
   * - pwr
     - 98.0% (50/51)
     - 97.8% (45/46)
   * - regs
     - 98.2% (328/334)
     - 96.6% (171/177)
   * - spad
     - 100.0% (52/52)
     - 95.8% (23/24)

The common figure is partial.
``mar_sync`` and ``mar_reset_sync`` are instantiated only in ``mar_top``, so only the top-level cases reach them, and they account for every common point that was missed.

The units below were not measured, because their RTL is being changed in this release and figures taken now would not describe what is released.

.. list-table::
   :header-rows: 1

   * - Unit
     - Files
   * - sched
     - ``mar_sched*.sv``
   * - cmd
     - ``mar_cmd*.sv``
   * - seq
     - ``mar_seq*.sv``, including ``mar_seq_dual.sv``
   * - post
     - ``mar_post*.sv`` and ``mar_fp32_*.sv``
   * - top
     - ``mar_top.sv``, ``mar_top_small.sv``

Uncovered areas
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Never reached
   * - ``rtl/mar_regs.sv``
     - Read-back of DISCIPLINE, STATUS, IRQ_ENABLE and ERR_ENABLE, and the default arms of the AXI4-Lite state ``case`` and of the context write decode.
   * - ``rtl/mar_feed.sv``, ``rtl/mar_feed_fetch.sv``
     - The default arm of the flush state ``case`` and of the fetch state ``case``.
   * - ``rtl/mar_pwr.sv``
     - The default arm of the Q-channel state ``case``.
   * - ``rtl/mar_spad.sv``
     - The ``else`` arm in which the age of a waiting requestor has reached its limit.
   * - ``rtl/mar_sync.sv``, ``rtl/mar_reset_sync.sv``
     - Every line, as described above.

No ``cover property`` or covergroup exists in the RTL or the unit testbenches yet, so no cover point of that kind is checked.

Not run
~~~~~~~

``test-model`` is left out because it exercises no RTL.
The top-level cases (``test-top``) were left out of the run above.
The power measurement in ``dv/power`` has no ``test-power`` target and runs a gate-level netlist, so it is not part of this target.
Formal proofs are not counted as coverage.
