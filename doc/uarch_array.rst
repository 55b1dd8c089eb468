Array
=====

``mar_array`` is an output-stationary array of ``ARRAY_DIM`` x ``ARRAY_DIM`` ``mar_cell`` instances (32 x 32 in the shipped configuration).
The cells form four quadrants of 16 x 16: Q0 top left, Q1 top right, Q2 bottom left and Q3 bottom right.
Operand A moves right along the rows, operand B moves down the columns, and finished sums leave through the top edge.
Every cell holds two 32-bit accumulators and two 32-bit drain registers.
A tile's sums move from the accumulators into a drain register as its last k-step passes, so the next tile can accumulate while earlier ones drain.
Tiles use the two drain registers in turn, so one tile can drain while the next one captures its sums.

::

          b_opd, b_valid (top edge registers)
               |  |  |  |
   a_opd  --> [Q0      ][Q1      ]
   a_mode --> [        ][        ]  ---> drain buffer ---> drain_valid, drain_data, drain_row
   a_valid--> [Q2      ][Q3      ]         (top edge, 4 rows)
   (left edge registers)

The array also contains the edge registers, the drain controller, the shift distribution, one clock gate per quadrant and one per row group (four rows of a quadrant, 16 in all), and the reset synchronizers of the quadrants.
It computes INT8 x INT8, INT8 x INT4, INT4 x INT4 and FP8 x FP8 with FP32 accumulation.
INT8 x INT4 runs on the INT8 path with B sign-extended by the feed.
The format travels with every k-step, so tiles of different formats follow each other without draining the array.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``a_opd``, ``a_mode``, ``a_valid``, ``a_first``, ``a_last``
     - in
     - Row operands with the skew given in the array edge contract. ``a_mode``, ``a_first`` and ``a_last`` count only with ``a_valid``.
   * - ``b_opd``, ``b_valid``
     - in
     - Column operands. ``b_valid[j]`` equals ``a_valid[0]`` delayed by j cycles.
   * - ``drain_valid``, ``drain_ready``, ``drain_data``, ``drain_row``, ``drain_last``
     - out, in, out, out, out
     - One row of sums per transfer, row 0 first, ``drain_last`` on the last row.
   * - ``drain_done``
     - out
     - Pulses once per tile when its drain register is free again.
   * - ``quad_rst_n``, ``quad_iso``, ``quad_clk_en``
     - in
     - Quadrant reset, isolation and clock enable from ``mar_pwr``.
   * - ``quad_busy``
     - out
     - The quadrant holds a live sum or an operand in flight.
   * - ``busy``
     - out
     - Any quadrant is busy or a drained row is still buffered.

Feed protocol
-------------

The feed must follow three rules at row 0, and the other rows follow with the edge skew.

* ``a_mode`` is the tile's format (``mar_mode_e``) on every k-step of the tile. It may change from one tile to the next.
* A tile's last k-step enters only while the feed holds a drain credit. The feed starts with two credits, spends one on every last k-step and gets one back with every ``drain_done``. Every other k-step, the first one included, enters without a credit.
* After the last k-step of an FP8 tile, the next two cycles carry no k-step. The cells use them to add the two accumulators.

With these rules the first k-step of a tile can follow the previous tile's last k-step in the next cycle, or in the third cycle after an FP8 tile, whatever the two formats.
A tile of K = 1 is the exception when both drain registers are taken, because its first k-step is also its last and waits for a credit.
In the 32 x 32 array with ``drain_ready`` high, the ``drain_done`` of a tile comes 96 cycles after its last k-step at row 0 when no other tile is draining, and 99 cycles for an FP8 tile.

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
   * - ``MODE_FP8``
     - ``mar_fp8_dec_t``: NaN and infinity flags, sign, unbiased exponent and a significand with its leading one in bit 3
     - Exact product, held as the upper 16 bits of a binary32 value

A set ``zero`` flag means the operand is zero, and its ``data`` bits are ignored.

Cell
----

A cell has the following register groups.

.. list-table::
   :header-rows: 1

   * - Group
     - Registers
     - Loads when
   * - Forwarded A
     - data, zero, valid, first, last, accumulator select, drain register select, mode (to the right)
     - Data only while the incoming A is nonzero. Flags and tags in every cycle.
   * - Forwarded B
     - data, zero (downward)
     - Data only while the incoming B is nonzero. The flag in every cycle.
   * - Multiplier inputs
     - 2 x 13 bits
     - Only for a valid k-step whose product is nonzero.
   * - Product
     - 16 bits
     - Only for a valid k-step whose product is nonzero.
   * - FP32 adder stage
     - Larger significand, aligned smaller significand with guard, round and sticky bits, exponent, leading-zero count and special flags
     - For a nonzero FP8 product, and for the fold.
   * - Accumulators
     - Two 32-bit registers
     - On a write of a valid k-step, never for a zero product except on the first step.
   * - Drain registers
     - Two 32-bit registers, chosen by the tile's slot bit for a capture and by the drain controller for a shift
     - On the capture at the end of a tile, or on a drain shift.

A neighbour therefore receives every nonzero operand, while a zero operand moves only its flag.
The multiplier, the adder and the accumulators do not toggle for a zero product.
In FP8 a product is zero only when one operand is zero and the other is finite. A zero times an infinity, and any NaN operand, gives a NaN product.

Integer path
~~~~~~~~~~~~

Stage M builds the 8 x 8 product from four 4 x 4 partial products of five-bit signed nibbles.
In INT8 the low nibbles are unsigned and the product is ``hh << 8 + (hl + lh) << 4 + ll``.
In INT4 x INT4 every nibble is signed and the product is ``hh + ll``.

Stage A adds the sign-extended product to accumulator 0, wrapping modulo 2^32.
A k-step with the first tag overwrites the accumulator with the product.
It writes even when the product is zero, in which case the accumulator is cleared, so no sum of an earlier tile survives.
The last k-step writes its sum into the tile's drain register instead of the accumulator.

FP8 path
~~~~~~~~

Stage M multiplies the two 4-bit significands, adds the exponents and applies the NaN and infinity rules.
The product has at most eight significant bits and an exponent between -32 and 31, so it is an exact normal binary32 value.

Accumulation then takes two stages, and the accumulators alternate by k-step.
The edge register of each row sets the accumulator select to 0 on the first tag and toggles it on every later FP8 k-step, so accumulator 0 takes even k and accumulator 1 odd k of the tile.
An accumulator reads in the first adder stage and is written at the end of the second, so each accumulator sees a new addend every second cycle.
The first k-step into each accumulator (k = 0 and k = 1) adds its product to +0, and writes +0 when the product is zero.

Two cycles after the last k-step has written its accumulator, the cell adds accumulator 0 and accumulator 1 in the same adder and writes the result into the tile's drain register.
For a tile of K = 1 the second operand is +0.
The order is therefore the one of the specification: the even and odd sums are formed in k order and added once at the end.

FP32 adder
~~~~~~~~~~

``mar_fp32_add`` adds two binary32 values with round to nearest even, keeps subnormal results, overflows to infinity and returns 0x7fc00000 for every NaN result, including infinity minus infinity.
It has one internal register, so the sum appears one cycle after the operands.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Order the operands by magnitude, subtract the exponents, shift the smaller significand right with a sticky bit, and anticipate the leading zeros of the difference for exponents at most one apart. The count is capped at the larger exponent minus 1, so a cancelled result becomes subnormal instead of underflowing.
   * - 2
     - Near path: subtract and shift left by the count, with a one-bit correction, which is exact. Far path: a compound adder forms the sum and the sum plus one, and rounding selects between them. A final multiplexer picks the path and handles overflow and the special values.

The near path serves effective subtraction with equal exponents, and with exponents one apart when the difference loses its leading bit.
Everything else, including a one-apart difference that needs rounding, takes the far path, whose result moves by at most one bit.

Timing
------

A k-step that enters row 0 of the port in cycle t reaches cell (i, j) in cycle t + 1 + i + j.
An integer sum is in the drain register of cell (i, j) in cycle t + 4 + i + j, and an FP8 sum in cycle t + 7 + i + j.
For the last cell (31, 31) these are cycles t + 66 and t + 69.
The pipeline depths are named in ``mar_array`` (``EdgeStages``, ``IntStages``, ``FpStages`` and ``TreeStages``).

``make synth-cell`` synthesizes the cell alone at the slow corner (ASAP7, 1.876 ns).
On commit bea01dd the worst slack is +626.64 ps and the cell has 5,545 standard cells.
In the run before, the worst path went from the FP32 adder register through the second adder stage into an accumulator.
This is synthesis timing with ideal clocks, before placement.

``make synth-array`` synthesizes the array with ``mar_cell`` as a black box and times it from a Liberty model of the synthesized cell, which the same target writes first.
In the model a cell's ``drain_slot`` pin loads 2.46 fF, ``drain_shift`` 0.51 fF and ``rst_n`` 27.7 fF, and ``rst_n`` has no recovery arc.
Synthesis does not buffer a net whose loads are cell pins, so every drain shift and select register of the array drives half a row of a quadrant (8 cells), and every reset net a whole row (16 cells).
The result of the run is given in the known issues.

Drain
-----

Each tile also carries a slot bit, which selects its drain register.
Row 0 toggles the bit on every first tag, and a one-bit delay chain down the left edge copies it to row i one cycle per row, so rows that stay idle in half and quarter shape remain in step with row 0.

The drain controller tracks each drain register as free or full.
The last tag at row 0 marks the tile's register full and starts a timer of 63 cycles for an integer tile and 66 cycles for an FP8 tile.
When the timer has expired and it is that register's turn, the controller issues one shift per cycle, 32 in all.
Tiles drain in the order of their last tags.

A shift moves the selected drain register of every cell one row up.
The top row's values are written into a four-row buffer, and row 31 takes in zeros.
The shift and its register select reach the cells two cycles after issue (``TreeStages``), through one register per row group on the ungated clock and one register per half row of a quadrant on the quadrant clock.
Each register of the second level drives the 8 cells of half a row of a quadrant.
The copies of both levels have the same inputs and carry the ``keep`` attribute, because synthesis would otherwise merge them into one register.
The timer accounts for this latency, so the first shift meets the cells in the cycle after the last cell has captured its sum.

The controller issues a shift only while it holds a credit for a buffer row.
It starts with four credits, spends one per shift and gets one back per transfer on ``drain_valid`` and ``drain_ready``.
Four rows cover the two-cycle distribution, the buffer write and the credit return, so with ``drain_ready`` high a tile drains at one row per cycle.
``drain_row`` counts transfers modulo 32.

``drain_done`` pulses in the cycle after the last shift is issued.
A last k-step that uses the freed register can enter row 0 in that cycle, and it captures in cell (0, 0) two cycles after the last shift has reached the cells.

Short tiles are limited by the fill and the drain.
With ``drain_ready`` always high, 16 back-to-back INT8 tiles of K = 1 took 811 cycles in the 32 x 32 testbench, about 51 cycles per tile.

Clocks and quadrants
--------------------

Each quadrant has a clock gate enabled by ``quad_clk_en``, which clocks its row-group distribution registers.
Each row group has a clock gate for its cells, enabled by ``quad_clk_en`` and by a registered activity window.
The window opens one cycle before the first cell of the group can see a k-step and closes after its last cell has finished the fold of an FP8 tile and cleared its valid flags.
It is computed from a shift register of the k-steps that have entered the quadrant, so a group's clock runs only while a wavefront or a drain shift is in it.
While the engine is idle every row-group clock is off, and the remaining flops have constant inputs.
While the feed holds a tile's last k-step, the clocks of the groups stop and the accumulators keep their values.

The cells themselves use enable-qualified flops rather than a clock gate per register group.
Synthesis can map the enables to clock gates.
In Verilator, a version of the integer cell with six ``mar_clock_gate`` instances ran the 32 x 32 testbench 2.6 times slower (8.56 s against 3.24 s for 5,721 cycles) and built 6.5 times slower (570 s against 88 s).

``quad_rst_n`` resets the control flops of a quadrant's cells and distribution registers, together with ``rst_n``.
The reset asserts asynchronously and is released through ``mar_reset_sync`` instances on the ungated clock, one for the cells of each row of the quadrant (16 cells) and one for the distribution registers of each row group.
Every synchronizer of a quadrant therefore releases in the same cycle, two cycles after ``rst_n`` and ``quad_rst_n`` are both high.
A k-step may enter the quadrant from the next cycle, since it reaches its first cell two cycles after it enters the port.
``mar_pwr`` reports a quadrant on two cycles after it raises ``quad_rst_n``, and the sequencer dispatches a tile only to quadrants that are on.
The reset also bypasses each synchronizer through an AND gate, because in simulation a reset that is low from time zero would clear the synchronizer only at its first clock edge.
Every synchronizer instance carries ``keep_hierarchy``, because the synchronizers of a quadrant have the same inputs and synthesis would otherwise merge them.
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
   * - Row and column valid, first, last and mode follow the skew, and row 0 and column 0 agree.
     - ``mar_array``
   * - A last tag enters only into a free drain register, and two idle cycles follow an FP8 last tag.
     - ``mar_array``
   * - The first shift of a tile never precedes the last tag leaving the bottom-right cell of each quadrant the tile uses.
     - ``mar_array``
   * - ``drain_valid`` with ``drain_ready`` low holds the row stable, and the buffer is never written full.
     - ``mar_array``
   * - Credits, buffered rows and shifts in flight always add up to four.
     - ``mar_array``
   * - In a clocked group out of reset, every row register holds the shift and select of its row group's register one cycle earlier.
     - ``mar_array``
   * - A busy quadrant is clocked, out of reset and not isolated.
     - ``mar_array``
   * - Integer k-steps select accumulator 0, and an FP8 first tag selects accumulator 0.
     - ``mar_cell``
   * - A drain shift never meets a last k-step on its way to the same drain register, and two captures never write one drain register together.
     - ``mar_cell``
   * - The fold never meets a k-step in the first adder stage, and integer and FP8 writes never meet.
     - ``mar_cell``

Verification
------------

``make test-array`` runs four testbenches with assertions on and random initial state.
The FP reference is C ``float`` arithmetic through DPI-C (``dv/array/mar_fp_model.c``), which checks at start that rounding is to nearest and that subnormals are neither flushed nor treated as zero.
FP8 values come from a C decode written from the element storage rules of the specification, while the testbenches build the decoded operand form separately.
Expected FP8 sums follow the chunk order of the specification with C float additions.
Operands marked zero carry random data bits.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
     - Result
   * - ``tb_mar_cell``
     - 400,000 random and directed FP32 additions against C (cancellation, ties, subnormal results, overflow, infinity minus infinity, NaN, signed zeros). Then 200,000 cycles of random tiles of all four modes with 0 to 80 percent zeros, zero first k, bubbles, random drain shifts and a reset in mid-traffic. Directed FP8 tiles cover cancellation to +0, a tie on the fold, infinity minus infinity, zero times infinity, an E4M3 NaN against an E5M2 infinity and the largest products. Every sum is checked in its drain register in its exact cycle, and the multiplier inputs, product and accumulators are checked to hold without a write.
     - Pass, 13,884 tiles (8,595 FP8)
   * - ``tb_mar_array``, 4 x 4
     - 171 tiles: INT8 with K = 1, 2, 31, 32, 33 and 1,024, INT4 x INT4, INT8 x INT4, FP8 with K up to 1,024, 64 tiles of random mixed formats back to back, 50 percent zeros, zero first k, ``drain_ready`` low 30 to 60 percent of cycles, bubbles, a reset with tiles in flight, half and quarter shape with idle quadrants powered down, and a power cycle of all quadrants. The gap from a tile's last k-step to the next tile's first k-step is asserted to be at most 64 cycles whenever the format changes or both tiles are FP8, the next tile has K above 1 and the feed adds no bubble.
     - Pass, 668 rows checked
   * - ``tb_mar_array``, 32 x 32
     - The same phases. Every gap that the assertion covers was 1 cycle, or 3 cycles after an FP8 tile. A tile of K = 1 started at most 96 cycles after the previous last k-step.
     - Pass, 5,312 rows checked
   * - ``tb_mar_feed_array``, 4 x 4
     - ``mar_feed`` and ``mar_array`` connected as in ``mar_top``.
     - Does not build until ``mar_feed`` drives ``a_mode`` and follows the feed protocol above.
