Array power measurement
=======================

The dynamic power of ``mar_array`` is measured on a synthesized netlist with switching activity taken from a gate-level simulation of that netlist.
OpenSTA reads the value change dump of the simulation, annotates every pin of the netlist and reports internal and switching power.
Two runs with identical timing are compared: one with dense random INT8 operands and one in which half of the A activations are zero.
The requirement is that the second run dissipates at least 25 % less dynamic power than the first.

The measurement runs outside the per-landing CI with ``make power``.

Design under measurement
------------------------

The netlist is ``mar_array_power`` (``dv/power/mar_array_power.sv``), a wrapper that instantiates ``mar_array`` with ``ARRAY_DIM`` taken from the ``MAR_POWER_DIM`` define and every other field from ``MAR_CFG_FULL``.
The array RTL and ``mar_cell`` are used unchanged.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Array size
     - 8 x 8 cells (``MAR_POWER_DIM`` = 8), four quadrants of 4 x 4
   * - Cells in the netlist
     - 118,145, of which 64 ``mar_cell`` instances of about 1,735 cells each
   * - Synthesis
     - OpenROAD flow scripts, ``synth`` step, slang frontend, ``SYNTH_HIERARCHICAL = 1``, ``-noabc``, ``CORNER = TC``
   * - Clock
     - 1.876 ns (533 MHz), from ``syn/constraint.sdc``
   * - Power libraries
     - ASAP7 RVT NLDM, typical (TT, 0.7 V)
   * - Mode and shape
     - ``MODE_I8I8``, all quadrants on, not isolated, clock enables high
   * - Drain
     - ``drain_ready`` held high

The slang frontend gives every ``mar_cell`` instance a module of its own, so the hierarchy is kept but the cell is mapped 64 times, and synthesis time grows with the number of cells.
The array is measured at reduced size because the netlist is simulated event by event with the library cell models.
The 8 x 8 netlist runs at roughly one cycle per second with dense data, and the full 32 x 32 array would have about 1.8 million cells.

Stimulus
--------

The testbench ``dv/power/tb_mar_power.sv`` drives the array edges as ``mar_feed`` does, with row i and column j receiving k-step s in cycle s + i and s + j.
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
   * - Zero fraction of A
     - 0.005
     - 0.499
   * - Measured window
     - 1,051 cycles
     - 1,051 cycles

The window starts with the first measured k-step and ends one cycle after ``busy`` falls behind the last drained row.
Before the window, two dense tiles of K = 8 are run and drained.
They load every unreset datapath flop, because those flops hold X in the gate-level simulation until they are first written, and an X accumulator would corrupt the first sparse tile.
The testbench refuses to open the window unless the array is idle by then.

Every drained row is compared with an integer matrix product computed by the testbench, in both the RTL run and the netlist run.
The testbench also checks ``drain_row``, ``drain_last``, one ``drain_done`` per tile and the two accumulator credits, and stops with ``$fatal`` on any mismatch or when the drain does not finish.

Flow
----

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
     - OpenROAD flow scripts with ``syn/power/config.mk``
     - ``1_2_yosys.v``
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
A run takes about 21 minutes, of which synthesis takes 10 and the dense gate-level simulation most of the rest.

Results
-------

Measured at 8 x 8 with seed 1.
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
     - 11.306
     - 6.541
     - 17.847
     - 16.502
     - 14.4
     - 419,831 of 419,831
   * - Sparse
     - 7.548
     - 4.060
     - 11.608
     - 10.325
     - 14.3
     - 419,831 of 419,831

The array's dynamic power falls by 35.0 % with half of the A activations zero, which meets the 25 % requirement.
The 64 ``mar_cell`` instances alone fall by 37.4 %.
They take 92 % of the dynamic power at this size, and the edge registers, control distribution and drain buffer take the rest.

.. list-table::
   :header-rows: 1

   * - Group
     - Dense (mW)
     - Sparse (mW)
   * - Sequential
     - 5.162
     - 3.868
   * - Combinational
     - 12.522
     - 7.576
   * - Clock (gates and clock nets)
     - 0.178
     - 0.178

The multiplier and adder logic gives most of the saving.
The flops save less, because ``mar_cell`` holds its multiplier inputs, product and accumulators with enable-qualified flops, which synthesis maps to flops with a feedback multiplexer.
Their clock pins toggle in every active cycle in both runs.

Limits
------

The figures are for an 8 x 8 array, and the full 32 x 32 array was not measured.
The netlist is taken before placement, so the switching power counts pin capacitance only, with no wire load and no clock tree.
Only zero activations in A are measured, and B stays dense in both runs.
