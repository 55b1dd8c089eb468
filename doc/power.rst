Array power measurement
=======================

The dynamic power of ``mar_array`` is measured on a synthesized netlist, with switching activity taken from a simulation of the measured window.
Two runs with identical timing are compared: one with dense random INT8 operands and one in which half of the A activations are zero.
The requirement is that the second run dissipates at least 25 % less dynamic power than the first.

Two flows take the activity from different simulations.

.. list-table::
   :header-rows: 1

   * - Target
     - Activity
     - Annotated in OpenSTA
     - Array size
   * - ``make power``
     - Gate-level simulation of the netlist (Icarus Verilog), value change dump
     - Every pin of the netlist that the dump names (at least 95 % required)
     - 8 x 8 by default (``POWER_DIM``)
   * - ``make power-full``
     - RTL simulation (Verilator), SAIF
     - The pins that drive nets named in the RTL, with the rest propagated by OpenSTA
     - 32 x 32 by default (``POWER_FULL_DIM``)

Both run outside the per-landing CI.

Design under measurement
------------------------

The netlist is ``mar_array_power`` (``dv/power/mar_array_power.sv``), a wrapper that instantiates ``mar_array`` with ``ARRAY_DIM`` taken from the ``MAR_POWER_DIM`` define and every other field from ``MAR_CFG_FULL``.
The array RTL and ``mar_cell`` are used unchanged.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Synthesis
     - OpenROAD flow scripts up to the Yosys netlist, slang frontend, ``SYNTH_HIERARCHICAL = 1``, ``-noabc``, ``CORNER = TC``
   * - ``mar_cell``
     - Synthesized once on its own with ``syn/cell/config.mk`` at ``CORNER = TC`` (5,510 cells), and left as a black box in the array netlist
   * - Array netlist, 8 x 8
     - About 7,600 cells outside the 64 ``mar_cell`` instances
   * - Clock
     - 1.876 ns (533 MHz), from ``syn/constraint.sdc``
   * - Power libraries
     - ASAP7 RVT NLDM, typical (TT, 0.7 V)
   * - Mode and shape
     - ``MODE_I8I8``, all quadrants on, not isolated, clock enables high
   * - Drain
     - ``drain_ready`` held high

The slang frontend gives every ``mar_cell`` instance a module of its own, so an array synthesized with its cells would map the cell once per instance.
The cell is therefore left as a black box, as in the top-level synthesis, and its netlist is linked into every instance.
Synthesis leaves the cell parameters on the black-box instances, and neither Icarus Verilog nor OpenSTA reads them, so they are removed from the array netlist with a ``perl`` substitution.
For the same reason the flow stops at ``1_2_yosys.v`` and does not build the OpenROAD database.

Stimulus
--------

The testbench ``dv/power/tb_mar_power.sv`` drives the array edges as ``mar_feed`` does.
Row 0 issues one k-step per cycle, and row i and column j receive k-step s i and j cycles after row 0.
The last k-step of a tile is held until a drain credit is available. The testbench starts with two credits, spends one on every last k-step and gets one back with every ``drain_done``, so the first and every other k-step of a tile need no credit.
A zero operand has its zero flag set and keeps the lane's previous data bits, as the feed skew stage leaves them.
Operand values come from three xorshift streams seeded from ``POWER_SEED``, one for A values, one for the A zero mask and one for B values.
The mask stream is drawn in both runs, so the nonzero A values and all B values are identical in the two runs.

.. list-table::
   :header-rows: 1

   * - Item
     - Dense run
     - Sparse run
   * - Measured tiles
     - 4 tiles of K = 256, back to back
     - 4 tiles of K = 256, back to back
   * - A
     - Uniform random INT8, zero flag set only for the value 0
     - Same values, each also set to zero with probability 0.5
   * - B
     - Uniform random INT8
     - Same as the dense run
   * - Zero fraction of A (8 x 8)
     - 0.005
     - 0.499
   * - Measured window (8 x 8)
     - 1,051 cycles
     - 1,051 cycles

The window starts with the first measured k-step and ends one cycle after ``busy`` falls behind the last drained row.
Before the window, two dense tiles of K = 8 are run and drained.
They load every unreset datapath flop, because those flops hold X in the gate-level simulation until they are first written, and an X accumulator would corrupt the first sparse tile.
The testbench refuses to open the window unless the array is idle by then, and it prints the start time of the window.
With K = 256 no last k-step waits for a credit, and the testbench reports the number of such waits.

Every drained row is compared with an integer matrix product computed by the testbench, in every run.
The testbench also checks ``drain_row``, ``drain_last``, one ``drain_done`` per tile, that no ``drain_done`` returns a credit that was not spent and that both credits are back at the end, and stops with ``$fatal`` on any mismatch or when the drain does not finish.

Gate-level flow
---------------

``make power`` runs the steps below in order, in ``build/power``.

.. list-table::
   :header-rows: 1

   * - Step
     - Tool
     - Result
   * - RTL check
     - Verilator with assertions and random initial state, both runs
     - Pass line per run
   * - Synthesis
     - OpenROAD flow scripts, ``mar_cell`` with ``syn/cell/config.mk`` and the array with ``syn/power/config.mk``
     - ``cell/.../1_2_yosys.v`` and ``array.v``
   * - Gate-level simulation
     - Icarus Verilog with the ASAP7 RVT TT cell models, both runs in parallel
     - Pass line and value change dump per run
   * - Power
     - OpenSTA with ``syn/power/power.tcl`` (``read_vcd``, ``report_activity_annotation``, ``report_power``)
     - Report per run, and the power of every ``mar_cell`` instance
   * - Summary
     - ``syn/power/summary.py``
     - Results table and a pass or fail line

The summary fails when a simulation did not pass, when the two windows differ in length, when fewer than 95 % of the netlist pins are annotated from the dump, or when the reduction is below 25 %.
``POWER_DIM`` and ``POWER_SEED`` select another array size and seed.

RTL activity flow
-----------------

``make power-full`` runs the steps below in ``build/power_full_<size>``.

.. list-table::
   :header-rows: 1

   * - Step
     - Tool
     - Result
   * - RTL runs
     - Verilator with assertions, random initial state and ``--trace-saif --trace-underscore``, both runs, the dump opened at the start of the window
     - Pass line and SAIF file per run
   * - Activity
     - ``syn/power/saif_activity.py``
     - One ``activity`` line (net, toggles per clock period, duty) per dumped net
   * - Synthesis
     - As in the gate-level flow, with ``MAR_POWER_DIM`` = ``POWER_FULL_DIM``
     - ``cell/.../1_2_yosys.v`` and ``array.v``
   * - Power
     - OpenSTA with ``syn/power/power_rtl.tcl``, the two runs one after the other
     - Report per run, and the power of every ``mar_cell`` instance
   * - Summary
     - ``syn/power/summary.py --sim rtl --min-annotated 0``
     - Results table with the annotated share of pins, and a pass or fail line

Verilator counts toggles from ``$dumpvars`` on but times every net from zero, crediting the time before the window to the value the net held when the dump started.
The script subtracts that time (the start time printed by the testbench), so the toggle counts are exact and the duty of a net that could have held either value is scaled.
It also folds generate scopes and the flattened ``mar_fp8_mul`` and ``mar_cell_fp_add`` instances into net names, as the netlist names them (``u_array/g_row[0].g_col[0].u_cell/u_fp8_mul.product``).

``read_saif`` in the OpenSTA build in use annotates only the ports of the scope instance and does not descend into child instances, which was checked on a two-level netlist.
``power_rtl.tcl`` therefore defines ``activity`` to look each net up in the netlist and set the activity on the leaf output pins that drive it (``set_power_activity -pins``), or on the input port of that name.
Registers keep their RTL names through synthesis, so the outputs of the cell and array flops and the array inputs are annotated.
Nets that synthesis created or renamed, which are most of the combinational logic, get their activity by propagation in OpenSTA from the annotated pins, which assumes independent inputs at every gate.
Unannotated internal nets are therefore estimates, and the annotated share is given beside every result.

Results
-------

Gate-level flow, 8 x 8, seed 1, measured with ``make power``.
Dynamic power is internal plus switching power of the whole ``mar_array`` instance, averaged over the window.

.. list-table::
   :header-rows: 1

   * - Run
     - Internal (mW)
     - Switching (mW)
     - Dynamic (mW)
     - ``mar_cell`` instances (mW)
     - Leakage (uW)
     - Pins annotated
   * - Dense
     - 16.061
     - 10.931
     - 26.992
     - 25.665
     - 41.3
     - 1,325,074 of 1,325,074
   * - Sparse
     - 10.133
     - 6.587
     - 16.720
     - 15.433
     - 41.1
     - 1,325,074 of 1,325,074

The array's dynamic power falls by 38.1 % with half of the A activations zero, which meets the 25 % requirement.
The 64 ``mar_cell`` instances alone fall by 39.9 %, and they take 95 % of the dynamic power at this size.

.. list-table::
   :header-rows: 1

   * - Group
     - Dense (mW)
     - Sparse (mW)
   * - Sequential
     - 5.428
     - 4.074
   * - Combinational
     - 21.387
     - 12.470
   * - Clock (gates and clock nets)
     - 0.176
     - 0.176

The multiplier and adder logic gives most of the saving.
The flops save less, because ``mar_cell`` holds its multiplier inputs, product and accumulators with enable-qualified flops, whose clock pins toggle in every active cycle in both runs.
The netlist simulates at about 0.5 cycles per second with dense data, so the gate-level simulation takes about 35 minutes of the run.

RTL activity flow, 8 x 8, seed 1, measured with ``make power-full POWER_FULL_DIM=8`` on the same RTL, as a check of the method against the gate-level result.

.. list-table::
   :header-rows: 1

   * - Run
     - Internal (mW)
     - Switching (mW)
     - Dynamic (mW)
     - ``mar_cell`` instances (mW)
     - Leakage (uW)
     - Pins annotated
   * - Dense
     - 51.186
     - 30.537
     - 81.723
     - 80.307
     - 43.6
     - 22,772 of 1,325,074 (1.7 %)
   * - Sparse
     - 26.253
     - 15.767
     - 42.020
     - 40.545
     - 43.4
     - 22,772 of 1,325,074 (1.7 %)

The array's dynamic power falls by 48.6 % with half of the A activations zero, and the 64 ``mar_cell`` instances alone fall by 49.5 %.
Only 1.7 % of the pins carry activity from the RTL run (the register outputs and array inputs), and the combinational logic, which takes about 90 % of the dynamic power, is propagated by OpenSTA.
Against the gate-level result the propagated estimate is three times too high in absolute power and overstates the saving (48.6 % against 38.1 %), so it is no substitute for the gate-level figure.

Full size
---------

The 32 x 32 array was not measured here.
At that size only the synthesis and a link of the two netlists in OpenSTA were run.
The netlist contains 1,024 instances of the 5,510-cell ``mar_cell``, about 5.7 million leaf cells, and the link alone took 8.4 GB and 14 minutes.
The power step holds the whole netlist in each of the two runs.
The Verilator build of the 32 x 32 testbench with SAIF tracing was stopped unfinished after 45 minutes.
Neither fits on the shared build machine beside the other builds, so ``make power-full`` at full size needs a machine with at least 16 GB free.
The requirement is checked at 8 x 8 with the gate-level flow as a reduced-size result.

Limits
------

The netlist is taken before placement, so the switching power counts pin capacitance only, with no wire load and no clock tree.
Only zero activations in A are measured, and B stays dense in both runs.
