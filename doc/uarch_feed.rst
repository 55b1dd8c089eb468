Operand feed
============

``mar_feed`` turns tile commands from ``mar_seq`` into the skewed operand wavefronts at the left and top edges of the array.
It has one fetch engine and one transposer per operand.
Each fetch engine reads its operand's strips through two scratchpad ports into a transposer of three block buffers, one block of 32 k-steps at a time.
INT4 elements are unpacked as lines are written into the transposer.
An issue stage takes one k-step per cycle from the heads of both transposers, a decode stage forms the operands and zero flags for the formats of the tile, and two skew buffers delay row i of A and column j of B by i and j cycles.
The mode and the shape of a tile travel with its k-steps, so tiles of any mode and shape follow each other without a gap, except for two idle cycles after an FP8 tile.

::

   tile --> queue A --> fetch A ==A0,A1==> spad --> transpose A --+
        \                                                         +--> issue --> decode --> skew A --> a_opd, a_valid, a_first, a_last
         -> queue B --> fetch B ==B0,B1==> spad --> transpose B --+        |               skew B --> b_opd, b_valid
                                                                   credits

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
     - Pulses with the tile's tag once every line read of the tile has been accepted and the tile's first k-step has issued.
   * - ``spad_req_valid``, ``spad_req_ready``, ``spad_req``
     - out, in, out
     - Read requests on the scratchpad ports A0, A1, B0 and B1, in that order. ``we`` is always low.
   * - ``spad_rsp_valid``, ``spad_rsp``
     - in
     - Read data, two cycles after the request was accepted.
   * - ``a_opd``, ``a_valid``, ``a_first``, ``a_last``
     - out
     - Row operands at the left edge.
   * - ``a_mode``
     - out
     - Mode (``mar_mode_e``) of the k-step on each row, skewed with ``a_valid`` of that row.
   * - ``b_opd``, ``b_valid``
     - out
     - Column operands at the top edge.
   * - ``drain_done``
     - in
     - Returns one drain credit.
   * - ``flush_req``
     - in
     - Drop every accepted tile that has not started (see `Flush`_). A level from ``mar_seq``, held until ``flush_done``.
   * - ``flush_done``, ``flush_dropped``
     - out
     - One-cycle pulse at the end of a flush, with the number of tile commands dropped (0 to 7).
   * - ``flush_quads``
     - out
     - Per quadrant, the number of dropped tiles whose shape uses the quadrant (0 to 7). Valid with ``flush_done``.
   * - ``tile_quads``
     - out
     - Quadrants of the shape of the tile command accepted in this cycle, zero in other cycles.
   * - ``drain_quads``
     - out
     - Quadrants of the shape of the tile whose ``drain_done`` arrives in this cycle, zero in other cycles.
   * - ``start_valid``, ``start_tag``
     - out
     - Pulses with the tile's tag in the cycle after its first k-step issues, one cycle before the k-step enters row 0. A flush never drops a tile that has sent this pulse.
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

Quadrant reports
----------------

The feed tells ``mar_pwr`` which quadrants each tile uses, so that a quadrant stays on from the acceptance of its first tile until the last one has drained or been dropped.
A shape maps to quadrants as follows (quadrant 1 holds the upper columns and quadrant 2 the upper rows).

.. list-table::
   :header-rows: 1

   * - Shape
     - Quadrants
   * - Full
     - 0, 1, 2 and 3
   * - Half
     - 0 and 1
   * - Quarter
     - 0

``tile_quads`` is formed from the accepted command without a register.
Tiles drain in the order of their last k-steps, and at most two wait for their drain because each holds a drain credit.
The issue of a last k-step therefore writes the tile's quadrants into a two-entry ring, and ``drain_done`` reads the oldest entry onto ``drain_quads``.
For the flush, a three-bit counter per quadrant counts the accepted tiles that have not started, up at acceptance and down at the tile's first k-step issue, and ``flush_quads`` is loaded from these counters in the clear cycle.
Every tile uses quadrant 0, so that counter always equals ``flush_dropped``.

Operand fetch
-------------

A k-step carries one k in every mode except INT4 x INT4, where it carries two (k = 2s and 2s + 1 in k-step s).
A tile therefore has ``k_len`` k-steps, or ``ceil(k_len / 2)`` in INT4 x INT4.
A fetch engine splits a tile into blocks of 32 k-steps, so a block covers 32 k, or 64 k in INT4 x INT4.
The last block holds the remaining k-steps, and no k at or above ``k_len`` is ever read or fed.
The lines of a block depend on the layout bit of the operand and on its format.

.. list-table::
   :header-rows: 1

   * - Layout
     - Format
     - Lines of block b
   * - ``kmajor`` set
     - INT8, FP8, and INT4 in INT4 x INT4
     - one per row i below ``m_valid`` (A) or column j below ``n_valid`` (B), at ``base.line + i * row_lines + b``
   * - ``kmajor`` set
     - INT4 B in INT8 x INT4
     - as above at ``base.line + j * row_lines + floor(b / 2)``, so each line serves two blocks and is read once for each
   * - ``kmajor`` clear
     - INT8, FP8, and INT4 B in INT8 x INT4
     - one per k of the block, at ``base.line + (32 b + k) * row_lines``
   * - ``kmajor`` clear
     - INT4 in INT4 x INT4
     - one per k of the block, at ``base.line + (64 b + k) * row_lines``, so two lines per k-step

Lines are issued by row for ``kmajor`` set and by k otherwise.
Rows and columns at or above the valid count are not read.
Line addresses wrap within the 13-bit line field.

The engine first claims a free buffer of its transposer for the block and then issues the block's lines in order.
The two ports of an operand are independent channels.
A request stays on its port until the scratchpad accepts it, and a port that is free, or whose request is accepted in this cycle, takes the next line for the following cycle.
While both ports are free they take two consecutive lines, so after a refusal the engine catches up at two lines per cycle.
Requests on the two ports can therefore be accepted out of order.
Each request carries the transposer buffer and slot that its data will fill and the way its INT4 elements are unpacked, and a two-stage pipe per port returns them with the read data two cycles after acceptance.
The next block claims its buffer in the cycle that issues the last line of the block before, if that buffer is free, so the lines of consecutive blocks follow without a gap.

The next tile is taken in the cycle that issues the last line of a tile, and its first block claims a buffer in the same cycle if one is free.
The shape of that first block is computed from the staged command, so the lines of consecutive tiles follow without a gap.
Its lines are issued only once every request of the tile before has been accepted, so tiles complete in order.
In the cycle of that last acceptance the engine reports the tile complete.
Once both engines have reported it, the tile's tag enters a four-entry done queue, and ``done_valid`` pulses for it three cycles after the last acceptance, or two cycles after the tile's first k-step issues if that is later, so always after its ``start_valid`` pulse.
The done pulse can therefore precede the arrival of the last read data, which is safe because the scratchpad serves the requests to a line in the order they are accepted.
A short tile can be read completely while it waits behind another tile, and holding its done pulse until it starts means that a flush never drops a tile whose done has been reported.

Scratchpad placement
--------------------

The feed reads the strips that ``mar_seq`` has loaded, and the sequencer must place them as follows.
The DMA copies each stored row of A or B byte for byte into whole lines, starting at the first byte of a line.
A stored row of L elements takes L bytes in INT8, E4M3 and E5M2, and ceil(L / 2) bytes in INT4.
FP8 strips are therefore placed exactly as INT8 strips, and INT4 strips use the same lines and strides with fewer bytes per row.

.. list-table::
   :header-rows: 1

   * - Operand layout
     - Stored row
     - Strip placement
     - Tile command
   * - A stored M x K, B stored N x K
     - row m of A (or n of B) over the K range of the tile
     - row i of the strip from line ``base + i * Kl``, with Kl = ceil(Kc_eff / 32) in every format
     - ``kmajor`` set, ``row_lines`` = Kl
   * - A stored K x M, B stored K x N
     - row k over the M (or N) range of the tile
     - row k at line ``base + k * row_lines``, with ``row_lines`` = 1 for A and Nb for B, whose strips are interleaved
     - ``kmajor`` clear, ``row_lines`` = 1 (A) or Nb (B)

For INT4, the load of a tile's strip in the K x M or K x N layout starts at byte m0 / 2 (or n0 / 2) of each stored row, where m0 and n0 are multiples of 16, and copies ceil(m_valid / 2) (or ceil(n_valid / 2)) bytes.
In the M x K and N x K layouts a strip row copies ceil(Kc_eff / 2) bytes, and only its first ceil(Kc_eff / 64) lines are filled.
A chunk of K that starts at an odd k does not start on a byte boundary, so INT4 with 0 < Kc < K needs an even Kc.
The pad nibble of a row with an odd count, and every byte of a line beyond the stored row, may hold any value.
``k_len`` is the K range of the tile in elements in every format.

Transposer
----------

Each transposer holds three buffers of 32 slots of one 32-byte line, used in turn.
A k-major block writes line i into slot i, and the k-step k of the block is column ``k mod 32`` across the slots.
A block in the other layout writes the line of k-step k into slot ``k mod 32``, and the k-step is byte i of that slot.
The same storage therefore serves both layouts, and only the read selection differs.

INT4 lines are unpacked on the write side, so the read selection is the same in every format and byte c of a slot always holds the element of the k-step or row c.
An unpacked byte holds one INT4 element, copied into both nibbles.

.. list-table::
   :header-rows: 1

   * - Block
     - Byte c of the slot
     - Nibbles written
   * - INT8, FP8, and k-major INT4 x INT4
     - byte c of the line
     - both
   * - k-major INT4 B in INT8 x INT4
     - element c of the line (block b even) or element 32 + c (b odd)
     - both
   * - INT4 B in INT8 x INT4, other layout
     - element c of the line
     - both
   * - INT4 x INT4, other layout
     - element c of the line of k = 2s (low nibble) or k = 2s + 1 (high nibble), into slot s
     - the one of its k

A k-major block can be read once every one of its rows has been written.
A block in the other layout can be read slot by slot as its lines arrive, so it starts streaming before it is complete.
Each slot has a written bit for each nibble.
In the last block of an INT4 x INT4 tile with odd ``k_len``, the high nibble of the last slot is never written, and the block's pad bit stands in for it.
A buffer is released when its last k-step is taken, and can be claimed again in the following cycle.
The storage is built from flops without reset (24 Kbit per transposer), and every slot is written before it is read.

K-step issue
------------

A k-step issues when the heads of both transposers are valid.
The last k-step of a tile also needs a drain credit, and no k-step issues in the two cycles after the last k-step of an FP8 tile.

The unit holds two credits after reset, one for each drain register of the array cells.
The last k-step of a tile takes one credit when it issues, and every ``drain_done`` pulse returns one.
The other k-steps of a tile, the first included, need no credit, so a third tile streams through every k-step but its last while the first tile drains.

The cells of an FP8 tile add the even and odd sums in their own adder in the two cycles after the last k-step.
A two-cycle counter set by the issue of an FP8 last k-step holds issue off for those cycles.
Nothing else holds a tile, whatever the mode, formats and shape of the tile before it.

The read stage registers the mode, the formats of A and B, the shape and the pad bit with each k-step, and the decode and skew stages use these registered values only.

Decode
------

The decode stage turns each element into a ``mar_operand_t``.
``zero`` is also set for a row at or above ``m_valid`` or a column at or above ``n_valid``.

.. list-table::
   :header-rows: 1

   * - Operand
     - ``data``
     - ``zero``
   * - INT8 (A or B)
     - The byte in bits [7:0], sign-extended to 13 bits.
     - The byte is zero.
   * - INT4 B in INT8 x INT4
     - The element in bits [3:0], sign-extended to 13 bits.
     - The element is zero.
   * - INT4 in INT4 x INT4
     - Element k = 2s in bits [3:0] and k = 2s + 1 in bits [7:4], bits [12:8] zero. The high nibble of the last k-step of a tile with odd ``k_len`` is zero.
     - Both elements are zero.
   * - E4M3, E5M2
     - ``mar_fp8_dec_t``. A subnormal is normalized so that ``sig[3]`` is set. NaN and infinity set their flag and carry the sign, with ``exp`` and ``sig`` zero.
     - The value is zero, of either sign.

The unbiased exponent lies between -16 (the smallest E5M2 subnormal) and 15.
The FP8 decode is an exponent subtract and a two-bit leading-zero count, with no register of its own.

Skew
----

Row i of A leaves the skew buffer i cycles after row 0, and column j of B j cycles after column 0.
The control bits (``a_valid``, ``a_first``, ``a_last``, ``a_mode`` and ``b_valid``) move through one shift register per operand, tapped once per row, and are reset.
The operands move through a triangle of unreset registers that load only while the valid bit beside them is set.

The control word also carries an enable for the upper half of the rows (A, set in the full shape) or columns (B, clear in the quarter shape).
At a row or column outside the shape the control bits are forced low, so ``a_valid``, ``a_first``, ``a_last`` and ``b_valid`` stay low and ``a_mode`` reads ``MODE_I8I8``, and no wavefront enters a gated quadrant.
Its operand register still loads the zero flag, which the valid-count mask sets, so the edge there carries zero flags.
Between tiles ``a_mode`` holds the mode of the last k-step.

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
     - Head valid of both transposers, the credit and the FP8 idle count, then a 96-to-1 byte select per element (three buffers of 32 bytes) into the read register.
   * - Decode
     - The FP8 decode or the INT4 selection, the zero detect, the valid-count compare and a four-way select by format.
   * - Transposer write
     - Two 2-to-1 nibble selects after the scratchpad read data.
   * - Skew
     - Register to register.

The ``spad_req_ready`` inputs reach only the port registers, the line counters and the tile staging of the fetch engines, through a few gates.

Throughput
----------

With no refusals and credits available, one k-step enters the array in every cycle across blocks and tiles, in both layouts and in every mode, including changes of mode and shape between tiles.
The only gaps are the two cycles after the last k-step of each FP8 tile.
A k-major block is complete 20 cycles after its buffer is claimed (16 cycles of two reads, the read latency and the write), and a block in the other layout streams as its lines arrive.
The third buffer lets the fetch engine run up to two blocks ahead of the block being read, so a short last block of a tile costs no cycle, whatever its length and layout.
A k-major block takes 16 cycles of reads however few k-steps it holds, so the fetch keeps ahead only while blocks average more than about 16 k-steps.

INT4 x INT4 in the other layout reads two lines per k-step, which is the whole bandwidth of the two ports of an operand.
Such a block streams at one k-step per cycle only while no request is refused, and every refused cycle is a lost k-step, because the fetch cannot run ahead of the issue.
Consecutive tiles of this kind stream without a gap.

For tiles of fewer than about 100 k-steps, the tile rate is set by the drain credits and the drain, not by these figures.

Flush
-----

At a preemption ``mar_seq`` raises ``flush_req`` and holds it until ``flush_done``.
The flush drops every tile that the unit has accepted but that has not started.
A tile starts when its first k-step enters the array (``a_valid[0]`` and ``a_first[0]``), two cycles after the k-step issues.

``flush_req`` is registered.
From the cycle after it rises, the issue stage holds back every first k-step and ``tile_ready`` is low.
A first k-step that issues in the cycle ``flush_req`` rises passes the read register and the first skew stage and starts its tile two cycles later, so no tile starts more than two cycles after the request rises.
A tile command accepted in the cycle ``flush_req`` rises is accepted and then dropped like the others.

The tile being issued when the request is registered runs to its last k-step, which still needs a drain credit, and its done pulse and its drain follow as usual.
The unit then stops its fetch engines, which issue no further read and claim no further buffer, and empties its tile queues and done queue.
Once every read request still held on a port has been accepted and its data has arrived, the fetch engines return to idle, the transposers release every buffer and the done pairing is cleared, all in one cycle.
``flush_done`` pulses in the next cycle with ``flush_dropped`` and ``flush_quads``, and ``tile_ready`` rises in the same cycle.
The next tiles may have any mode, format and shape.

.. list-table::
   :header-rows: 1

   * - Step
     - Lasts
   * - Request registered, first k-steps held
     - 1 cycle
   * - Tile being issued finishes
     - until its last k-step issues and its done pulse has been sent
   * - Fetch stopped, queues emptied, reads returned
     - at least 2 cycles, more while requests are refused
   * - Clear, then ``flush_done``
     - 2 cycles

A dropped tile sends no k-step into the array, so it takes no drain credit, sets no FP8 idle count and causes no drain, and it never reports done.
Its reads already issued return into buffers that are then released.
``flush_dropped`` is the number of accepted tile commands whose first k-step had not issued by the end of the cycle in which ``flush_req`` rose, which is the number of accepted tiles that have sent no ``start_valid`` pulse by ``flush_done``.
The count is at most seven, because an operand holds its unstarted tiles in two tile queue entries, the staged command of its fetch engine, the tile being read and three transposer buffers, and both operands hold the same tiles.
The tags of accepted tiles wait in an eight-entry ring for their start pulse, and the clear empties the ring.
``mar_seq`` receives no done pulse for these tiles.

The flush takes no instance number.
Bits 9 and 8 of a tag name the sequencer instance, and the pool hands the tile channel to another instance only once every tile of the front instance has started.
The unstarted tiles are therefore all of the front instance, which is the one that requested the flush, and tiles of an earlier instance that have started are never dropped.
An assertion checks that a tile of another instance than the last accepted one is taken only while no accepted tile is waiting to start.

Assertions
----------

Concurrent assertions at the end of each module check the following.

* Every scratchpad request is held stable until it is accepted, and read data arrives exactly when the latency pipe expects it.
* Every accepted tile has a nonzero ``k_len``, formats that match its mode, a defined shape, and valid counts between 1 and the rows or columns of its shape.
* A transposer nibble is written only in a claimed buffer and at most once per block, the two ports never write the same nibble, and a head is popped only when valid.
* A pad bit is set only on the last block of an INT4 x INT4 tile.
* The two operand streams agree on the first and last k-step, the pad bit, the mode and the shape of every tile.
* The credit count stays between 0 and 2, and a last k-step never issues without a credit.
* Two cycles without a k-step follow the last k-step of an FP8 tile.
* The done counts of the two fetch engines never differ by more than four tiles (three buffered blocks and the tile being closed), ``a_first`` and ``a_last`` are set only with ``a_valid``, and ``a_mode`` of a row changes only with ``a_first``.
* A done pulse follows the tile's first k-step, and the done queue never overflows.
* ``flush_req`` stays high while a flush is in progress, no tile starts from the third cycle after the flush request was registered until ``flush_done``, nothing issues while the fetch is stopped, and the clear happens only when no read is outstanding and no buffer is claimed or written.
* The count of accepted tiles that have not started never wraps, and the per-quadrant counts never exceed it, with the quadrant 0 count equal to it.
* A tile of another sequencer instance is accepted only while no accepted tile is waiting to start.
* ``drain_done`` arrives only while a tile holds a drain credit.

Verification
------------

The unit testbench (``dv/feed``) drives ``mar_feed`` with a scratchpad model that answers every accepted read two cycles later and refuses requests in random bursts of one to four cycles.
Each tile is drawn with a random mode (FP8 with any pair of E4M3 and E5M2), both layouts for each operand, ``k_len`` of 1, 2, 31 to 33, 63 to 65, 96, 97, 127, 129 or any value up to 200, valid counts of 1, the shape's size less one, the shape's size or any value in between, and one tile in five in half or quarter shape.
The testbench draws the elements of A and B first and stores them in the scratchpad as the placement rule above and the element storage rule of the interface specification give, with random bytes in pad nibbles and beyond each stored row.
The expected operand of each row and k-step is computed from the element values and the operand encoding of the mode.
FP8 operands are checked by value: the decoded ``mar_fp8_dec_t`` must give exactly the value of the element as the specification defines it, with ``sig[3]`` set, and NaN and infinity must set their flags.
A checker removes the skew, compares every operand, zero flag, mode, first and last bit of each k-step, checks that every active row and column is delayed by exactly its index, that no other row or column is valid, and that those outside the shape carry zero flags.
After each done pulse the testbench inverts bits in every line that the tile read, so a read issued after its done pulse is detected as a data mismatch.
The number of reads per operand is compared with the number that the layouts require.
The run fails unless every mode has appeared with all four layout pairs, and each of these has been checked: E4M3 NaN, E5M2 infinity and NaN, E4M3 and E5M2 subnormals, +0 and -0, odd ``k_len`` in INT4 x INT4 in each layout, an odd valid count in the INT4 direct layout, mixed FP8 formats, and the half and quarter shapes.

.. list-table::
   :header-rows: 1

   * - Phase
     - Stimulus
     - Check
   * - Random
     - 150 tiles, 20% refusal bursts, drains 20 to 120 cycles after the last k-step
     - Data, flags, modes, skew, done order and tags, credits, FP8 idle cycles, read count
   * - Stream
     - 40 back-to-back tiles of random modes and shapes and 32 to 159 k-steps, with no refusals and early drains, INT4 x INT4 in the k-major layout only
     - No cycle without a k-step from the first to the last, other than two after each FP8 tile
   * - Pairs
     - 20 back-to-back INT4 x INT4 tiles with both operands in the other layout, no refusals
     - No lost cycle at a tile change
   * - Sweep
     - INT8 tile pairs from an idle unit, the first of 33 to 63 k-steps with a last block of 1 to 31, the second of 64, in each layout
     - No lost cycle
   * - Credit
     - Four tiles with every ``drain_done`` withheld
     - Exactly two tiles end and the third stops before its last k-step, which enters within five cycles of one returned credit
   * - Reset
     - Reset in mid-traffic, with a tile presented during and after reset
     - No activity during reset, then 40 further tiles
   * - Flush
     - 70 flushes of seven kinds in turn: before any tile starts, in the cycle a tile command is accepted, in the middle of a tile, in the cycle the last k-step of a tile issues, while that k-step waits for a credit, with both tile queues full under 90% refusals, and at a random time. A flush whose moment does not come within 1,500 cycles is made at that point and counted as random. Each job is two to nine tiles of one random mode (one job in three mixes modes), and one to six tiles of random modes follow each flush
     - No tile start later than two cycles after the request, ``flush_dropped``, start pulses, done pulses only for started tiles, data of the tiles kept, read count after the flush
   * - Flush depth
     - Drains withheld after two tiles, then a tile of one k-step and up to six tiles of one block, one round per count, and one tile more than the unit holds in the last round
     - ``flush_dropped`` equal to the tiles piled up (0 to 7), the extra tile refused, and every count from 0 to 7 dropped at least once

The tags of a job carry a sequencer instance, and a new job, which begins with each flush round and after each flush, takes the next instance once every accepted tile has started.
At each flush the testbench requires every dropped tile to be of the front instance, and it counts the flushes that find started tiles of an earlier instance not yet drained.
In every phase it compares ``tile_quads`` with the shape of each accepted command, ``drain_quads`` with the shape of each tile in the order the tiles reach row 0 with their last k-step, and ``flush_quads`` with the dropped tiles that use each quadrant.
It keeps a count per quadrant from these three reports, which must never fall below zero and must be zero whenever the unit is idle.

In the flush phase the testbench numbers the tiles in the order they are accepted and counts tile starts at row 0.
When ``flush_done`` pulses it expects ``flush_dropped`` to equal the tiles accepted before that cycle less the tiles started, and it removes exactly those tiles from its expected k-steps and done pulses, so a k-step, done pulse or drain of a dropped tile fails the run as an unexpected event.
Every ``start_valid`` pulse must come one cycle before a tile start at row 0 and carry that tile's tag, and every done pulse must follow its tile's start.
Read counting restarts at ``flush_done``, so a read issued for a dropped tile after the flush fails the read count at the end of the phase.
The phase fails unless each kind of flush has occurred.

The test (``make test-feed``) runs with the shipped and the small configuration, three seeds each, from random initial state with assertions on.
Every run passes.
The stream phase loses no cycle other than the two after each FP8 tile (it crosses 33 to 39 changes of mode or shape in each run), the sweep phase loses no cycle, and the pairs phase loses no cycle over its 19 tile changes.
The flush phase drops 0 to 6 tiles per flush (about 170 in each run), and the flush depth phase drops every count from 0 to 7 in every run.
The flush phase changes the instance 75 to 81 times in each run, and 1 to 6 of its flushes find started tiles of an earlier instance not yet drained, which are kept.
Each run reports 642 to 729 dropped tiles over the four quadrants, and a copy of the unit with ``flush_quads`` tied to zero fails the small configuration (seed 1) on the drop counts and on the quadrant counts left when the unit is idle.
The flush phase withdraws 9 to 12 waiting commands, and sends ``flush_done`` 3 to 129 cycles after the request or the issue of the last k-step of the tile that was finishing, 9 to 13 cycles on average.
The wait includes the acceptance of read requests of dropped tiles that the scratchpad model refuses, and the cause of the longest waits was not traced.

The feed is also run with the array in ``make test-array`` (``tb_mar_feed_array``, small configuration), with INT8, INT8 x INT4, INT4 x INT4 and FP8 tiles of ragged valid counts back to back and half of the scratchpad bytes zero.
Its expected sums are computed in the testbench from the scratchpad image, the integer sums directly and the FP8 sums in the order of the interface specification through the C binary32 model.
Its last phase makes twelve flushes at random points of jobs of random formats, each followed by a further job, and removes the tiles accepted and not started from the expected drains, so every started tile must drain its exact sums and a dropped tile must neither drain nor report done (41 tiles dropped with seed 5).

Planted faults were run on copies of the unit against the small configuration, one seed each, and each one failed the test: no zeroing of the pad nibble, a wrong E5M2 subnormal exponent, E4M3 NaN taken from the exponent alone, INT4 not sign-extended, swapped nibbles of a pair, the upper half of a line never selected, rows outside the shape left valid, pair slots read before their high nibble is written, and the line of a split INT4 row advanced every block.
Three flush faults were run the same way with the assertions compiled out, and the testbench failed each one: first k-steps not held during a flush, done pulses not held until the tile starts, and the transposer read pointer not cleared.
