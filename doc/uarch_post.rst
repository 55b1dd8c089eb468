Post-processing (mar_post)
==========================

``mar_post`` takes the rows that drain from the top edge of the array, applies bias, per-channel scale, ReLU, clamp and saturation to every column, and writes the result rows to the scratchpad.
It holds a command loader, a row pipeline of six stages across 32 column lanes (``mar_post_lane``), a row buffer of eight rows and a line writer.
The loader reads the bias and scale lanes of a tile while the previous tile is still draining, so the pipeline takes one INT8 row per cycle across tile boundaries.
This release builds the integer path with INT8 and INT32 outputs.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and asynchronous active-low reset.
   * - ``cmd_valid``, ``cmd_ready``, ``cmd``
     - in, out, in
     - One ``mar_post_cmd_t`` per tile, in tile order.
   * - ``done_valid``, ``done_tag``
     - out
     - Single-cycle event with the tile's tag, one cycle after its last line write is accepted.
   * - ``drain_valid``, ``drain_ready``
     - in, out
     - Row handshake with the array. ``drain_ready`` low holds the drain chain.
   * - ``drain_data``, ``drain_row``, ``drain_last``
     - in
     - The 32 accumulators of a row, its row number, and the mark of row 31.
   * - ``rd_valid``, ``rd_ready``, ``rd_req``
     - out, in, out
     - Scratchpad read requests for bias and scale lines (post read port).
   * - ``rd_rsp_valid``, ``rd_rsp``
     - in
     - Read data, two cycles after each accepted read.
   * - ``wr_valid``, ``wr_ready``, ``wr_req``
     - out, in, out
     - Whole-line writes of output rows (post write port).
   * - ``busy``
     - out
     - A command, row, buffered row, line or done event is in the unit.

Row pipeline
------------

Each lane computes one column. A row moves down the pipeline one stage per cycle and never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - acc
     - ``acc_q``
     - The drained accumulator.
   * - biased
     - ``biased_q``
     - ``acc + bias(n)``, wrapping at 32 bits. Zero is added when ``bias_en`` is clear.
   * - part
     - ``part_lo_q``, ``part_hi_q``
     - The two halves of the 32x16 product, ``x[15:0] * mult(n)`` (unsigned by signed) and ``x[31:16] * mult(n)``.
   * - product
     - ``product_q``
     - The exact 48-bit product, with the low half's bits [32:16] added to the high half.
   * - shifted
     - ``shifted_q``, ``round_q``
     - ``product >>> shift(n)`` and the last bit shifted out.
   * - scaled
     - ``scaled_q``
     - ``shifted + round_q``.

The row leaves the scaled stage through the limit compare into the row buffer.
When ``scale_en`` is clear, the multiplier is 1 and the shift is 0, so the product is the biased value.

The shift stage rounds by adding the last bit shifted out, because ``floor((p + 2^(s-1)) / 2^s)`` equals ``(p >>> s) + p[s-1]`` for s from 1 to 31.
For s = 0 no bit is shifted out and the product passes unchanged.
Ties therefore round toward positive infinity in both signs.

ReLU, clamp and saturation are each a clamp, and a clamp of a clamp is a clamp, so the loader folds all three into one pair of limits per tile.
The lower limit starts as 0 with ReLU and as the minimum of the output format without it, and the upper limit starts as the maximum of the output format.
With ``clamp_en``, the lower limit becomes ``min(max(lower, clamp_min), clamp_max)`` and the upper limit becomes ``clamp_max``.
Both limits are then saturated to the output format.
A lane writes the lower limit when the scaled value is below it, the upper limit when it is above it, and the value itself otherwise.
When ``clamp_min`` is above ``clamp_max`` both limits equal ``clamp_max``, which is the result the ``GEMM`` rules give.
Columns at or above ``n_valid`` are written as zero.

Lane loading
------------

Bias and scale lanes are held in two lane sets per column.
A command with ``lane_load`` reads four bias lines from ``bias_base`` and then four scale lines from ``scale_base`` into the set that the previous tile does not use.
Word j of the four lines belongs to column j.
The multiplier is bits [15:0] and the shift bits [20:16] of a scale word, and bits [31:21] are ignored.
Both vectors are read whether or not ``bias_en`` and ``scale_en`` are set.
A command without ``lane_load`` uses the set of the previous tile.

A set is loaded only when every tile bound to it has passed the shift stage, which is the last stage that reads it.
The loader takes a command, computes its limits, loads the lanes if asked, and hands the tile to a queue of two tiles that feeds the row intake.
A lane load takes about 13 cycles, well within the 32 rows of the previous tile.

Flow control
------------

Rows in the pipeline plus rows in the row buffer never exceed eight.
A credit counter tracks this, and ``drain_ready`` is high when a tile is queued and a credit is free.
Rows at or above ``m_valid`` are not processed and need no credit, except row 31, which passes as a token that carries the end of the tile.
``drain_ready`` depends only on registers, not on ``drain_valid`` or the row data.

The line writer takes one row from the row buffer at a time.
An INT8 row is one line, so with the write port ready the unit accepts one row per cycle.
An INT32 row is four lines written on four consecutive cycles, so the unit accepts a row every fourth cycle once the row buffer has filled.
Row r below ``m_valid`` is written to line ``out_base.line + r * out_row_lines``, plus 0 to 3 for the four lines of an INT32 row.
The first line of a row is offered to the scratchpad eight cycles after the row is accepted.

``done_valid`` pulses with the tile's tag in the cycle after its last line write is accepted.
When the last row of the tile is dropped, the end token follows the last written row through the writer, so the same rule holds.

Reset and idle
--------------

``cmd_ready``, ``drain_ready``, ``rd_valid``, ``wr_valid`` and ``done_valid`` are low during reset and in the first cycle after it.
A command or row presented in that cycle is taken in the next one.
Everything in flight at reset is dropped without a done event.

Every data register loads only with a valid row and only for columns below ``n_valid``.
The lane sets load only from read responses, and the writer registers only with a line.
While no command or row is present, no register of the unit changes.

Outputs not built in this release
---------------------------------

FP32, E4M3 and E5M2 outputs, psum combine and psum spill are not built.
``mar_cmd`` rejects descriptors that need them, and an assertion flags such a command.
The output format travels with every row, so a floating-point path can branch after the biased stage and rejoin at the row buffer.
Psum combine would add the spilled partial sum in the biased stage, and spill would write the biased value as an INT32 row.
The half-line read-modify-write for quarter-shape outputs is also not built, because ``mar_post_cmd_t`` carries no shape and this release runs the full shape only.

Verification
------------

``dv/post/post_model.py`` computes the expected lines from the ``GEMM`` rules of the interface specification with Python integers.
The testbench (``dv/post``) plays the command, drain and scratchpad ports, and checks every written line, the write count of every tile, the order and tags of ``done`` and the absence of any other write.
It runs these batches with each seed:

.. list-table::
   :header-rows: 1

   * - Batch
     - Content
   * - random
     - 48 tiles with random values, formats, edges, ReLU and clamp settings and lane reuse, with 30% gaps on commands and rows and 30% stalls on both scratchpad ports.
   * - reset
     - 24 random tiles. Reset is applied after a third of them, and the next batch starts in the first cycle after reset.
   * - directed
     - Rounding ties of both signs for every shift from 0 to 31, multipliers -32768 and 32767 against extreme accumulators with shifts 0, 15 and 31, bias wrap, saturation at both ends of both formats under every ReLU and clamp combination (including ``clamp_min`` above ``clamp_max``), and ``m_valid`` and ``n_valid`` of 1, 16, 17, 31 and 32.
   * - rate_int8, rate_int32
     - 16 INT8 and 8 INT32 tiles back to back with no gaps or stalls, lanes reloaded on every second tile.

Results for seeds 3 and 17:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Lines checked against the model
     - 6,944 and 7,245, no mismatch
   * - INT8 rows per cycle (target 0.98)
     - 1.000 (512 rows in 512 cycles)
   * - INT32 rows per cycle (target 0.245)
     - 0.256 (256 rows in 1,000 cycles)
   * - Register sample unchanged over 16 idle cycles after each batch
     - yes

``mar_post_lane`` was also synthesized alone with the ASAP7 flow and timed at the slow corner before placement, with an ideal clock and no wire load.
The longest register-to-register path is the 48-bit increment of the scaled stage at 1.30 ns, and the multiply stage takes 1.29 ns, which leaves 0.55 ns of the 1.876 ns period.
The whole unit and ``mar_spad`` were not synthesized.
