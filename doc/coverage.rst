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

The figures below come from the run of ``make coverage`` inside ``.ci/run`` on a clean clone, on an eight-core machine.
Every unit target and every top-level case passed.
The total is above 90% for lines and branches, and every plan point was hit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - array (``mar_array``, ``mar_cell``)
     - 99.4% (167/168)
     - 98.8% (83/84)
   * - cmd
     - 100.0% (398/398)
     - 100.0% (134/134)
   * - common (FIFO, RAM, clock gate and synchronizer wrappers)
     - 100.0% (33/33)
     - 100.0% (24/24)
   * - dma
     - 100.0% (389/389)
     - 100.0% (138/138)
   * - feed
     - 99.6% (238/239)
     - 98.1% (104/106)
   * - post
     - 99.5% (191/192)
     - 99.2% (117/118)
   * - pwr
     - 100.0% (41/41)
     - 100.0% (37/37)
   * - regs
     - 97.1% (231/238)
     - 94.7% (124/131)
   * - sched
     - 100.0% (333/333)
     - 99.0% (102/103)
   * - seq
     - 99.8% (450/451)
     - 99.5% (191/192)
   * - spad
     - 100.0% (52/52)
     - 95.8% (23/24)
   * - Total
     - 99.6% (2523/2534)
     - 98.7% (1077/1091)

``mar_top.sv`` and ``mar_top_small.sv`` contain only instances and continuous assignments, which Verilator does not instrument, so they have no points.

Uncovered areas
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - File
     - Never reached
   * - ``rtl/mar_sched.sv``
     - One branch arm.
   * - ``rtl/mar_regs.sv``
     - Read-back of DISCIPLINE, ERR_ENABLE and the PERF_BUSY pair, and the default arms of the AXI4-Lite state and write decode.
   * - ``rtl/mar_array.sv``, ``rtl/mar_feed_fetch.sv``, ``rtl/mar_post.sv``, ``rtl/mar_seq.sv``
     - The default arm of one state or command ``case`` each.
   * - ``rtl/mar_feed.sv``
     - The ``?:`` arm that takes the done tag of operand B when both operands finish in one cycle with B ahead.
   * - ``rtl/mar_spad.sv``
     - The ``else`` arm in which the age of a waiting requestor has reached its limit.

No ``cover property`` or covergroup exists in the RTL or the unit testbenches yet, so no cover point of that kind is checked.

Not run
~~~~~~~

``test-model`` is left out because it exercises no RTL.
The power measurement in ``dv/power`` has no ``test-power`` target and runs a gate-level netlist, so it is not part of this target.
Formal proofs are not counted as coverage.
