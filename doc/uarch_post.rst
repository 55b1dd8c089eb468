Post-processing (mar_post)
==========================

``mar_post`` takes the rows that drain from the top edge of the array, applies bias, per-channel scale, ReLU, clamp and the output format to every column, and writes the result rows to the scratchpad.
For K chunks it also adds a partial sum read from the scratchpad, and it can write the combined row back as a partial sum instead of an output.

::

   cmd --> loader --> run queue --> intake --+--> integer lanes (6 stages) --+--> row, line buffers --> line writer --> wr
              |                        ^     +--> FP32 lanes (17 stages) ----+                         |
              |                        |                                                            |
              +-- lane loads --+       +-- partial-sum slots <-- partial-sum reader                 |
                               +--> read port <----------------------------------------------- merge reads

``mar_post`` holds the column lanes and connects these sub-modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Content
   * - ``mar_post_load``
     - Command loader: the limit fold, the tile entry for the run queue, the lane vector reads and the count of tiles bound to each lane set.
   * - ``mar_post_intake``
     - Run queue, drain intake with the row and line credits, the control word of every pipeline stage, and the row buffer.
   * - ``mar_post_lane``
     - Integer lane of one column, and the column's two bias and scale lane sets.
   * - ``mar_post_fp_lane``
     - Binary32 lane of one column: partial-sum add, bias add, scale multiply, clamp and output conversion.
   * - ``mar_fp32_add``
     - Binary32 adder, four stages.
   * - ``mar_fp32_mul``
     - Binary32 multiplier, five stages.
   * - ``mar_fp32_cvt``
     - Conversion of a binary32 value to FP32, E4M3 or E5M2, two stages.
   * - ``mar_post_psum``
     - Partial-sum reader with two row slots and the table of outstanding spills.
   * - ``mar_post_read``
     - Read port arbiter, its output register and the queue of response owners.
   * - ``mar_post_line_buf``
     - Line buffer of the row data on ``mar_ram_1r1w``, with the hold register of four-byte rows and the output stage.
   * - ``mar_post_write``
     - Line writer with the operation queue and the read-modify-write of half-line rows.

All sizes below are for the shipped configuration (``ARRAY_DIM`` = 32).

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
     - Scratchpad reads of bias and scale lines, partial-sum lines and lines to be merged (post read port).
   * - ``rd_rsp_valid``, ``rd_rsp``
     - in
     - Read data, two cycles after each accepted read.
   * - ``wr_valid``, ``wr_ready``, ``wr_req``
     - out, in, out
     - Whole-line writes of output rows and partial sums (post write port).
   * - ``busy``
     - out
     - A command, row, read, buffered row, line or done event is in the unit.

Tile setup
----------

The loader turns each command into a tile entry for the run queue.
A tile with ``acc_fp`` set runs on the binary32 lanes, and any other tile on the integer lanes.
The output format must be FP32, E4M3 or E5M2 exactly when ``acc_fp`` is set, and an assertion checks this.

A tile with ``psum_out`` is a spill.
Its rows go to ``psum_base`` with a row pitch of ``psum_row_lines``, in INT32 for integer tiles and in FP32 for binary32 tiles.
Bias, scale, ReLU and clamp are switched off for a spill, whatever the command says.

A row takes lines as follows:

.. list-table::
   :header-rows: 1

   * - Row
     - Lines written
   * - INT32 or FP32 output, or spill
     - ceil(``n_valid`` / 8) consecutive lines, 8 columns per line. A quarter-shape row therefore takes two lines and never touches the neighbouring tile's lines.
   * - One-byte output with ``n_valid`` above 16
     - One whole line, column j at byte j. ``out_line_offset`` must be 0.
   * - One-byte output with ``n_valid`` of 16 or less
     - One merged line. The tile owns the 16 bytes from ``out_line_offset`` (0 or 16), column j at byte ``out_line_offset`` + j, and the other 16 bytes of the line keep their contents.

Row r below ``m_valid`` goes to line ``base.line + r * row_lines``, where base and row lines are ``out_base`` and ``out_row_lines`` for outputs and ``psum_base`` and ``psum_row_lines`` for spills.
Columns at or above ``n_valid`` are written as zero within the lines or half line that the row owns.
The command carries no shape, so a full-shape tile of 16 columns or less at the right edge of C is merged as well, which costs a read per row but gives the same bytes of C.

In general a row owns ``ARRAY_DIM`` columns, or half of them when ``n_valid`` is at most ``ARRAY_DIM`` / 2, of one byte for INT8, E4M3 and E5M2 and of four bytes for INT32, FP32 and spills.
A row that owns a line or more is written as whole lines from byte 0, and a smaller row is merged into one line.
The table above is this rule for 32 columns.
With ``ARRAY_DIM`` = 4 every row is merged, at ``out_line_offset`` for outputs and at ``vec_line_offset`` for spills, and an assertion checks that the offset is a multiple of the row's size.

Integer lanes
-------------

Each lane computes one column. A row moves down the pipeline one stage per cycle and never stalls.

.. list-table::
   :header-rows: 1

   * - Stage
     - Registers
     - Work
   * - acc
     - ``acc_q``, ``psum_q``
     - The drained accumulator and the partial sum (zero without ``psum_in``).
   * - biased
     - ``biased_q``
     - ``acc + psum + bias(n)`` in one three-input add, wrapping at 32 bits. Zero is added for a disabled bias.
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

Binary32 lanes
--------------

The binary32 lane runs the steps of the FP8 mode in the order of the interface specification, each rounded to nearest even with subnormals kept.

.. list-table::
   :header-rows: 1

   * - Stages
     - Unit
     - Work
   * - 0
     - ``acc_q``, ``psum_q``
     - The drained sum s and the partial sum (-0 without ``psum_in``).
   * - 1 to 4
     - ``mar_fp32_add``
     - acc = psum + s.
   * - 5 to 8
     - ``mar_fp32_add``
     - x1 = acc + bias(n), or acc + (-0) for a disabled bias.
   * - 9 to 13
     - ``mar_fp32_mul``
     - x2 = x1 scale(n), or x1 times 1.0 for a disabled scale.
   * - 14
     - ``clamped_q``
     - ReLU and clamp as one clamp (see below).
   * - 15 and 16
     - ``mar_fp32_cvt``
     - FP32, E4M3 or E5M2 output.

Adding -0 and multiplying by 1.0 are exact for every value, including -0, subnormals and infinities, so disabled steps need no bypass.
The only change they make is to a NaN, which becomes the canonical NaN that the engine writes anyway.

The adder orders its operands by magnitude in stage 1 and aligns the smaller one with guard, round and sticky bits.
Stage 2 adds or subtracts, stage 3 normalizes with a leading-zero count limited so that the exponent does not fall below the smallest normal one, and stage 4 rounds and packs.
A result that is exactly zero is -0 only when both operands are -0.
Infinity plus an infinity of the other sign and any NaN operand give 0x7fc00000.

The multiplier forms two 24x12 partial products in stage 1 and the 48-bit product in stage 2.
Stage 3 counts the leading zeros of the product and chooses a left shift, or a right shift when the result is below the normal range.
Stage 4 shifts and collects the sticky bit, and stage 5 rounds and packs.
Zero times infinity and any NaN operand give 0x7fc00000.

The converter keeps the output format's fraction bits in its first stage, with a right shift that grows below the format's smallest normal exponent so that subnormal results come out directly.
The exponent and fraction form one code, so a rounding carry moves into the exponent.
The second stage rounds to nearest even and saturates a code above the largest finite one (0x7e for E4M3, 0x7b for E5M2), and an infinity, to that code with the value's sign.
A NaN is written as 0x7f for E4M3, 0x7e for E5M2 and 0x7fc00000 for FP32.
A binary32 subnormal converts to a zero of its sign, because it lies below half the smallest FP8 subnormal.

ReLU and clamp
--------------

ReLU, clamp and saturation are each a clamp, and a clamp of a clamp is a clamp, so the loader folds them into one pair of limits per tile.
The lower limit starts as 0 with ReLU and is open without it, and the upper limit starts open.
With ``clamp_en``, the lower limit becomes ``max(lower, clamp_min)`` and the upper limit ``clamp_max``.
When the lower limit is above the upper one, it is set to the upper one, which gives ``clamp_max`` as the rules require.
Integer tiles then saturate both limits to the output format, and an open limit becomes the format's minimum or maximum.
A lane writes the lower limit when the value is below it, the upper limit when it is above it, and the value itself otherwise.

Binary32 tiles compare order keys rather than values.
The key of a binary32 word is the word itself when the sign is clear, and the word with bits [30:0] inverted when it is set.
Keys compare as signed integers in the order of the values, with -0 just below +0, so ReLU is a lower limit of +0 that also turns -0 into +0.
A NaN value passes the clamp unchanged.
A NaN bound is not applied, because the interface specification gives it no meaning.

Lane loading
------------

Bias and scale words are held in two lane sets per column.
A command with ``lane_load`` reads four bias lines from ``bias_base`` and then four scale lines from ``scale_base`` into the set that the previous tile does not use.
Word j of the four lines belongs to column j.
When the words of a tile fill less than a line (``ARRAY_DIM`` below 8), one line is read and word j is taken from byte ``vec_line_offset`` + 4j, so the N tiles of a block share the lines of their vectors.
``vec_line_offset`` is ignored in the shipped configuration, and an assertion checks that it is zero there.
The integer lane takes the multiplier from bits [15:0] and the shift from bits [20:16] of the scale word, and the binary32 lane uses the whole word.
Both vectors are read whether or not ``bias_en`` and ``scale_en`` are set.
A command with ``lane_load`` always reads both vectors into the free set, even when the other set holds the same vectors.
A command without ``lane_load`` uses the set of the previous tile, whichever job issued that tile, because the command carries no job or context.
An assertion fires when such a command enables bias or scale before any set has been loaded since reset.
Lanes left by a tile of another job are not detected here, so the sequencer must set ``lane_load`` on the first tile after every dispatch and resume.

A set is loaded only when every tile bound to it has passed the last stage that reads it, which is the shift stage of the integer lane and stage 8 of the binary32 lane.
The loader takes a command, computes its limits, loads the lanes if asked, and hands the tile to a queue of two tiles that feeds the row intake.
A lane load takes about 14 cycles when the read port is free, well within the 32 rows of the previous tile.

Partial sums
------------

A tile with ``psum_in`` adds, before bias, the row it finds at ``psum_base.line + r * psum_row_lines``, with the word of column j at byte ``vec_line_offset`` + 4j.
The offset is zero in the shipped configuration, and a spill of the small configuration writes its words at the same offset.
The integer lane adds it with wrap-around, and the binary32 lane computes psum + s.
The reader runs ahead of the drain into two row slots, reading ceil(``n_valid`` / 8) lines per row.
The intake takes a row of a ``psum_in`` tile only when its slot is full.

Spills and reads of the same place must stay in order, because the next K chunk of a tile reads what the previous chunk wrote.
Every bound spill enters a table of up to four outstanding spills with its line range, ``psum_base.line`` up to ``psum_base.line + 32 * psum_row_lines``.
The entry leaves the table with the spill's ``done``.
A ``psum_in`` tile starts its reads only when no older spill in the table overlaps its own range.
Consecutive chunks of different output tiles therefore overlap freely, and a chunk that reads the place written by the tile just before it waits for that tile's last write.
In the small configuration the N tiles of a block share their partial-sum lines, so a chunk also waits for the spills of its neighbours.

Read port
---------

The read port has one output register and serves three requesters in this order:

#. lane loads, so the next tile is ready before its rows arrive,
#. merge reads of the line writer,
#. partial-sum reads.

A queue of four entries records the owner of every accepted read, and each response goes to its owner in order.

Line writer
-----------

The writer takes the control of one row from the row buffer at a time and the row's lines from the line buffer, and places one line operation per cycle in a queue of six operations.
The oldest operation sits in a head register, which drives the write request, and an operation that finds the head register free is placed there directly.
The write request therefore leaves a register, because in the engine it passes the scratchpad arbiter and a feed port's fetch in the same cycle.
It shifts a one-byte row to its offset as the operation enters the queue.
A one-byte row of 16 columns or less is merged.
Its operation reads the old line when it enters the queue, and the write combines the old line with the tile's 16 bytes once the data has returned.
A merge read waits while the queue holds a write to the same line, because the read must return that write's data.
Two quarter-shape tiles side by side on the same lines are therefore written correctly in any order of stalls.

An operation stays in the queue for about five cycles when the ports are free (read register, scratchpad latency and write), so six operations keep one line per cycle moving.

Flow control and rates
----------------------

Rows leave the pipelines into two buffers.
The row buffer holds the control of twenty rows in registers, dropped rows and end tokens included.
The line buffer holds the data of kept rows as 32 lines, in the order in which the writer uses them.
A one-byte row takes one line and a four-byte row takes ceil(``n_valid`` / 8) lines.

Rows in the two pipelines plus rows in the row buffer never exceed twenty, and lines of kept rows in the pipelines and the line buffer never exceed 32.
Two credit counters track this, and ``drain_ready`` is high when a tile is queued, the credits for the next row are free, the line buffer input will be free when the row leaves its pipeline, and the tile's partial-sum row is ready if it needs one.
Twenty row credits cover the round trip of a binary32 row, so one-byte outputs keep one row per cycle on both paths.
Rows at or above ``m_valid`` are not processed and need no credit, except row 31, which passes as a token that carries the end of the tile.
``drain_ready`` depends only on registers, not on ``drain_valid`` or the row data.

The line buffer takes one line per cycle.
A one-byte row is written in the cycle it leaves its pipeline.
A four-byte row writes its first line in that cycle and its other lines from a hold register in the following cycles, so no row may leave a pipeline until they are written.
The intake counts the cycles until the line buffer input is free and takes a row only if the row leaves its pipeline at or after that point, 6 cycles after it is taken on the integer path and 17 cycles after on the binary32 path.
Every row reserves one cycle of the input, and a kept four-byte row one cycle per line, so four-byte rows enter at most every fourth cycle, which is the rate at which the writer empties them.

The same count keeps rows in order across the two pipelines.
An integer row enters once it can no longer overtake the binary32 row before it, at the earliest 12 cycles after a one-byte binary32 row and 15 cycles after a four-byte one.
A change from a binary32 tile to an integer tile therefore costs 11 cycles in both cases, and a change from an integer tile to a binary32 tile costs none.

.. list-table::
   :header-rows: 1

   * - Tile
     - Rate with free ports
   * - INT8, E4M3 or E5M2, whole lines
     - One row per cycle.
   * - One-byte rows merged into half lines
     - One row per cycle. Every lane load takes eight read cycles from the merges.
   * - INT32 or FP32, or a spill, 32 columns
     - One row every fourth cycle (four lines).
   * - ``psum_in``, 32 columns
     - One row every fourth cycle (four lines read).

The first line of a whole-line integer row is offered to the scratchpad eight cycles after the row is accepted, and of a binary32 row 19 cycles after.
``done_valid`` pulses with the tile's tag in the cycle after its last line write is accepted.
When the last row of the tile is dropped, the end token follows the last written row through the writer, so the same rule holds.

Line buffer
-----------

The line buffer is a 256-bit ``mar_ram_1r1w`` of 32 words with a write pointer, a read pointer and a count of stored lines.
With ``MAR_FAKERAM`` the wrapper maps it to six ``fakeregfile_32x46`` macros side by side, which hold 32 words of 276 bits.
The macros hold 8,832 bits, of which 8,192 are used and 640 (the top 20 bits of every word) are unused.

The storage has a one-cycle read latency, so the head line is served from an output stage of three registers.
A line goes directly into the output stage when no line is stored and the stage has room, and otherwise into the storage.
A read is issued whenever lines are stored and the output stage, counting the read in flight, has room.
Both decisions depend only on the buffer's own registers and not on the writer's pop, so the macro enables do not wait for the write port handshake.
With two stage registers a read would have to count on the pop of the same cycle to keep one line per cycle moving, which is why the stage has three.
The storage is never read and written at the same address in one cycle.
The two pointers meet only when the storage is empty, when nothing is read, or full, when the line credits admit no further line.

The arrays of the unit that stay in registers are listed below.
Each is below the 4,096-bit limit of the synthesis flow.
The writer queue must stay in registers because every entry is compared with the address of a merge read, and the lane sets because every column reads its own words in every cycle.

.. list-table::
   :header-rows: 1

   * - Array
     - Size (bits)
   * - Row buffer control
     - 20 x 37 = 740
   * - Line buffer output stage
     - 3 x 256 = 768
   * - Line buffer hold register
     - 3 x 256 = 768
   * - Writer operation queue
     - 6 x 290 = 1,740
   * - Merge data queue
     - 6 x 256 = 1,536
   * - Partial-sum slots
     - 2 x 4 x 256 = 2,048
   * - Bias and scale lane sets, in the 32 lanes
     - 32 x 2 x 2 x 32 = 4,096

Reset and idle
--------------

``cmd_ready``, ``drain_ready``, ``rd_valid``, ``wr_valid`` and ``done_valid`` are low during reset and in the first cycle after it.
A command or row presented in that cycle is taken in the next one.
Everything in flight at reset is dropped without a done event.

Every data register loads only with a valid row and only for columns below ``n_valid``, and each lane loads only the registers of its own path.
The lane sets load only from lane read responses, the partial-sum slots only from their responses, the line buffer only with a line and the writer queue only with a line operation.
While no command or row is present, no register of the unit changes.

Verification
------------

``dv/post/post_model.py`` computes the expected lines from the interface specification.
The integer path uses Python integers.
The binary32 path uses NumPy float32 arithmetic and ml-dtypes conversions (``dv/post/fp_ref.py``), with the saturation and NaN codes of the specification applied on top, because ml-dtypes turns an E5M2 overflow into infinity and an E4M3 overflow into NaN.
The model keeps a picture of the scratchpad, so merges and partial sums are checked against the lines that earlier tiles wrote.

``test-fp32`` drives ``mar_fp32_add``, ``mar_fp32_mul`` and ``mar_fp32_cvt`` with 100,000 operand sets per seed, one per cycle, and compares every result with the model.
The operands mix random words, FP8-sized magnitudes, subnormals, exact negations, equal exponents, specials and FP8 ties.

The unit testbench (``dv/post/tb_mar_post.sv``) plays the command, drain and scratchpad ports.
Its scratchpad holds the model's initial lines, serves reads two cycles after acceptance, and takes the written lines, so a read after a write returns the new data.
It checks every written line, the write count of every tile, the order and tags of ``done`` and the absence of any other write or read.
It runs these batches with each seed:

.. list-table::
   :header-rows: 1

   * - Batch
     - Content
   * - random
     - 48 integer tiles with random values, edges, ReLU and clamp settings and lane reuse, with 30% gaps on commands and rows and 30% stalls on both scratchpad ports.
   * - reset
     - 24 random tiles of all five formats. Reset is applied after a third of them, and the next batch starts in the first cycle after reset.
   * - directed
     - Integer rounding ties for every shift, extreme multipliers, bias wrap, saturation under every ReLU and clamp combination, and ``m_valid`` and ``n_valid`` edges.
   * - fp_random
     - 40 binary32 tiles in FP32, E4M3 and E5M2 with random values, lanes, bounds and edges.
   * - fp_directed
     - NaNs, infinities, -0 and subnormals in rows and lanes, E4M3 and E5M2 ties and values that round into saturation, binary32 ties in the bias add and the scale multiply, and ReLU and clamp with NaN and signed-zero bounds.
   * - psum
     - Chains of three and four K chunks (spill, combine and spill, combine) in both paths and every output format, on one place and on two alternating places, full and quarter width.
   * - quarter
     - Pairs of 16-column tiles sharing their output lines in every format, one-byte pairs at offsets 0 and 16.
   * - merge_hazard
     - 24 one- and two-row tiles at alternating offsets on the same line, with the write port closed for 48 of every 64 cycles.
   * - rate_int8, rate_int32, rate_e4m3, rate_fp32, rate_merge, rate_psum
     - Back-to-back tiles with no gaps or stalls. The merged tiles alternate offsets on the same lines, and the partial-sum tiles combine and spill on two alternating places.
   * - rate_switch
     - 16 back-to-back tiles alternating between E4M3 and INT8, then 8 alternating between FP32 and INT32, each loading its lanes. The idle drain cycles before the first row of every tile, beyond the three that follow every 32-column four-byte row, are counted. A change from a binary32 tile to an integer tile may cost at most 11 of them and any other change none.
   * - reset_psum
     - 48 tiles of partial-sum chains and merged pairs. Reset is applied after a third of them.
   * - recover
     - 8 random tiles of all five formats, starting in the first cycle after that reset.

Seed 17 is also run with the ``MAR_FAKERAM`` mapping and the simulation model of ``fakeregfile_32x46``, whose read data is unknown in any cycle not after a read.

Results for seeds 3 and 17:

.. list-table::
   :header-rows: 1

   * - Figure
     - Result
   * - Unit results of ``test-fp32`` against the model
     - 300,000 per seed, no mismatch
   * - Lines checked against the model by ``test-post``
     - 18,334 and 18,757, no mismatch, and 18,757 for seed 17 on the macro models
   * - INT8 and E4M3 rows per cycle (target 0.98)
     - 1.000 and 1.000
   * - Merged rows per cycle (target 0.98)
     - 1.000
   * - INT32, FP32 and ``psum_in`` rows per cycle (target 0.245)
     - 0.251, 0.251 and 0.251
   * - Idle drain cycles at a change from a binary32 tile to an integer tile, and at other tile changes
     - 11 and 0
   * - Register sample unchanged over 16 idle cycles after each batch
     - yes

The unit testbench runs the shipped configuration only.
The byte offsets and merges of the small configuration are checked at the top level by ``make gate-rtl``, which runs ten cases on the RTL of ``mar_top_small`` against the reference model.
Three of them (``dv/gate/cases``) have several N tiles per block with bias, scale and K chunks in INT8, INT32 and FP8 and in all three shapes, and every written byte of all ten matched.

The top-level cases were not run with the line buffer in place.

``mar_post_fp_lane`` was synthesized alone with the ASAP7 flow (10,942 cells) and timed at the slow corner before placement, with an ideal clock and no wire load.
Its longest register-to-register path, from the bias adder's result into the 24x12 partial products of the multiplier, arrives at 1.54 ns and leaves 319 ps of the 1.876 ns period.
Paths from its input ports miss by 134 ps under the unit constraint, which gives inputs 30% of the period.
Inside ``mar_post`` these inputs come from lane-set and control registers through a two-way set select, so the constraint overstates them.
``mar_post_line_buf`` was synthesized alone in the same way with ``MAR_FAKERAM`` defined, which gave 9,908 cells and six ``fakeregfile_32x46`` macros.
Every path meets the period, the worst with 832 ps of slack (from the stage count to the ``count`` output) and the worst register-to-register path with 1,294 ps.
``make synth-post`` synthesizes ``mar_post_lane`` (6,866 cells) and ``mar_post_fp_lane`` once each from ``syn/post_lane`` and ``syn/post_fp_lane``, synthesizes the rest of the unit with the lanes as black boxes and appends the two lane netlists, so the unit is timed with every lane in place.
It meets the slow corner with +53.80 ps at 641,942 cells and six macros, and its worst path runs from a control register of the intake (``ctrl_q``) through the scale set select into the partial products of a lane's FP32 multiplier.
With every lane's adders, multiplier and converter kept as modules of their own, the run had been stopped after 58 minutes with 60 modules mapped, and it now takes about 8 minutes.
