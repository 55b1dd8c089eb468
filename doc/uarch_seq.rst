Tile sequencer
==============

``mar_seq`` runs one decoded GEMM (``mar_gemm_t``) at a time as a loop nest of output tiles over K chunks.
It loads operand strips and bias and scale vectors into the context's scratchpad window through the low-priority DMA port, sends one tile command to ``mar_feed`` and one post command to ``mar_post`` per tile and chunk, stores each finished output block with one 2D DMA store, and reports the job done to ``mar_cmd``.
Loads, tiles and stores overlap.
Every load is issued as soon as its buffer is free, so the strips of later tiles arrive while the array works on earlier ones.
A preemption request stops the job at a tile boundary, has the feed drop the tiles it holds that have not started, and saves a resume point, and a job that arrives with a resume point continues from it.
An idle unit can also take a standby job, run its setup and load only the strips of its first tile, and continue from there without repeating either when the same job is dispatched.
``mar_top`` reaches the unit through ``mar_seq_dual`` (see `Wrapper`_), and the parameter ``INST`` gives the instance number that every tag carries.

::

   job --> setup --> load walk (mar_seq_load) --------------+--> DMA command register --> dma_cmd
                 |     A, B strips, in tile order           |
                 |                                          |
                 +-> tile walk (mar_seq_issue) --> tile --> mar_feed
                 |     strips loaded? quadrants on?   \
                 |                                     post queue --> post_cmd --> mar_post
                 |                                          |
                 +-> blocks and vectors (mar_seq_out) ------+
                       stores, bias, scale, output halves

The unit is built from ``mar_seq`` (job control, DMA arbitration) and these sub-modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mar_seq_setup``
     - Setup cycles. Job constants, window regions, the serial multiplies and the first visit of both walks, at the resume point for a resumed job.
   * - ``mar_seq_loop``
     - Loop counters of one walk through the tiles (N block, M block, K chunk, M tile, N tile), with the edge flags, the ragged ``m_valid`` and ``n_valid`` and the chunk length.
   * - ``mar_seq_load``
     - Load walk. Issues A and B strip loads in tile order and tracks their completion.
   * - ``mar_seq_track``
     - Completion tracker. Turns out-of-order DMA completions into an in-order count of loaded strips.
   * - ``mar_seq_issue``
     - Tile issue. Decides each dispatch, holds the tile command register, and builds the tile command and the resume record.
   * - ``mar_seq_walk``
     - Tile walk. Position, strip and output buffer addresses, tags and post command fields of the next tile, and the pass over the finished tiles of a resumed visit.
   * - ``mar_seq_inflight``
     - Accepted tiles until their post command is done. Holds the start, feed and post queues and the strip release counts, and builds the post command.
   * - ``mar_seq_out``
     - Output block stores, bias and scale loads, and the ordering of post commands against them.

``mar_seq_loop`` is instantiated twice, once per walk, and ``mar_seq_track`` once per operand.
``mar_seq_walk`` and ``mar_seq_inflight`` sit inside ``mar_seq_issue``.
``mar_seq_pkg`` holds the structures passed between the sub-modules (job constants, first visit, tile position, feed and post entries).
All sizes below are for the shipped configuration (``ARRAY_DIM`` = 32).
TM and TN are the tile rows and columns of the shape: 32 and 32 for full, 16 and 32 for half, 16 and 16 for quarter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_valid``, ``job_ready``, ``job``
     - in, out, in
     - Decoded GEMM. ``job_ready`` is high while the unit is idle, and while it holds a standby job equal in every field to ``job`` of the previous cycle and is not dropping it. ``job`` must be held for a cycle before ``job_valid`` is raised towards a standby.
   * - ``done_valid``, ``done``
     - out
     - One pulse per job with the context, the status and ``suspended``.
   * - ``idle``
     - out
     - No job is active, no standby job is held and nothing is in flight.
   * - ``front``
     - out
     - The dispatched job holds the tile channel (see `Tile channel`_).
   * - ``preempt_req``
     - in
     - Start no further tile of the running job. Sampled only while ``front`` is high.
   * - ``abort_req``, ``abort_status``
     - in
     - Abort the dispatched job and retire it with ``abort_status`` (ST_BUDGET_ABORT or ST_SW_ABORT). Sampled in every cycle from the cycle after acceptance until ``done``, and ignored for a standby job. The first request of a job sets the status.
   * - ``feed_flush_req``
     - out
     - Drop the tiles that the feed holds and has not started. A level, from the cycle a preemption or abort request is seen while ``front`` is high until ``feed_flush_done``.
   * - ``feed_flush_done``, ``feed_flush_dropped``
     - in
     - One pulse per flush with the number of accepted tile commands dropped (0 to 4).
   * - ``feed_start_valid``, ``feed_start_tag``
     - in
     - The first k-step of the tagged tile has issued into the array. Tags arrive in tile order. Every incoming tag carries this instance's number.
   * - ``tile_boundary``
     - out
     - Pulses in the cycle a tile command is accepted by ``mar_feed``.
   * - ``pre_valid``, ``pre_ready``, ``pre_job``
     - in, out, in
     - Standby job. ``pre_ready`` is high while the unit is idle and ``job_valid`` is low.
   * - ``pre_drop``
     - in
     - Discard the standby job. Sampled while ``pre_held`` is high, as a pulse or a level.
   * - ``pre_held``, ``pre_ctx``
     - out
     - A standby job is held, until it is dispatched or its drop has completed, and its context.
   * - ``pre_loaded``
     - out
     - Every standby load has completed, or one has failed and the others have completed.
   * - ``resume_wr_valid``, ``resume_wr_ctx``, ``resume_wr``
     - out
     - Resume record of a suspended job, in the same cycle as its ``done_valid``.
   * - ``stop_resume_valid``
     - out
     - The resume record of a preempted job on ``resume_wr``, in the cycle after its ``front`` falls. It equals the record given with a suspended ``done``.
   * - ``dma_cmd_valid``, ``dma_cmd_ready``, ``dma_cmd``
     - out, in, out
     - Loads and stores on the DMA ``lo`` port. A standby job sends loads only.
   * - ``dma_cancel``
     - out
     - The job's DMA commands are cancelled (see `Abort and DMA errors`_). A command taken while it is high gets no done, and it must be taken in the cycle it is presented.
   * - ``dma_done_valid``, ``dma_done``
     - in
     - Completion of a command, identified by its tag.
   * - ``dma_error``
     - in
     - An error response to one of the job's commands, one pulse per response and before that command's done.
   * - ``tile_valid``, ``tile_ready``, ``tile``
     - out, in, out
     - Tile commands to ``mar_feed``. A command not accepted by the cycle of a preemption or abort request is withdrawn in the next cycle.
   * - ``feed_done_valid``, ``feed_done_tag``
     - in
     - The feed has read every line of the tile. Tags must arrive in tile order.
   * - ``post_valid``, ``post_ready``, ``post_cmd``
     - out, in, out
     - Post commands to ``mar_post``, in tile order.
   * - ``post_done_valid``, ``post_done_tag``
     - in
     - The post unit has written the tile's last output or partial-sum line. Tags must arrive in tile order.
   * - ``quad_want``, ``quad_on``
     - out, in
     - Quadrants requested for the job's shape, and quadrants powered.

Job flow
--------

A fresh job is accepted only in the idle state.
The unit then spends 21 setup cycles on a fresh job and 38 on a resumed one.
``mar_gemm_layout`` gives the region sizes, and the region bases, strip sizes and address steps follow from them one register stage at a time.
Products that depend on the job (Kc times a row stride, and for a resume the block and chunk offsets times the row strides) are formed by shift and add, one multiplier bit per setup cycle, in two banks of five.
The step constants replace every multiply by an index with a running sum, so no multiplier sits in the loops.
At the end of setup both walks start, ``quad_want`` is raised for the shape (Q0 to Q3 for full, Q0 and Q1 for half, Q0 for quarter), and the job runs until every store has its write response.
``done`` is then pulsed, ``quad_want`` is dropped and the unit is idle again.

Both walks visit tiles in the same order:

.. code-block:: none

   for each N block (Nb tiles of TN columns)
     for each M block (Mb tiles of TM rows)
       for each K chunk (Kc_eff elements, the last possibly shorter)
         for each M tile of the block
           for each N tile of the block

The last M tile and the last N tile of the job are ragged when M or N is not a multiple of the tile size, and the last block of each kind may hold fewer tiles.
A visit is one pass over the tiles of a block for one chunk.
With a single chunk (Kc is 0 or at least K) the walk is that of earlier releases, and ``k_len`` is K.

Window placement
----------------

All buffers lie in the context's window, starting at ``win_base`` in both halves of the scratchpad.
Sizes come from ``mar_gemm_layout``, where Kl = ceil(Kc_eff / 32) and ob is the output element size in bytes.
SA, the lines per row of an A strip, is TM when A is stored M x K and 32 when it is stored K x M.
SB is TN when B is stored N x K and 32 when it is stored K x N.

.. list-table::
   :header-rows: 1

   * - Region
     - Half
     - First line
     - Lines
   * - A half 0
     - lower
     - ``win_base``
     - Mb x SA x Kl
   * - A half 1
     - lower
     - A half 0 + its size
     - Mb x SA x Kl
   * - OUT half 0
     - lower
     - A half 1 + its size
     - Mb x TM x ``out_row_lines``
   * - OUT half 1
     - lower
     - OUT half 0 + its size
     - as OUT half 0
   * - BIAS
     - lower
     - OUT half 1 + its size
     - ceil(Nb x TN x 4 / 32)
   * - SCALE
     - lower
     - BIAS + its size
     - as BIAS
   * - PSUM
     - lower
     - SCALE + its size
     - Mb x TM x ``psum_row_lines`` when 0 < Kc < K, else none
   * - B panel
     - upper
     - ``win_base``
     - Nb x SB x Kl

``out_row_lines`` is ceil(Nb x TN x ob / 32) and ``psum_row_lines`` is ceil(Nb x TN x 4 / 32).
A strip is one M tile of A or one N tile of B over one chunk, and strip s of an A region starts at line s x SA x Kl.
Strip s of a B panel stored N x K starts at line s x TN x Kl.
The strips of a B panel stored K x N are interleaved instead, with row k of strip s at line s + k x Nb of the panel, so that the rows of every N tile of the block for one k lie on consecutive lines.
A strip stored one row per k fills one line per k from the start of the line, so a 16-wide strip uses half of each line.
The output tile (mt, nt) of a block starts at byte mt x TM x ``out_row_lines`` x 32 + nt x TN x ob of its OUT half, so the second quarter tile of a one-byte output line starts at byte 16 of the line (``out_line_offset`` = 16).
Its partial sums start at line mt x TM x ``psum_row_lines`` + nt x TN / 8 of PSUM, with row r at ``psum_row_lines`` x r lines further on.
The bias and scale words of N tile nt start at line nt x TN / 8 of their region.

Each stored row of an INT4 operand is copied byte for byte from the start of its line, and the rows of a strip lie on consecutive lines as for INT8.
The feed reads element k of a K-contiguous row at nibble k mod 2 of byte k / 2.

Strip loads
-----------

The load walk steps through the tiles and issues the loads that each tile needs for the first time, A before B.
An A strip is loaded at the first N tile of every M tile of every visit, and a B strip at every N tile of the first M tile of a visit.
With a single chunk the B panel of an N block is loaded in its first M block only, and when the whole of M also fits in one M block the A panel is loaded during the first N block only and stays resident.
With K chunks both panels are loaded again for every visit.

For the tile at rows m0, columns n0 and chunk elements k0 to k0 + ``k_len`` - 1, a row of L elements takes bytes(L) = ceil(L / 2) bytes in INT4 and L bytes otherwise:

.. list-table::
   :header-rows: 1

   * - Load
     - ``ext_addr``
     - ``rows``
     - ``row_bytes``
     - ``spad_stride``
   * - A, ``trans_a`` = 0
     - ``a_addr`` + m0 ``a_stride`` + k0 (k0 / 2 for INT4)
     - ``m_valid``
     - ``k_len`` (INT4: bytes holding k0 to k0 + ``k_len`` - 1)
     - Kl
   * - A, ``trans_a`` = 1
     - ``a_addr`` + k0 ``a_stride`` + m0 (m0 / 2 for INT4)
     - ``k_len``
     - bytes(``m_valid``)
     - 1
   * - B, ``trans_b`` = 1
     - ``b_addr`` + n0 ``b_stride`` + k0 (k0 / 2 for INT4)
     - ``n_valid``
     - ``k_len`` (INT4: bytes holding k0 to k0 + ``k_len`` - 1)
     - Kl
   * - B, ``trans_b`` = 0
     - ``b_addr`` + k0 ``b_stride`` + n0 (n0 / 2 for INT4)
     - ``k_len``
     - bytes(``n_valid``), or the group's columns (see below)
     - Nb

``ext_stride`` is the operand's row stride.

A B strip stored K x N is a column of ``k_len`` rows of 32 bytes, and loaded alone it would cost a read burst per k.
Where a row of the strip fills a line (INT8 or FP8 with TN = 32), the load walk therefore loads the strips of the N tile and of the following N tiles of the block in one command, up to 16 strips, whose rows span their columns together.
Such a group load is issued at the first N tile that needs a B strip, the N tiles it covers issue no load of their own, and its DMA row of up to 512 bytes lands on consecutive lines of the interleaved panel.
When the group covers the whole block with no ragged tile and ``b_stride`` equals the group's bytes, the stored rows are packed, and 2^p of them are loaded as one DMA row with ``ext_stride`` and ``spad_stride`` scaled by 2^p.
p is the largest value with 2^p x Nb x 32 at most 1 KiB, and at most the number of trailing zero bits of ``k_len``.
The DMA then reads the block in bursts of up to 32 beats, as it reads a strip stored N x K with K of 1,024.
Longer bursts would read no faster, and they would put more of the running job's read data ahead of an urgent load of a would-be preemptor.
A standby job loads its strips one at a time, because it loads only the strips of its first tile.
With Nb = 1 that strip is the whole block, so packed rows are still loaded 2^p at a time, and the first tile of a would-be preemptor does not wait for a read per k.

A strip load waits only for its own buffer:

* B strip s of a panel waits until strip s of the previous panel has been released, that is until fewer B strips are resident than the previous panel held. A group load waits until its last strip is free.
* The A strips of each visit go to the other A half than the previous visit's. A strip waits until the strip that last used its slot has been released.

A strip is released when the feed reports done for the tile that carries its release bit.
No load is issued before the buffers it overwrites are free, and loads never wait for one another, so up to 32 loads per operand can be queued in the DMA.
Each tracker keeps one done bit per tag and advances its loaded count over consecutive done bits, one per cycle.
A group load takes a tag per strip and reports done under the tag of its first strip.
The done bits of its other strips are set in the cycle after the issue, so the count passes all of them once the load completes.

Tile and post commands
----------------------

The tile walk issues a tile once its A and B strips are counted as loaded, every quadrant of the shape is on, the feed and post queues have room, no preemption or abort is pending, and, for the first tile of an output block, the store queue has room.
Tile tags count up by one per tile in ``tag[7:0]``, and ``tag[8]`` is ``INST``.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``a_base``, ``b_base``
     - Strip slot in the lower and upper half.
   * - ``a_kmajor``, ``b_kmajor``
     - Not ``trans_a``, and ``trans_b``.
   * - ``a_row_lines``, ``b_row_lines``
     - Kl for a K-contiguous operand, otherwise the line step per k, 1 for A and Nb for B.
   * - ``k_len``
     - Elements of the tile's chunk.
   * - ``m_valid``, ``n_valid``
     - Rows and columns of the tile inside C.
   * - ``mode``, ``fmt_a``, ``fmt_b``, ``shape``
     - From the job. ``mode`` is MODE_I8I8, MODE_I8I4, MODE_I4I4 or MODE_FP8 by the operand formats.
   * - ``a_release``
     - Last N tile of the M tile. With a resident A panel, only in the last N block.
   * - ``b_release``
     - Last M tile of the visit. With a single chunk, only in the last M block of the N block.

The post command of a tile is queued when the feed accepts the tile command and is sent to ``mar_post`` only after ``feed_start_valid`` for its tag.
Until its first k-step issues, a flush can still drop the tile, and ``mar_post`` waits for the drain of every command it accepts, so a dropped tile's command must never reach it.
The post unit still has the tile's k-steps plus the array latency before the first drain row.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``out_base``, ``out_line_offset``
     - Line and byte of the tile in its OUT half, as placed above.
   * - ``out_row_lines``
     - ``out_row_lines``.
   * - ``psum_in``
     - Every chunk but the first.
   * - ``psum_out``
     - Every chunk but the last. The tile's rows go to PSUM as 32-bit words and no output is written.
   * - ``psum_base``, ``psum_row_lines``
     - Partial-sum lines of the tile, as placed above.
   * - ``acc_fp``
     - Set in MODE_FP8.
   * - ``lane_load``
     - See the lane rule below.
   * - ``bias_base``, ``scale_base``
     - Vector lines of the N tile.
   * - ``bias_en``, ``scale_en``
     - From the job on final-chunk tiles, clear on partial-sum tiles.
   * - ``fmt_out``, ``relu``, ``clamp_en``, ``clamp_min``, ``clamp_max``
     - From the job.

The lane registers of ``mar_post`` hold the bias and scale words of one N tile and are read only by final-chunk tiles.
``lane_load`` is set, when bias or scale is enabled, on the first final-chunk tile after the start or resumption of the job and on every later final-chunk tile whose N tile differs from that of the final-chunk tile before it.
With several N tiles in the N block that is every final-chunk tile, and with a single N tile it is the first final-chunk tile of the N block.
Partial-sum tiles never load the lanes and are sent with ``bias_en`` and ``scale_en`` clear, so a chunked job whose first tiles are partial sums never presents a tile that reads lanes left from an earlier job or from reset.

A post command leaves the queue only when two conditions hold for the first final-chunk tile of its block and of its N block:

* the OUT half of the block is free, that is the store of the block before the previous one has completed;
* the bias and scale vectors of the N block have been loaded.

Output blocks and vectors
-------------------------

Once the post unit reports done for the last tile of the last chunk of a block, one DMA store writes the block:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ext_addr``
     - ``c_addr`` + m0 ``c_stride`` + n0 ob
   * - ``ext_stride``
     - ``c_stride``
   * - ``rows``
     - min(Mb x TM, M - m0)
   * - ``row_bytes``
     - min(Nb x TN, N - n0) x ob
   * - ``spad_addr``, ``spad_stride``
     - OUT half of the block, ``out_row_lines``

m0 and n0 are the first row and column of the block.
Blocks use the OUT halves alternately in walk order, so block b of the job (counting N blocks times the number of M blocks, plus the M block) uses half b mod 2.
The OUT half is reused only after its store is done.
The bias and scale vectors of an N block are loaded, one row of min(Nb x TN, N - n0) words each, once the last post command of the previous N block is done, and only when enabled.

The DMA command register takes stores first, then vectors, then strips.
``tag[8]`` of every command is ``INST``, and the stream is in ``tag[7:6]``:

.. list-table::
   :header-rows: 1

   * - ``tag[7:6]``
     - Stream
     - ``tag[5:0]``
   * - 0
     - A strip
     - Load number modulo 64.
   * - 1
     - B strip
     - Load number modulo 64.
   * - 2
     - Vector
     - 0 bias, 1 scale.
   * - 3
     - Store
     - OUT half.

Preemption
----------

``preempt_req`` stops the tile walk at its current position in the cycle it is seen.
``feed_flush_req`` is driven from ``preempt_req`` without a register, ANDed with the unit's own state (running, no flush done yet for this job), and is held by the registered stop until ``feed_flush_done``.
A tile command presented in the cycle of the request can still be accepted, and the feed then counts it as dropped.
From the next cycle ``tile_valid`` is low, and a command that was presented but not accepted is withdrawn.
The feed starts no accepted tile later than 2 cycles after ``feed_flush_req`` rises, drops every accepted tile that has not started, and then pulses ``feed_flush_done`` with the number dropped.
Dropped tiles produce no start, no feed done and no drain.

The unit keeps the tiles handed to the feed in three queues of four entries (``mar_seq_queue``):

.. list-table::
   :header-rows: 1

   * - Queue
     - Entry
     - Pushed
     - Popped
   * - Start
     - Tag and loop position (tiles started before it, N block, M block, K chunk, M tile, N tile)
     - At acceptance
     - At ``feed_start_valid``
   * - Feed
     - Tag and strip release bits
     - At acceptance
     - At feed done
   * - Post
     - Post command
     - At acceptance
     - When sent to ``mar_post``

At ``feed_flush_done`` the youngest ``feed_flush_dropped`` entries are removed from every queue.
An assertion checks that they are the entries left in the start queue, apart from a tile whose start pulse comes in the same cycle, and the oldest of them gives the resume point.
Tiles that started run to the end of their post-processing, so their outputs or partial sums are in the window.
No strip load is issued after the stop, while loads already issued, stores of complete blocks and vector loads run to their end.
The store entry of the incomplete block is dropped.
When the flush is done and nothing is left in flight, ``done`` is pulsed with ``suspended`` set and status ST_OK, together with the resume record:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``valid``
     - 1.
   * - ``desc_idx``
     - The job's descriptor index.
   * - ``tile``
     - Tiles started since the descriptor began, counting every chunk of every tile and every earlier run of the descriptor.
   * - ``n_block``, ``m_block``, ``k_chunk``, ``m_tile``, ``n_tile``
     - Position of the first tile not started.

The first tile not started is, in this order of precedence, the first dropped tile, the withdrawn tile, or the next position of the tile walk.
A withdrawn tile gives its tag back, so the tags of accepted tiles stay consecutive.
A request after every tile has started finds nothing to stop, nothing is dropped, and the job completes normally with no resume record.
A request in setup suspends the job before its first tile, at the point where it would have started.
Its flush is raised when the job enters the run state and finds the feed empty.

A job whose ``resume.valid`` is set starts both walks at the beginning of the saved visit, that is at M tile 0 and N tile 0 of the saved block and chunk.
The panels of that visit are loaded in full, whatever the single-chunk and resident-panel rules would skip.
The tile walk then passes over the tiles of the visit before the saved tile at one per cycle, without sending them, as soon as their strips are loaded.
Passing over a tile releases its strips and, for the first tile, queues the block's store entry.
The first final-chunk tile that is sent opens its OUT half and, by the lane rule, loads the lanes.
The saved tile count continues, so a second preemption reports the total.
The OUT half of the saved block follows the block parity rule above, for which the setup forms the parity of the number of M blocks by a 16-step restoring division.
A job stopped again before it has passed the saved tile saves the same point.

A stopped job gives up the tile channel when its flush is done, and the preemptor runs in another instance while this one drains, stores and writes its record.
The preemptor skips setup and its first loads when it was held as a standby job (see `Standby jobs`_).

Tile channel
------------

``front`` rises in the cycle after a job handshake and falls once per dispatched job, when all of these hold:

* no further tile command will be presented, because the tile walk has passed its last tile or the job was preempted, aborted or hit a DMA error, and no tile command is waiting for ``tile_ready``;
* the flush that a preemption, abort or DMA error requested is done;
* every tile handed to the feed has started.

The last condition is needed because a flush drops every accepted tile that has not started, whichever instance sent it.
A start pulse in the current cycle counts, so after the last tile ``front`` is low from the cycle after that tile's ``feed_start_valid``.
Once ``front`` is low, a flush of the next job cannot drop one of this job's tiles.
``front`` falls at the latest in the cycle the job goes idle, and it stays low in idle and while a standby job is held.
``preempt_req`` is sampled only while ``front`` is high, and ``feed_flush_req`` is raised only then, so the pool can route the request to the front instance alone.
``abort_req`` is honoured from the cycle after acceptance until ``done``, also once ``front`` has fallen, when it stops the stores and vector loads that remain but needs no flush.
Assertions check that ``tile_valid`` and ``feed_flush_req`` are high only with ``front``, that ``front`` rises only after a handshake and falls only by the rule above, and that it is low at ``done``.

Standby jobs
------------

An idle unit takes a standby job on ``pre_valid`` when no job is presented in the same cycle.
It runs the setup of the job as for a dispatched one, raises ``quad_want`` for the shape at the end of setup, and then issues only the loads that the tile walk needs before it can send its first tile:

* for a fresh job, the A and B strips of tile (0, 0) of the first visit;
* for a resumed job, the strips of the tiles of the saved visit up to and including the saved tile, which the tile walk passes over in standby;
* the bias and scale vectors of the first N block, when enabled.

The load walk stops after the position of that tile, and the tile walk sends nothing.
No post command, store or flush request is issued, ``front`` stays low and ``abort_req`` is ignored.
``pre_held`` is high and ``pre_ctx`` gives the context.
``pre_loaded`` rises once the load walk has stopped, every load has completed and been counted, and the pass-over of a resumed job is done.
A failed load stops the loads, and ``pre_loaded`` then rises when the others have completed.

A job presented on ``job_valid`` that equals the held job in every field of ``mar_gemm_t`` is accepted, also during setup or with loads in flight.
The comparison is registered, so ``job_ready`` follows ``job`` by one cycle and the handshake comes in the cycle after the job is first presented at the earliest.
An assertion checks that an accepted standby equals ``job`` in its cycle.
The unit continues from where the standby stopped, with no second setup and no repeated load, and ``front`` rises.
With ``pre_loaded`` high and the quadrants on, the first ``tile_valid`` comes in the second cycle after the handshake.
After a failed standby load the job retires as ST_DMA_ERROR without sending a tile or a DMA command.
A job that differs in any field, a changed resume point included, is not accepted, and ``job_ready`` stays low until the standby has been dropped and the unit is idle.

``pre_drop`` discards the standby job.
``pre_loaded`` falls at once, no further load is issued, and ``dma_cancel`` is raised from the next cycle.
In setup the unit goes idle in the next cycle.
Otherwise it waits until every load in flight has completed and then goes idle, without a ``done``.
``pre_held`` stays high until then, and an assertion checks that the unit is never idle with a DMA command outstanding.
A late fill of a dropped standby therefore cannot land in a window after the next job of this instance has loaded it.
A ``pre_drop`` in the cycle that a matching job is accepted is ignored.

Abort and DMA errors
--------------------

``abort_req``, ``dma_error`` and a DMA done with the error bit all stop the job from issuing anything new.
An abort flushes the feed as a preemption does and withdraws a tile command that was not accepted, but saves no point.

``dma_cancel`` is high while the unit runs a job that was aborted with ST_SW_ABORT or a standby that is being dropped.
The DMA command register is then emptied in the same cycle, because the pool or the DMA takes and discards a command presented with ``dma_cancel`` high, and the command is not counted as outstanding.
The DMA cancels every accepted command of the instance that has not issued a burst and reports it done with the error bit, so the unit waits only for the commands already on the bus.
A budget abort leaves ``dma_cancel`` low, and its queued loads and stores run to their end.
A DMA error is taken from ``dma_error``, which the DMA raises with the first error response, because the failing command's done comes only once all of its bursts have returned.
The job then withdraws a tile command that was not accepted and, while it holds the tile channel, flushes the feed as an abort does, so it gives up the channel within a few cycles of the response.
A DMA command already presented keeps its valid until it is taken, and the job waits for its outstanding commands before it reports ``done``.
An error done of a command cancelled by ``dma_cancel`` sets the error state as well, but the abort status is reported.
Post commands of tiles that have started are still sent.
One whose output half or vectors are not ready waits until no DMA command is outstanding, because the store or load it waited for will not be issued.
When every outstanding DMA command, tile and post command has finished, ``done`` reports ``abort_status`` after an abort, else ST_DMA_ERROR, and no resume record is written.
An abort together with a preemption therefore retires the job.
Output blocks that were not stored are dropped.

Limits of this release
----------------------

* A K-contiguous INT4 operand (A stored M x K, or B stored N x K) with an odd Kc below K would start every other chunk at the high nibble of a byte, and the tile command carries no nibble offset. Decode therefore retires such a descriptor with DECODE_ERROR.
* A vector load that becomes due while a stopped job drains is still issued.
* A tile is sent only once its whole strips are loaded. Every strip of an interleaved B panel with packed rows spans the whole panel in memory, so the first tile of the panel waits until all of it has been read (256 KiB for the 256 x 256 x 1,024 INT8 benchmark with Nb = 8, about 8,400 cycles at 200-cycle latency).
* An A strip stored K x M is still loaded on its own as ``k_len`` rows of bytes(``m_valid``), one read burst per k, and the strips of an A panel are not interleaved.
* In the small configuration (``ARRAY_DIM`` = 4) an N tile's bias, scale and partial-sum words fill less than a line, and the post command carries no byte offset for them. A block with bias, scale or K chunks is correct only when it holds one N tile (Nb = 1), and decode does not reject other cases.

Verification
------------

``make test-seq`` runs ``dv/seq/tb_mar_seq.sv`` in Verilator with assertions on and random initial state, built once for each instance number, ``INST`` = 0 (``test-seq-inst0``, seed 11), 1 (``test-seq-inst1``, seed 12) and 2 (``test-seq-inst2``, seed 14).
``test-seq-small`` (seed 13) builds it for the small configuration and runs a shorter list of the same kinds of cases on M and N in {1, 3, 4, 5, 13, 32}, with Nb = 1 where the limit above applies.
The testbench contains behavioral models of the DMA (byte memory, scratchpad array, random and out-of-order latency, error injection), the feed (reads the named operand lines at tile acceptance and again at done, and requires them to be equal, holds up to four accepted tiles that have not started, refuses commands in random bursts, and reports each start with its tag), the feed flush, the array drain with two accumulator credits, the post unit (partial-sum combine and spill, bias, scale, ReLU, clamp and saturation from its lane registers, and byte writes within shared output lines) and quadrant power.
An independent tile walk in the testbench gives the expected order, edges, ``k_len``, chunk flags, window placement and ``lane_load`` of every tile and post command.
The flush model lets the oldest waiting tile start at random, as if its first k-step were already issued, drops the others, returns their expected positions to the front of the walk, and pulses ``feed_flush_done`` 1 to 8 cycles later.
It fails a flush request that falls before its done, a second flush in one run, a tile accepted after the first flush cycle, a missing flush request in the cycle of a preemption, a tile withdrawn without a stop or DMA error, and a post command of a dropped tile.
A post command that reads the lanes without a lane load since reset is also reported.
Every operand element that the feed reads is compared with the source matrix in memory, and every load must read only bytes of the stored operand and vector rows.
An independent checker computes C from the source matrices and compares every element and that every C byte is written exactly once.
It also reports a load that overwrites a strip of a tile still in the feed, a post write into a block being stored, any buffer outside the window, and any command issued after an error or abort.
The array and post models compute FP8 jobs with integer arithmetic on the raw codes, because the sequencer only moves bytes, so FP8 jobs check data movement and not FP8 values.

Jobs cover M, N and K in {1, 31, 32, 33, 100, 256}, Mb and Nb from 1 to 8, every mode and output format, every shape, Kc of 0, K, 1, 32, 33, K - 1 and random values, both transposes, odd strides and unaligned addresses, bias and scale.
A third of the jobs with B stored K x N have packed B rows (``b_stride`` of N bytes), with Nb set to hold the whole of N where N is a multiple of TN.
Load hazards and the junk that the DMA model writes into lines in flight are taken line by line, because the strips of an interleaved panel share a range of lines.
Preemption tests hold ``preempt_req`` until the job ends and stop jobs at random points up to 20 times each, resume them from the saved record after filling every scratchpad line except the OUT halves and PSUM of the window with random data, and require the saved position to be that of the next tile of the testbench's walk and the result to be exact.
The flush model returns the dropped tiles to the front of the walk, so when a flush drops tiles the saved position must be that of the oldest dropped tile, and a run fails unless at least one resume point lands on a dropped tile (25 with ``INST`` = 0).
Twelve jobs, one per shape and Kc of 1, 32, 33 and K - 1, are stopped up to six times each when a chosen tile of the run is accepted or starts, followed by 0 to 3 cycles, with the first and the last tile each chosen in a quarter of the stops.
Every tile must be sent exactly once over all runs of a job, the tile count of the resume record must equal the tiles that started, and the result must be exact.
Other tests stop a job again within 40 cycles of its resumption, request a preemption during a job's only tile, abort jobs with both statuses, and abort and preempt in the same cycle.
A job is also interrupted by reset one cycle into a flush, and the next job is presented in the first cycle after reset.

Every tile and DMA tag must carry ``INST`` in bits 9 and 8, and a store must carry stream code 3.
The testbench fails a ``front`` that rises without a handshake, falls twice in one job, falls while the feed holds a tile of the job that has not started, is high in idle or standby or at ``done``, or never falls, and a ``tile_valid`` or flush request without ``front``.
Standby tests hand 18 jobs over as standby jobs, one per mode, shape and Kc case of 0, K, 1, 32, 33 and K - 1, and dispatch each one after its loads are complete, during setup, or just after its first load.
Every load accepted while a standby job is held must read only rows and elements that the first tile reads (for a resume, the tiles of the saved visit up to the saved tile) or the first N block's vectors, and when ``pre_loaded`` rises the strip and vector loads must number exactly those of the first tile.
The result of every job must be exact.
Three standby jobs fail one of their loads and must retire as ST_DMA_ERROR at dispatch with no tile and no further DMA command.
The DMA model pulses ``dma_error`` for a failing command at a random cycle before its done, and holds that done while the job holds the tile channel, so a job that does not leave the channel on the pulse fails once ``front`` stays high 32 cycles after it.
Six standby jobs are dropped, two in each phase, and the DMA model returns their loads 300 to 600 cycles late.
Three of them are followed in the cycle of the drop by a different job of the same context and window, and three are first presented with a job that differs only in its descriptor index, which must not be accepted for 10 to 40 cycles before ``pre_drop``.
The next job must be accepted only once no load of the dropped job is in flight, and its result must be exact.
The DMA model takes a command presented while ``dma_cancel`` is high in that cycle and drops it, as the pool and ``mar_dma`` do.
Four jobs are preempted up to three times each at a chosen tile and come back through a standby before each resumption.
When a matching job is accepted with ``pre_loaded`` high and its quadrants on, ``tile_valid`` must rise within 2 cycles of the handshake.

The benchmark job is 256x256x1024 INT8 with A stored MxK, B stored NxK, Mb = 1 and Nb = 8, against 200 cycles of read and write latency at 32 bytes per cycle each way, a feed of one k-step per cycle, 64 cycles from the last k-step to the first output row, and one output row per cycle.
Its budget is the 72,817-cycle target less 500 cycles for the descriptor fetch and completion record, which ``mar_seq`` does not see.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - Jobs accepted, each resumption counted, ``test-seq-inst0`` (seed 11) and ``test-seq-inst1`` (seed 12)
     - 192 and 192, all passed, each with four DMA error jobs (three of them failed standby loads), six abort jobs, six dropped standby jobs and one reset
   * - Tiles dropped by flushes, and tile commands withdrawn
     - 52 and 6 (``INST`` = 0), 60 and 6 (``INST`` = 1)
   * - ``test-seq-small`` (seed 13)
     - 106 jobs, all passed, with 23 tiles dropped and 2 commands withdrawn
   * - The same test with seed 7 (``INST`` = 0), seed 23 (``INST`` = 1) and seed 29 (small), run by hand
     - 195, 199 and 75 jobs, all passed, with 86, 50 and 6 tiles dropped and 6, 5 and 2 commands withdrawn
   * - Group loads of B strips stored K x N, and those over packed rows, ``INST`` = 0, 1 and 2 (seed 14)
     - 346 and 17, 92 and 7, 51 and 8. The run fails on a full-size build without either kind.
   * - Loaded standby job, handshake to first ``tile_valid``
     - 2 cycles in each of the 7, 9 and 2 timed jobs
   * - Standby copy of the benchmark job, ``pre_valid`` handshake to ``pre_loaded``, at the benchmark's DMA timing
     - 2,338 cycles (21 setup cycles, two 32 KiB strips of 1,056 beats each, and the 200-cycle latency)
   * - Benchmark cycles, job accepted to done
     - 68,712 (budget 72,317)
   * - Array busy in the benchmark
     - 65,536 k-steps, 95.3%
   * - Synthesis of ``mar_seq`` alone (``make synth-seq``), ASAP7 slow corner, before placement
     - 34,987 cells, worst setup slack +280 ps at 1,876 ps, from ``job`` through the comparison with the held job to ``job_ready``, with 30% of the period as input and as output delay
   * - Faults planted in a copy of the RTL (OUT half of a resumed block, end of the pass-over, OUT half opening after a resume)
     - Each one failed the test
   * - Faults planted in a copy of the RTL, with the flush (resume point from the walk instead of the first dropped tile, post commands sent before their tile starts, tile command not withdrawn) and the earlier lane rule
     - Each one failed the test, the second with the RTL assertions removed as well
   * - Faults planted in a copy of the RTL for standby jobs and ``front`` (a drop that goes idle with loads in flight, no load limit in standby, ``front`` falling before the last tile starts)
     - Each one failed ``test-seq-inst0``. The first failed on the assertion that the unit is never idle with a command outstanding, and with that assertion removed, on the testbench's check that the next job was taken before the dropped loads landed.
   * - A copy of the RTL with a strip stored one row per k sized at ``ARRAY_DIM`` lines per k, as before this release
     - Failed ``test-seq-small`` on the B strip lines of the first half-shape job

Layout of the unit was not run.

Wrapper
-------

``mar_top`` holds ``mar_seq_dual``, a pool of three ``mar_seq`` instances (``INST`` 0 to 2) that share the tile, post and DMA channels.
Each instance has one role at a time:

.. list-table::
   :header-rows: 1

   * - Role
     - Instance state
   * - Front
     - ``front`` high. The instance issues tile commands. At most one instance is front.
   * - Finishing
     - Active with ``front`` low. The job drains, post-processes, stores and reports its done, and starts no further tile.
   * - Standby
     - ``pre_held`` high. The instance holds the scheduler's standby job and loads its first tile.
   * - Idle
     - ``idle`` high.

The front job becomes finishing when its ``front`` falls, which is in the cycle its last tile starts, or once the flush of a preemption or abort is done.
The wrapper then pulses ``stop_valid`` for one cycle, and the scheduler dispatches the next job while the previous one finishes.
``stop_valid`` is raised in the first cycle in which ``front`` is low, so the handover follows the last tile's start pulse by one cycle.

Ports
~~~~~

Beyond the ports of one instance, the wrapper has these towards ``mar_sched``, ``mar_cmd`` and ``mar_top``.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``free``
     - out
     - No instance is front, none lost ``front`` in the previous cycle, and an instance is idle or holds a standby job. A job of another context than a held standby that would preempt still waits for an idle instance.
   * - ``stop_valid``
     - out
     - One pulse in the first cycle in which the front instance's ``front`` is low.
   * - ``idle``
     - out
     - Every instance is idle and no done is waiting to be sent, the done of an instance in its last cycle included.
   * - ``start_valid``, ``start_ctx``
     - out
     - The first tile of a job has started (``feed_start_valid`` of the first tile taken by the instance after the job handshake), and the job's context.
   * - ``abort_pend``, ``abort_budget``
     - in
     - Abort request per context, held until the context's done.
   * - ``ctx_abort_valid``, ``ctx_abort_ctx``
     - in
     - A register ABORT, which drops a standby job of that context.
   * - ``dma_cancel``
     - out
     - ``dma_cancel`` of each instance, to ``lo_cancel`` of ``mar_dma``.
   * - ``ctx_busy``
     - out
     - Per context, registered, an instance that is not idle holds a job, a standby job or the loads of a dropped standby job of the context.
   * - ``dma_error``
     - in
     - ``lo_error`` of ``mar_dma``, to ``dma_error`` of each instance.
   * - ``standby_valid``, ``standby_ctx``, ``standby_preempt``
     - in
     - The scheduler's standby context, and whether it would preempt the running job.
   * - ``ctx_enable``
     - in
     - ENABLE of every context, from the context registers, cleared by ``mar_top`` for a context that owes a budget overrun.

Channels
~~~~~~~~

Tile commands and ``feed_flush_req`` come from the front instance alone, and ``tile_ready`` and ``feed_flush_done`` go to it.
The feed holds only front tiles, because ``front`` falls only once all of the job's accepted tiles have started.
``feed_start_valid``, ``feed_done_valid``, ``post_done_valid`` and DMA dones go to the instance named in tag bits 9 and 8.

The array drains in start order, so post commands must reach ``mar_post`` in start order across instances.
A 16-entry FIFO of instance numbers is pushed at every ``feed_start_valid``, and only the instance at its head may send a post command.
The head is popped at the post handshake.
Every started tile gets exactly one post command, and an instance holds at most four tiles between start and post command, so the FIFO holds at most 12 entries.
An assertion checks that it is never full at a push.

The DMA low port serves the instances in this order:

#. the loads of a standby job that would preempt the running job, with ``urgent`` set;
#. the commands of the front and finishing jobs, in turn;
#. the loads of a plain standby job, only when no front or finishing job has a command waiting and the front job has started its first tile.

An instance with ``dma_cancel`` high is never granted the port, and its command is taken at once and discarded, by the pool if the command is not granted and by ``mar_dma`` if it was granted before the cancel.
``dma_cancel`` of every instance goes to ``lo_cancel`` of ``mar_dma``, which also cancels the instance's accepted commands that have not issued a burst.
A dropped or aborted job therefore starts no burst once its cancel is raised, one cycle after the drop or the abort request, and its instance waits only for the bursts already issued.

A plain standby holds a context that does not beat the running one, so its loads come last and never delay the running job, even when its first tile is large.
A command that was offered and not taken keeps its grant and its ``urgent`` flag until the DMA takes it, except that an urgent load takes the port in place of a waiting command without ``urgent``.
``mar_dma`` allows this change while ``lo_cmd_ready`` is low, and the instance of the displaced command keeps it in its command register.
An urgent load therefore waits at the port only for another urgent load or a ``hi`` command, and not for a plain load that waits for the read split.

Dones leave one per cycle, because ``mar_cmd`` takes one per cycle without a ready.
Each instance's done is held in a register until sent, lowest instance first, so it leaves at most two cycles after the instance goes idle.
``mar_top`` registers the pool's ``done`` once more, and ``mar_cmd``, ``mar_sched`` and the abort requests of ``mar_top`` all take it from that register, one cycle after the pool sends it.
The register breaks the path from the pool through the END_OF_JOB issue of ``mar_cmd`` into the scheduler's decision.
The engine counts the pool as idle only once the register is empty.
The resume point of a preempted job is written when the job leaves the tile channel (``stop_resume_valid`` of the instance), not at its done.
Its context can be dispatched again, and software can read RESUME, long before the job's drain and stores end.
A job that is then aborted or fails a load retires with a status that makes ``mar_cmd`` clear the point.

Job and standby placement
~~~~~~~~~~~~~~~~~~~~~~~~~

A job on ``job_valid`` goes to the instance that holds an equal standby job, otherwise to the lowest idle instance.
It waits while another instance holds a job of the same context, a standby that does not match included, because both load into the same window.
It also waits until the cycle in which the done of the previous job of its context leaves the pool, because ``abort_pend`` of the context is held until that done and would abort the new job.
A match is taken only for a job that was already presented in the previous cycle, because the instance compares ``job`` of that cycle.
A job of the context of a held standby therefore waits one cycle, is then accepted on a match, and otherwise the standby is dropped.

A standby job on ``pre_valid`` goes to the lowest idle instance that is not taking a job in the same cycle.
The offer is taken and discarded when the scheduler names another standby context, when an instance already holds a job or standby of its context, when a job of its context is presented, when its context is aborted in that cycle, or when its context is disabled.
``mar_cmd`` offers the head of the standby context again once the standby moves, so a discarded offer is not lost.
An offer whose context is still being dropped in another instance waits, as does every offer while a presented job waits for an instance.
An offer also waits while another instance holds a standby that is not being dropped, which happens between a dispatch and its acceptance, so at most one standby is held.
The instance records whether the standby would preempt the running job, from ``standby_preempt`` at the take, and follows ``standby_preempt`` while the scheduler names the context.

A held standby is dropped (``pre_drop``) when any of these holds:

* the scheduler names a different standby context (``standby_valid`` high) while an instance is front;
* its context is aborted (``ctx_abort_valid``);
* its context is disabled (``ctx_enable`` low);
* a job of its context is presented and does not match;
* a job of another context is presented, no instance is idle, and the standby would not preempt the running job.

A job of the standby's own context causes a drop only from its second cycle, once the match is known.

A standby that would preempt is never given up for a plain job, which waits for an idle instance instead.
While ``standby_valid`` is low, which is the case between a stop and the next dispatch, the standby is kept.
The scheduler names the next standby a few cycles after a dispatch, while the dispatched job is still on its way through ``mar_cmd``, and no instance is front until that job is accepted.
A standby change is therefore acted on only while an instance is front, so a dispatched standby is accepted and continues without reloading, and one that was not dispatched is dropped in the cycle after the next job is accepted.
The scheduler names no standby while no job runs, so only ``ctx_enable`` drops the standby of a context that is disabled then, and the pool can go idle.

Aborts and preemption
~~~~~~~~~~~~~~~~~~~~~

``preempt_req`` goes to the front instance only.
An abort request of a context goes to the instance that holds a dispatched job of that context, front or finishing, with ST_SW_ABORT, and a budget abort only while the job is front (it still has a tile to start), with ST_BUDGET_ABORT.
A standby job ignores aborts and is dropped through ``pre_drop`` instead.
Its loads that have issued a burst still complete, and its instance stays busy until they do.
``ctx_busy`` shows the context until then, and ``mar_cmd`` writes the SW_ABORT record of the descriptor only once it is low.

``mar_top`` holds the request of a context on ``abort_pend`` from the abort or overrun until the registered done of its job.
An overrun enters the hold for a job that is open, from its dispatch to its registered done, also while the job is finishing.
A finishing instance ignores it, and ``mar_cmd`` retires the job as BUDGET_ABORT if it ends suspended.
A dispatch of a context that owes an overrun (``ctx_overrun_owed`` of ``mar_cmd``) enters the hold as a budget abort, which covers a decision taken before a suspended job's overrun.
``mar_top`` also clears ``ctx_enable`` of such a context, so a standby job of it is dropped and no new one is held.
An abort in the cycle of the job's dispatch enters that hold and reaches the pool one cycle later.
In the dispatch cycle the job is still in ``mar_cmd``, six to eight cycles before it reaches the pool, and no other job of its context is open, which an assertion in ``mar_top`` checks.
The request therefore arrives before any instance holds the job, and ``dispatch_ready`` stays off the pool's abort logic.

Assertions check that at most one instance is front, requests a flush or holds a standby that is not being dropped, that tile commands and flush requests come only from the front instance, that no two active instances share a context, that every feed start and DMA done names an active instance, that the post order FIFO is never full at a push, that the DMA and post channels hold their commands while not taken, that the DMA takes a granted command of a cancelled instance at once, that ``pre_ready`` of an offer that is not stale equals the take of the picked instance, and that an instance never owes two dones.

The DMA model of ``test-seq-dual`` discards a command presented while its instance's ``dma_cancel`` is high, and an accepted command whose first burst is due after its instance raises ``dma_cancel`` completes with the error bit and moves no data.
A failing command pulses the ``dma_error`` bit of its instance after its first burst and before its done, and its done is held while that instance is front, so the test fails unless the instance gives up ``front`` within 32 cycles of the pulse, and unless this happens for at least one dispatched job.
The test fails on a command taken or a burst issued while the pool drops a standby, or from the second cycle after a software abort of a dispatched job, on a context with loads in flight that ``ctx_busy`` does not show, and unless some command is discarded and some accepted command is cancelled.
Its other checks are listed in "Marinette-MXU verification", section "Sequencer pool unit test".

Paths between ports
~~~~~~~~~~~~~~~~~~~

Some outputs of the pool follow its inputs in the same cycle.
Such a path has 40% of the period, because ``syn/constraint.sdc`` gives 30% of it to the input delay and 30% to the output delay, and the pool is also laid out as a unit with these delays.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Logic
   * - ``abort_pend``, ``abort_budget``
     - ``feed_flush_req``
     - Bit of the instance's context, abort request and flush request of the front instance
   * - ``job``
     - ``job_ready``
     - Context compares of the placement
   * - ``job``, ``pre_job``, ``standby_ctx``, ``ctx_enable``
     - ``pre_ready``
     - Stale checks of the offer and the idle instance left for it

The bit of a per-context input (``abort_pend``, ``abort_budget``, ``ctx_enable``) is selected by a context number through a balanced tree of multiplexers, with the input widened to every value of the number.
``pre_ready`` is not formed from ``job_ready``.
While no standby is held, the placement keeps the lowest idle instance for ``job`` unless the context of ``job`` is busy, so an offer is taken when a second instance is idle.
When that context is busy, an offer is taken when any instance is idle and ``job_valid`` is low.
The context compares of ``job`` select between the two cases in the last levels of logic.
