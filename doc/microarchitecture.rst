Marinette-MXU microarchitecture
===============================

The engine is built from ten units around a shared package, ``mar_pkg``.
Software rings a doorbell in ``mar_regs``, ``mar_cmd`` fetches and decodes the context's descriptors through ``mar_dma``, ``mar_sched`` picks the context to run, and ``mar_seq`` walks the GEMM as a loop nest of output tiles.
For each tile, ``mar_seq`` loads operand strips into ``mar_spad`` through ``mar_dma``, hands a tile command to ``mar_feed``, which streams skewed operands into ``mar_array``, and a post command to ``mar_post``, which takes the drained rows, post-processes them and writes them back to the scratchpad.
``mar_seq`` then stores each finished output block through ``mar_dma`` and reports the descriptor done to ``mar_cmd``, which writes the completion record.
``mar_pwr`` sequences the quadrant power switches and the Q-channel.

::

   AXI4-Lite --> mar_regs <----> mar_sched <----> mar_cmd <-----------+
                 context table   ready queues     rings, decode,      |
                 doorbells, irq                   records             |
                                      |                               |
                                      v                               |
                                   mar_seq -- load/store cmds --> mar_dma <--> AXI4 256-bit
                                  tile loops        |                 |
                                      | tile cmds   |                 | fill/store lines
                                      v             v                 v
                 mar_pwr --------> mar_feed <---- mar_spad <------> mar_post
                 Q-channel,           |                               ^
                 quadrant switches    v                               |
                                   mar_array (Q0 Q1 / Q2 Q3) -- drain rows

Each unit has its own document: ``uarch_regs.rst``, ``uarch_sched.rst``, ``uarch_cmd.rst``, ``uarch_seq.rst``, ``uarch_dma.rst``, ``uarch_spad.rst``, ``uarch_feed.rst``, ``uarch_array.rst``, ``uarch_post.rst`` and ``uarch_pwr.rst``.
Verification is described in ``verification.rst``, coverage in ``coverage.rst`` and the power measurement in ``power.rst``.

Every module takes ``parameter mar_cfg_t CFG``.
Request and response structs are type parameters of the modules that carry them.
RAMs, clock gates and synchronizers are used only through ``mar_ram_sp``, ``mar_ram_1r1w``, ``mar_clock_gate``, ``mar_sync`` and ``mar_reset_sync``.

Internal interfaces
-------------------

Handshakes
~~~~~~~~~~

Ports named ``*_valid`` with a matching ``*_ready`` follow the AXI rule.
A transfer happens in a cycle where both are high, valid never drops before the transfer, and the payload is stable while valid is high.
Ports named ``*_valid`` with no ready are single-cycle events that the receiver must always take.
These are ``done_valid`` of every unit, ``dma_done_valid``, ``desc_beat_valid``, ``doorbell_valid``, ``drain_done`` and ``retire_valid``.

Scratchpad ports
~~~~~~~~~~~~~~~~

``mar_spad`` has eight requestors (``mar_spad_port_e``): feed A0, A1, B0, B1, DMA fill, DMA store read, post read and post write.
Each has ``req_valid``/``req_ready`` and a ``mar_spad_req_t`` (write enable, line address, 256-bit write data).
Every write is a whole line.
The read data of a request accepted in cycle t is on ``rsp`` with ``rsp_valid`` in cycle t + ``SPAD_RD_LAT`` (2).
A port's responses come back in the order of its requests.
Requests to one line are served in the order they are accepted, so a read accepted after a write returns the written data.
Line addresses are ``mar_spad_addr_t``: a half select and a 13-bit line within the half.
Operand A buffers sit in the lower half and operand B buffers in the upper half.

DMA commands
~~~~~~~~~~~~

``mar_dma`` takes ``mar_dma_cmd_t`` on two ports: ``hi`` from ``mar_cmd`` (descriptor reads and records) and ``lo`` from ``mar_seq`` (loads and stores).
The ``hi`` port wins every issue slot it asks for.
Each command reports once on its port's ``done`` with its tag and an error bit, after every one of its AXI responses is in.
Commands on one port may complete out of order.
A ``lo`` command carries no ordering with the other ``lo`` commands, so a source that needs one command's effect must wait for its ``done``.

A ``DMA_LOAD`` on ``lo`` with ``urgent`` set is served ahead of every plain ``lo`` command that has not yet issued a read burst, and urgent loads keep their order among themselves.
When no other urgent or ``hi`` read is open, its first read burst is presented on AR no later than 2 cycles after the later of its acceptance and the handshake of the AR in progress, unless a ``hi`` burst waits.
An urgent load is accepted in the first cycle it is offered while no other urgent load is being split and no ``hi`` command is valid.
While ``lo_cmd_ready`` is low, ``lo_cmd_valid`` must stay high but ``lo_cmd`` may change, so a waiting plain command can be replaced by an urgent load.
A ``lo`` command whose sequencer instance (tag bits 9 and 8) has its ``lo_cancel`` bit high is taken at once and discarded, with no done, and the instance's accepted commands that have not issued a burst report done with the error bit.

* ``DMA_LOAD`` copies ``rows`` rows of ``row_bytes`` bytes from ``ext_addr + r * ext_stride`` into the scratchpad.
  Row r starts at byte 0 of line ``spad_addr.line + r * spad_stride`` and continues on the following lines, and its last line is zero-padded.
  Done is reported after every line write has been accepted by the scratchpad.
* ``DMA_STORE`` is the reverse: row r is taken from the first ``row_bytes`` bytes of the lines starting at ``spad_addr.line + r * spad_stride`` and written with byte strobes to ``ext_addr + r * ext_stride``.
  Done is reported after every write response.
* ``DMA_DESC`` reads 128 bytes at a 128-byte aligned ``ext_addr`` and returns them as four ``desc_beat`` events (beats 0 to 3, in order) with the command's tag, then reports done.
* ``DMA_RECORD`` writes the 8 bytes of ``imm`` at an 8-byte aligned ``ext_addr`` and reports done after the write response.

On SLVERR or DECERR the command issues no further bursts, drops the rest of its read data, sends the W beats it owes with zero strobes, except at most two beats already queued when the response arrived, and reports done with the error bit once every response is in.

Tile commands
~~~~~~~~~~~~~

``mar_seq`` sends one ``mar_tile_cmd_t`` to ``mar_feed`` and one ``mar_post_cmd_t`` to ``mar_post`` per output tile, in the same order.
The tile's operand element A(i, k), for row i below ``m_valid`` and k below ``k_len``, is read from:

* line ``a_base.line + i * a_row_lines + k / 32``, byte ``k mod 32``, when ``a_kmajor`` is set (rows K-contiguous, through the transposer);
* line ``a_base.line + k * a_row_lines``, byte i, otherwise.

B(k, j) is read the same way from ``b_base`` with j and ``n_valid``.
Rows at or above ``m_valid`` and columns at or above ``n_valid`` are fed as zero operands.
``mar_feed`` reports ``done`` with the tile's tag once every line read of the tile has been accepted, and ``mar_seq`` may then reuse the strips that the tile's ``a_release`` and ``b_release`` bits name.
Feed and post ``done`` events come back in tile order, and ``mar_seq`` asserts this.

Array edges
~~~~~~~~~~~

A k-step enters row 0 and column 0 in cycle t.
Row i of A receives A(i, k) in cycle t + i with ``a_valid[i]``, and column j of B receives B(k, j) in cycle t + j with ``b_valid[j]``.
``a_first[i]`` marks k = 0 and ``a_last[i]`` marks the tile's last k. A one-step tile has both.
``a_mode[i]`` carries the tile's mode and is skewed exactly like ``a_first[i]``, so each row changes format with the first k-step of the new tile.
Each edge element is a ``mar_operand_t`` with a zero flag.

A tile accumulates into one of the two drain registers of every cell, alternating tile by tile.
``mar_feed`` holds two drain credits. The last k-step of a tile spends one, every other k-step needs none, and every ``drain_done`` returns one.
A change of mode or shape needs no other wait, so the first k-step of the next tile can follow the last k-step of the one before in the next cycle.
The exception is FP8, whose cells add the even and odd sums in the two cycles after the last k-step.
The feed therefore leaves those two cycles without a k-step after the last k-step of every FP8 tile.

Drain
~~~~~

Once every cell has its final sum, the tile leaves the top edge one row per cycle, row 0 first, on ``drain_valid``/``drain_ready`` with the 32 sums of the row in ``drain_data``, the row number in ``drain_row`` and ``drain_last`` on row 31.
All 32 rows are drained whatever ``m_valid`` is. ``drain_done`` pulses when the accumulator is free again.

Post commands
~~~~~~~~~~~~~

For each tile, ``mar_post`` takes the next ``mar_post_cmd_t`` and 32 drain rows.
If ``lane_load`` is set, it first reads the tile's 32 bias words from the four lines at ``bias_base`` and 32 scale words from the four lines at ``scale_base`` (word j at byte 4j of the four lines).
Row r below ``m_valid`` is written to line ``out_base.line + r * out_row_lines``, as ceil(``n_valid`` / 8) lines for INT32 and FP32 and one line for one-byte formats. A one-byte row of 16 columns or less is written as the 16 bytes at ``out_line_offset``, by read-modify-write of its line. With ``psum_in`` the row at ``psum_base.line + r * psum_row_lines`` is added before bias, and with ``psum_out`` the combined row is written there as 4-byte words instead of the output.
``done`` pulses with the tag after the tile's last write has been accepted.

Buffer states
~~~~~~~~~~~~~

The filled and in-use state of every strip and output buffer is kept in ``mar_seq`` rather than in ``mar_spad``.
``mar_seq`` counts DMA completions in order, issues a tile only when its strips are loaded, frees a strip on the feed's ``done`` for the tile that last uses it, and frees an output half when its store is done.
The feed, the post unit and the DMA therefore need no view of the buffer table, because the tile and post queues only carry work whose data is already in place.

Jobs
~~~~

``mar_cmd`` hands a decoded ``mar_gemm_t`` to ``mar_seq`` on ``job``.
``mar_seq`` reports ``done`` with OK or DMA_ERROR once every store of the job has its write response.
``mar_sched`` dispatches a context to ``mar_cmd`` only while ``seq_idle`` is high, and ``mar_cmd`` then passes that context's head descriptor to ``mar_seq``.
