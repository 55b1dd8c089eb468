Array
=====

``mar_array`` is an output-stationary array of ``ARRAY_DIM`` x ``ARRAY_DIM`` ``mar_cell`` instances (32 x 32 in the shipped configuration).
The cells form four quadrants of 16 x 16: Q0 top left, Q1 top right, Q2 bottom left and Q3 bottom right.
Operand A moves right along the rows, operand B moves down the columns, and finished sums leave through the top edge.
Every cell holds two 32-bit accumulators, so one tile can compute while the previous one drains.

::

          b_opd, b_valid (top edge registers)
               |  |  |  |
   a_opd  --> [Q0      ][Q1      ]
   a_valid--> [        ][        ]  ---> drain buffer ---> drain_valid, drain_data, drain_row
   (left edge [Q2      ][Q3      ]         (top edge, 4 rows)
   registers)

The array also contains the edge registers, the drain controller, the control distribution, one clock gate per quadrant and one per row group (four rows of a quadrant, 16 in all).
This release computes INT8 x INT8 and INT4 x INT4.
INT8 x INT4 runs on the INT8 path with B sign-extended by the feed.
The FP8 path is not built, and an assertion fires when a k-step enters in ``MODE_FP8``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``mode``
     - in
     - Operating mode (``mar_mode_e``). Changes only while no tile is in the array.
   * - ``a_opd``, ``a_valid``, ``a_first``, ``a_last``
     - in
     - Row operands with the skew given in the array edge contract. ``a_first`` and ``a_last`` count only with ``a_valid``.
   * - ``b_opd``, ``b_valid``
     - in
     - Column operands. ``b_valid[j]`` equals ``a_valid[0]`` delayed by j cycles.
   * - ``drain_valid``, ``drain_ready``, ``drain_data``, ``drain_row``, ``drain_last``
     - out, in, out, out, out
     - One row of sums per transfer, row 0 first, ``drain_last`` on the last row.
   * - ``drain_done``
     - out
     - Pulses once per tile when its accumulator is free again.
   * - ``quad_rst_n``, ``quad_iso``, ``quad_clk_en``
     - in
     - Quadrant reset, isolation and clock enable from ``mar_pwr``.
   * - ``quad_busy``
     - out
     - The quadrant holds a live accumulator or an operand in flight.
   * - ``busy``
     - out
     - Any quadrant is busy or a drained row is still buffered.

Operand encoding
----------------

.. list-table::
   :header-rows: 1

   * - Mode
     - ``data`` of A and B
     - Product
   * - ``MODE_I8I8``
     - Signed byte in bits [7:0]
     - A x B
   * - ``MODE_I8I4``
     - A as above, B sign-extended from four bits
     - A x B
   * - ``MODE_I4I4``
     - Two signed nibbles, k even in bits [3:0] and k odd in bits [7:4]
     - A[3:0] x B[3:0] + A[7:4] x B[7:4]

A set ``zero`` flag means the operand is zero, and its ``data`` bits are ignored.

Cell
----

A cell has four register groups.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers
     - Loads when
   * - Forwarded A
     - data, zero, valid, first, last, accumulator select (to the right)
     - Data only while the incoming A is nonzero. Flags and tags in every cycle.
   * - Forwarded B
     - data, zero (downward)
     - Data only while the incoming B is nonzero. The flag in every cycle.
   * - Stage M
     - Multiplier inputs (2 x 8 bits), then the 16-bit product
     - Only for a valid k-step whose product is nonzero.
   * - Stage A
     - Two 32-bit accumulators
     - On a valid k-step, or on a drain shift.

A neighbour therefore receives every nonzero operand, while a zero operand moves only its flag.
The multiplier and the adder do not toggle for a zero product.

Stage M builds the 8 x 8 product from four 4 x 4 partial products of five-bit signed nibbles.
In INT8 the low nibbles are unsigned and the product is ``hh << 8 + (hl + lh) << 4 + ll``.
In INT4 x INT4 every nibble is signed and the product is ``hh + ll``.

Stage A adds the sign-extended product to the accumulator named by the k-step's select bit, wrapping modulo 2^32.
A k-step with the first tag overwrites its accumulator with the product.
It writes even when the product is zero, in which case the accumulator is cleared, so no sum of an earlier tile survives.

The select bit travels with A.
Row 0 toggles it on every first tag, and a one-bit delay chain down the left edge copies it to row i one cycle per row.
Rows that stay idle in half and quarter shape therefore remain in step with row 0.

Timing
------

A k-step that enters row 0 of the port in cycle t reaches cell (i, j) in cycle t + 1 + i + j.
The cell loads its multiplier inputs at the end of that cycle, the product one cycle later and the accumulator one cycle after that.
The sum of cell (i, j) is readable in cycle t + 4 + i + j, and that of the last cell (31, 31) in cycle t + 66.
The pipeline depths are named in ``mar_array`` (``EdgeStages``, ``CellStages`` and ``TreeStages``), and the FP32 stages will add to ``CellStages``.

Drain
-----

The drain controller tracks each accumulator as free, filling or full.
The first tag at row 0 moves the tile's accumulator from free to filling, and the last tag moves it to full and starts a 63-cycle timer.
When the timer has expired and it is that accumulator's turn, the controller issues one shift per cycle, 32 in all.
Tiles drain in the order they started.

A shift moves the drained accumulator of every cell one row up.
The top row's values are written into a four-row buffer, and row 31 takes in zeros.
The shift reaches the cells two cycles after issue (``TreeStages``), through one register per quadrant and one per row group, so no control signal fans out to all 1,024 cells in one cycle.
The mode follows the same two registers.
The timer accounts for this latency, so the first shift meets the cells in cycle t + 66, when the last sum is complete.

The controller issues a shift only while it holds a credit for a buffer row.
It starts with four credits, spends one per shift and gets one back per transfer on ``drain_valid`` and ``drain_ready``.
Four rows cover the two-cycle distribution, the buffer write and the credit return, so with ``drain_ready`` high a tile drains at one row per cycle.
``drain_row`` counts transfers modulo 32.

``drain_done`` pulses in the cycle after the last shift is issued.
The next first tag into that accumulator reaches its first cell at least three cycles later, after the last shift has reached every cell.

Short tiles are limited by the fill and the drain.
With ``drain_ready`` always high, 16 back-to-back tiles of K = 1 took 811 cycles in the 32 x 32 testbench, about 51 cycles per tile.

Clocks and quadrants
--------------------

Each quadrant has a clock gate enabled by ``quad_clk_en``, which clocks its row-group distribution registers.
Each row group has a clock gate for its cells, enabled by ``quad_clk_en`` and by a registered activity window.
The window opens one cycle before the first cell of the group can see a k-step and closes after its last cell has written its accumulator and cleared its valid flags.
It is computed from a shift register of the k-steps that have entered the quadrant, so a group's clock runs only while a wavefront or a drain shift is in it.
While the engine is idle every row-group clock is off, and the remaining flops have constant inputs.

The cells themselves use enable-qualified flops rather than a clock gate per register group.
Synthesis can map the enables to clock gates.
In Verilator, a version with six ``mar_clock_gate`` instances per cell ran the 32 x 32 testbench 2.6 times slower (8.56 s against 3.24 s for 5,721 cycles) and built 6.5 times slower (570 s against 88 s).

``quad_rst_n`` resets the control flops of a quadrant's cells and distribution registers, together with ``rst_n``.
While ``rst_n`` is low, every quadrant and row-group gate is open whatever ``quad_clk_en`` says.
A reset that is low from time zero has no falling edge, and in simulation it would then never reach flops whose clock is held off, so quadrants that are switched off through reset would power up with their initial valid and shift flags.
Opening the gates costs clock power only for the few cycles of reset, during which every flop is held.
``quad_iso`` forces every signal leaving the quadrant to zero (A to the right, B downward, the drain chain upward and the top row into the drain buffer).
Sums of an isolated quadrant therefore drain as zeros.

``quad_busy[q]`` is high from the first tag entering quadrant q until two cycles after the last shift of that tile, and while a k-step is inside the quadrant.
A quadrant that a shape leaves idle never receives a k-step and is never busy.

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Row and column valid, first and last bits follow the skew, and row 0 and column 0 agree.
     - ``mar_array``
   * - A first tag only enters a free accumulator, and every other k-step a filling one.
     - ``mar_array``
   * - The first shift of a tile never precedes the last tag leaving the bottom-right cell of each quadrant the tile uses.
     - ``mar_array``
   * - ``mode`` changes only while the array is empty, and ``MODE_FP8`` never enters.
     - ``mar_array``
   * - ``drain_valid`` with ``drain_ready`` low holds the row stable, and the buffer is never written full.
     - ``mar_array``
   * - Credits, buffered rows and shifts in flight always add up to four.
     - ``mar_array``
   * - A busy quadrant is clocked, out of reset and not isolated.
     - ``mar_array``
   * - A drain shift and an accumulator write never meet on one accumulator.
     - ``mar_cell``

Verification
------------

``make test-array`` runs four testbenches with assertions on and random initial state.
The array testbench drives random tiles with the documented skew, compares every drained row with a plain integer matrix product, and holds two accumulator credits as the feed does.
Operands marked zero carry random data bits.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``tb_mar_cell``
     - 200,000 cycles against a cycle model of one cell. Random INT8 and INT4 tiles, 0 to 80 percent zeros, zero first k, drain shifts, reset in mid-traffic. Checks the hold of forwarded data, multiplier inputs, product and accumulators.
     - Pass
   * - ``tb_mar_array``, 4 x 4
     - 80 tiles: K = 1, 2, 31, 32, 33 and 1,024 back to back, 16 tiles of K = 1, 50 percent zeros, zero first k, ``drain_ready`` low 30 to 60 percent of cycles, bubbles, INT4, a reset with tiles in flight, half and quarter shape with idle quadrants powered down, and a power cycle of all quadrants.
     - Pass, 308 rows checked
   * - ``tb_mar_array``, 32 x 32
     - The same 80 tiles.
     - Pass
   * - ``tb_mar_feed_array``, 4 x 4
     - ``mar_feed`` and ``mar_array`` connected as in ``mar_top``, with a two-cycle scratchpad model that refuses 15 percent of reads. Reset is low from time zero with every quadrant switched off, and the quadrants are powered up in the order ``mar_pwr`` uses. The cells' valid flags and the row-group shift flags must then be clear. 54 tiles of K = 1 to 96 with random ``m_valid``, ``n_valid`` and layouts, drained at one row in four cycles (the INT32 rate of ``mar_post``), at full rate and with ``drain_ready`` low 60 percent of cycles.
     - Pass, 216 rows checked
