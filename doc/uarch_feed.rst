Operand feed
============

``mar_feed`` turns tile commands from ``mar_seq`` into the skewed operand wavefronts at the left and top edges of the array.
It has one fetch engine and one transposer per operand.
Each fetch engine reads its operand's strips through two scratchpad ports into a double-buffered transposer, one 32-k block at a time.
An issue stage takes one k-step per cycle from the heads of both transposers, a decode stage forms the operands and zero flags, and two skew buffers delay row i of A and column j of B by i and j cycles.

::

   tile --> queue A --> fetch A ==A0,A1==> spad --> transpose A --+
        \                                                         +--> issue --> decode --> skew A --> a_opd, a_valid, a_first, a_last
         -> queue B --> fetch B ==B0,B1==> spad --> transpose B --+        |               skew B --> b_opd, b_valid
                                                                   credits, mode

The unit is built from ``mar_feed`` and four sub-modules: ``mar_feed_fetch`` (address generation and read ports), ``mar_feed_transpose`` (block buffer), ``mar_feed_decode`` (operand format) and ``mar_feed_skew`` (skew buffer).
The tile queues are ``mar_fifo`` instances.
All sizes below are for the shipped configuration (``ARRAY_DIM`` = 32).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``tile_valid``, ``tile_ready``, ``tile``
     - in, out, in
     - Tile commands (``mar_tile_cmd_t``) from ``mar_seq``.
   * - ``done_valid``, ``done_tag``
     - out
     - Pulses with the tile's tag once every line read of the tile has been accepted.
   * - ``spad_req_valid``, ``spad_req_ready``, ``spad_req``
     - out, in, out
     - Read requests on the scratchpad ports A0, A1, B0 and B1, in that order. ``we`` is always low.
   * - ``spad_rsp_valid``, ``spad_rsp``
     - in
     - Read data, two cycles after the request was accepted.
   * - ``mode``
     - out
     - Mode of the tiles in the array (``mar_mode_e``).
   * - ``a_opd``, ``a_valid``, ``a_first``, ``a_last``
     - out
     - Row operands at the left edge.
   * - ``b_opd``, ``b_valid``
     - out
     - Column operands at the top edge.
   * - ``drain_done``
     - in
     - Returns one accumulator credit.
   * - ``kstep``
     - out
     - A k-step enters row 0 in this cycle.
   * - ``busy``
     - out
     - A tile command, read, buffered block or wavefront is held inside the unit.

Tile intake
-----------

A tile command is copied into two queues of two entries, one for each fetch engine, so the engines run independently of each other.
``tile_ready`` is high while both queues have room.
It is low during reset and rises at the first clock edge after ``rst_n`` is released.
Each fetch engine also holds one staged command behind the tile it is reading, so it holds up to four tiles in all.

Operand fetch
-------------

A fetch engine splits a tile into blocks of 32 k-steps.
The last block holds ``(k_len - 1) mod 32 + 1`` k-steps, and no k-step at or above ``k_len`` is ever fed.
The lines of a block depend on the layout bit of the operand.

.. list-table::
   :header-rows: 1

   * - Layout
     - Lines of block b
     - Line order
   * - ``kmajor`` set
     - one per row i below ``m_valid`` (A) or column j below ``n_valid`` (B), at ``base.line + i * row_lines + b``
     - by row
   * - ``kmajor`` clear
     - one per k-step of the block, at ``base.line + 32 b + k``
     - by k

Rows and columns at or above the valid count are not read.
Line addresses wrap within the 13-bit line field.

The engine first claims a free half of its transposer for the block and then issues the block's lines in order.
The two ports of an operand are independent channels.
A request stays on its port until the scratchpad accepts it, and a port that is free, or whose request is accepted in this cycle, takes the next line for the following cycle.
While both ports are free they take two consecutive lines, so after a refusal the engine catches up at two lines per cycle.
Requests on the two ports can therefore be accepted out of order.
Each request carries the transposer half and slot that its data will fill, and a two-stage pipe per port returns that destination with the read data two cycles after acceptance.

The lines of a new tile are issued only after every request of the previous tile has been accepted.
In that cycle the engine reports the tile complete, and ``done_valid`` follows two cycles later, once both engines have reported the tile.
The done pulse can therefore precede the arrival of the last read data, which is safe because the scratchpad serves the requests to a line in the order they are accepted.

Transposer
----------

Each transposer holds two halves of 32 slots of one 32-byte line.
A k-major block writes line i into slot i, and the k-step k of the block is column ``k mod 32`` across the slots.
A block in the other layout writes the line of k-step k into slot ``k mod 32``, and the k-step is byte i of that slot.
The same storage therefore serves both layouts, and only the read selection differs.

A k-major block can be read once every one of its rows has been written.
A block in the other layout can be read slot by slot as its lines arrive, so it starts streaming before it is complete.
A half is released when its last k-step is taken, and its next block is claimed in the following cycle.
The storage is built from flops without reset, and every slot is written before it is read.

K-step issue
------------

A k-step issues when the heads of both transposers are valid.
The first k-step of a tile also needs an accumulator credit, and its mode and shape must match those of the array.

The unit holds two credits after reset.
The first k-step of a tile takes one credit when it issues, and every ``drain_done`` pulse returns one.
The first k-step of a third tile therefore waits until the first tile has drained.

``mode`` and the shape change only while both credits are held and no k-step is left in the read stage or the skew buffers, that is, while no tile is in the array or draining.
A tile whose mode or shape differs from the current one waits at its first k-step until then, the registers take the new values, and the k-step issues in the next cycle.

The shape selects the rows and columns that are driven.
In half shape only rows 0 to 15 of A are driven, and in quarter shape only rows 0 to 15 of A and columns 0 to 15 of B.
The valid, first and last bits of the other rows and columns stay low and their skew registers hold, so no wavefront enters a gated quadrant.

Decode
------

The decode stage turns each byte into a ``mar_operand_t``.

.. list-table::
   :header-rows: 1

   * - Mode
     - ``data``
     - ``zero``
   * - ``MODE_I8I8``
     - The signed byte in bits [7:0], sign-extended to 13 bits.
     - Set for a zero byte, and for a row at or above ``m_valid`` or a column at or above ``n_valid``.
   * - Any other mode
     - Zero.
     - Always set.

The other modes are not built yet, and an assertion fires when a tile with another mode is accepted.
INT4 unpacking and FP8 decode are placed in ``mar_feed_decode`` as further arms of the same per-element case, with the FP8 form given by ``mar_fp8_dec_t``.
FP8 decode also needs the operand formats of A and B, which ``mar_tile_cmd_t`` does not carry yet.

Skew
----

Row i of A leaves the skew buffer i cycles after row 0, and column j of B j cycles after column 0.
The control bits (``a_valid``, ``a_first``, ``a_last`` and ``b_valid``) move through one shift register per operand, tapped once per row, and are reset.
The operands move through a triangle of unreset registers that load only while the valid bit beside them is set.

A zero operand moves its zero flag but leaves the data bits of its register unchanged, to avoid toggles in the skew buffer.
The ``data`` field of an edge operand whose ``zero`` flag is set is therefore undefined, which matches the array, where a cell ignores the data of a zero operand.

Timing
------

A k-step that issues in cycle t enters row 0 and column 0 in cycle t + 2, and row i in cycle t + 2 + i.
``kstep`` is ``a_valid[0]``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Logic in the cycle
   * - Fetch
     - A 13-bit add and a select by the number of lines taken.
   * - Issue
     - Head valid of both transposers and the credit, mode and shape compare, then a 64-to-1 byte select per element into the read register.
   * - Decode
     - An eight-input zero detect, the valid-count compare and the sign extension.
   * - Skew
     - Register to register.

The ``spad_req_ready`` inputs reach only the port registers, the line counters and the tile staging of the fetch engines, through a few gates.

Throughput
----------

With no refusals and credits available, one k-step enters the array in every cycle across blocks and tiles, in both layouts.
A k-major block is complete 20 cycles after its half is released (one cycle to claim the half, 16 cycles of two reads, and the read latency), while the block before it streams for 32 cycles.

The exception is a tile whose last block is short.
The next block can claim a half only when the block before the short one has finished, so it has only the short block's length to fill.

.. list-table::
   :header-rows: 1

   * - Layout of the next block
     - Shortest last block with no lost cycle
     - Cycles lost after a one-step last block
   * - ``kmajor`` set
     - 20
     - 19
   * - ``kmajor`` clear
     - 5
     - 4

The k-major figures follow the valid count of the next block, as about ``valid / 2 + 4`` k-steps.

For tiles of fewer than about 100 k-steps, the tile rate is set by the accumulator credits and the drain, not by these figures.

Assertions
----------

Concurrent assertions at the end of each module check the following.

* Every scratchpad request is held stable until it is accepted, and read data arrives exactly when the latency pipe expects it.
* Every accepted tile has a nonzero ``k_len``, valid counts between 1 and ``ARRAY_DIM``, and ``MODE_I8I8``.
* A transposer slot is written only in a claimed half and at most once per block, the two ports never write the same slot, and a head is popped only when valid.
* The two operand streams agree on the first and last k-step of every tile.
* The credit count stays between 0 and 2, a first k-step never issues without a credit, and the mode and shape change only while both credits are held.
* The done counts of the two fetch engines never differ by more than two tiles, and ``a_first`` and ``a_last`` are set only with ``a_valid``.

Verification
------------

The unit testbench (``dv/feed``) drives ``mar_feed`` with a scratchpad model that answers every accepted read two cycles later and refuses requests in random bursts of one to four cycles.
Tiles are drawn at random with both layouts for each operand, ``k_len`` of 1, 2, 31, 32, 33, 63 to 65, 96, 97 or any value up to 200, valid counts of 1, 31, 32 or any value in between, and one tile in five in half or quarter shape.
The expected k-steps are computed from the addressing rule of the tile command and the scratchpad contents.
A checker removes the skew, compares every operand, zero flag, first and last bit of each k-step, and checks that every active row and column is delayed by exactly its index and that no other row or column is valid.
After each done pulse the testbench inverts bits in every line that the tile read, so a read issued after its done pulse is detected as a data mismatch.
The number of reads per operand is compared with the number that the layouts require.

.. list-table::
   :header-rows: 1

   * - Phase
     - Stimulus
     - Check
   * - Random
     - 150 tiles, 20% refusal bursts, drains 20 to 120 cycles after the last k-step
     - Data, flags, skew, done order and tags, credits, read count
   * - Stream
     - 40 back-to-back tiles of 32 to 159 k-steps, each with a full last block or one of at least 20 k-steps, with no refusals and early drains
     - No cycle without a k-step from the first to the last
   * - Sweep
     - Tile pairs whose first tile has a short last block
     - No lost cycle for the block lengths in the throughput table
   * - Credit
     - Four tiles with every ``drain_done`` withheld
     - Exactly two tiles start, the third starts within five cycles of one returned credit
   * - Reset
     - Reset in mid-traffic, with a tile presented during and after reset
     - No activity during reset, then 40 further tiles

The test runs with the shipped and the small configuration, three seeds each, from random initial state with assertions on.
Every run passes.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Tiles per run
     - K-steps per run
     - Stream phase
   * - Shipped (32x32)
     - 288 to 290
     - 20,555 to 22,039
     - 3,719 to 3,860 k-steps with no lost cycle
   * - Small (4x4)
     - 288 to 290
     - 20,966 to 21,916
     - 3,484 to 4,062 k-steps with no lost cycle
