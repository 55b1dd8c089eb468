Tile sequencer
==============

``mar_seq`` runs one decoded GEMM (``mar_gemm_t``) at a time as a loop nest of output tiles.
It loads operand strips and bias and scale vectors into the context's scratchpad window through the low-priority DMA port, sends one tile command to ``mar_feed`` and one post command to ``mar_post`` per tile, stores each finished output block with one 2D DMA store, and reports the job done to ``mar_cmd``.
Loads, tiles and stores overlap.
Every load is issued as soon as its buffer is free, so the strips of later tiles arrive while the array works on earlier ones.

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

The unit is built from ``mar_seq`` (job control, constants, DMA arbitration) and five sub-modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mar_seq_loop``
     - Loop counters of one walk through the tiles (N block, M block, M tile, N tile), with the edge flags and the ragged ``m_valid`` and ``n_valid``.
   * - ``mar_seq_load``
     - Load walk. Issues A and B strip loads in tile order and tracks their completion.
   * - ``mar_seq_track``
     - Completion tracker. Turns out-of-order DMA completions into an in-order count of loaded strips.
   * - ``mar_seq_issue``
     - Tile walk. Issues tile and post commands and counts strip releases.
   * - ``mar_seq_out``
     - Output block stores, bias and scale loads, and the ordering of post commands against them.

``mar_seq_loop`` is instantiated twice, once per walk, and ``mar_seq_track`` once per operand.
All sizes below are for the shipped configuration (``ARRAY_DIM`` = 32, so TM = TN = 32 in the full shape).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``job_valid``, ``job_ready``, ``job``
     - in, out, in
     - Decoded GEMM from ``mar_cmd``. ``job_ready`` is high only while the unit is idle.
   * - ``done_valid``, ``done``
     - out
     - One pulse per job with the context and ST_OK or ST_DMA_ERROR.
   * - ``idle``
     - out
     - No job is active and nothing is in flight.
   * - ``preempt_req``
     - in
     - Not used in this release. A started GEMM runs to its end.
   * - ``tile_boundary``
     - out
     - Pulses in the cycle a tile command is accepted by ``mar_feed``.
   * - ``resume_wr_valid``, ``resume_wr_ctx``, ``resume_wr``
     - out
     - Resume record. ``resume_wr_valid`` is held low in this release. ``resume_wr.tile`` carries the number of tiles issued.
   * - ``dma_cmd_valid``, ``dma_cmd_ready``, ``dma_cmd``
     - out, in, out
     - Loads and stores on the DMA ``lo`` port.
   * - ``dma_done_valid``, ``dma_done``
     - in
     - Completion of a command, identified by its tag.
   * - ``tile_valid``, ``tile_ready``, ``tile``
     - out, in, out
     - Tile commands to ``mar_feed``.
   * - ``feed_done_valid``, ``feed_done_tag``
     - in
     - The feed has read every line of the tile. Tags must arrive in tile order.
   * - ``post_valid``, ``post_ready``, ``post_cmd``
     - out, in, out
     - Post commands to ``mar_post``, in tile order.
   * - ``post_done_valid``, ``post_done_tag``
     - in
     - The post unit has written the tile's last output line. Tags must arrive in tile order.
   * - ``quad_want``, ``quad_on``
     - out, in
     - Quadrants requested for the job's shape, and quadrants powered.

Job flow
--------

A job is accepted only in the idle state.
The unit then spends seven setup cycles computing the job's constants.
``mar_gemm_layout`` gives the region sizes, and the region bases, strip sizes and address steps follow from them one register stage at a time.
The step constants replace every multiply by an index with a running sum, so no multiplier sits in the loops.
At the end of setup both walks start, ``quad_want`` is raised for the shape (all four quadrants for the full shape), and the job runs until every store has its write response.
``done`` is then pulsed, ``quad_want`` is dropped and the unit is idle again.

Both walks visit tiles in the same order:

.. code-block:: none

   for each N block (Nb tiles of 32 columns)
     for each M block (Mb tiles of 32 rows)
       for each M tile of the block
         for each N tile of the block

The last M tile and the last N tile of the job are ragged when M or N is not a multiple of 32, and the last block of each kind may hold fewer tiles.
The whole of K is one chunk (``k_len`` = K), and the feed masks the K tail.

Window placement
----------------

All buffers lie in the context's window, starting at ``win_base`` in both halves of the scratchpad.
Sizes come from ``mar_gemm_layout``, where Kl = ceil(K / 32) and ob is the output element size in bytes.

.. list-table::
   :header-rows: 1

   * - Region
     - Half
     - First line
     - Lines
   * - A half 0
     - lower
     - ``win_base``
     - Mb x 32 x Kl
   * - A half 1
     - lower
     - A half 0 + Mb x 32 x Kl
     - Mb x 32 x Kl
   * - OUT half 0
     - lower
     - A half 1 + Mb x 32 x Kl
     - Mb x 32 x ceil(Nb x 32 x ob / 32)
   * - OUT half 1
     - lower
     - OUT half 0 + its size
     - as OUT half 0
   * - BIAS
     - lower
     - OUT half 1 + its size
     - ceil(Nb x 32 x 4 / 32)
   * - SCALE
     - lower
     - BIAS + its size
     - as BIAS
   * - B panel
     - upper
     - ``win_base``
     - Nb x 32 x Kl

A strip is one M tile of A or one N tile of B over K, and it occupies 32 x Kl lines of its region.
Strip s of a region starts at line s x 32 x Kl.
The output tile (mt, nt) of a block starts at line mt x 32 x ``out_row_lines`` + nt x ob of its OUT half, where ``out_row_lines`` = ceil(Nb x 32 x ob / 32).
The bias and scale words of N tile nt start at line 4 nt of their region.

Strip loads
-----------

The load walk steps through the tiles and issues the loads that each tile needs for the first time, A before B.
An A strip is loaded at the first N tile of every M tile, and a B strip at every N tile of the first M tile of an N block.
When the whole of M fits in one M block, the A panel is loaded during the first N block only and stays resident.

.. list-table::
   :header-rows: 1

   * - Load
     - ``ext_addr``
     - ``rows``
     - ``row_bytes``
     - ``spad_stride``
   * - A, ``trans_a`` = 0
     - ``a_addr`` + m0 ``a_stride``
     - min(32, M - m0)
     - K
     - Kl
   * - A, ``trans_a`` = 1
     - ``a_addr`` + m0
     - K
     - min(32, M - m0)
     - 1
   * - B, ``trans_b`` = 1
     - ``b_addr`` + n0 ``b_stride``
     - min(32, N - n0)
     - K
     - Kl
   * - B, ``trans_b`` = 0
     - ``b_addr`` + n0
     - K
     - min(32, N - n0)
     - 1

``ext_stride`` is the operand's row stride.
A strip load waits only for its own buffer:

* B strip s of an N block waits until strip s of the previous N block has been released, that is until fewer than Nb B strips are resident.
* The A panel of each M block visited goes to the other A half than the previous one, across N block boundaries as well. A strip waits until the strip that last used its slot has been released.

A strip is released when the feed reports done for the tile that carries its release bit.
No load is issued before the buffers it overwrites are free, and loads never wait for one another, so up to 32 loads per operand can be queued in the DMA.
Each tracker keeps one done bit per tag and advances its loaded count over consecutive done bits, one per cycle.

Tile and post commands
----------------------

The tile walk issues a tile once its A and B strips are counted as loaded, every quadrant of the shape is on, the feed and post queues have room, and, for the first tile of an output block, the store queue has room.
Tile tags count up by one per tile.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``a_base``, ``b_base``
     - Strip slot in the lower and upper half.
   * - ``a_kmajor``, ``b_kmajor``
     - Not ``trans_a``, and ``trans_b``.
   * - ``a_row_lines``, ``b_row_lines``
     - Kl for a K-contiguous operand, otherwise 1.
   * - ``k_len``
     - K.
   * - ``m_valid``, ``n_valid``
     - Rows and columns of the tile inside C.
   * - ``a_release``
     - Last N tile of the M tile. With a resident A panel, only in the last N block.
   * - ``b_release``
     - Last M tile of the last M block of the N block.

The post command of a tile is queued when the feed accepts the tile command.
It carries ``out_base`` and ``bias_base`` and ``scale_base`` as placed above, with the job's output options.
``lane_load`` is set when bias or scale is enabled and the tile's N tile differs from that of the previous tile, which is every tile unless the N block has a single N tile.
A post command leaves the queue only when two conditions hold for the first tile of its block and of its N block:

* the OUT half of the block is free, that is the store of the block before the previous one has completed;
* the bias and scale vectors of the N block have been loaded.

Output blocks and vectors
-------------------------

Once the post unit reports done for the last tile of a block, one DMA store writes the block:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``ext_addr``
     - ``c_addr`` + m0 ``c_stride`` + n0 ob
   * - ``ext_stride``
     - ``c_stride``
   * - ``rows``
     - min(Mb x 32, M - m0)
   * - ``row_bytes``
     - min(Nb x 32, N - n0) x ob
   * - ``spad_addr``, ``spad_stride``
     - OUT half of the block, ``out_row_lines``

m0 and n0 are the first row and column of the block.
The OUT half is reused only after its store is done.
The bias and scale vectors of an N block are loaded, one row of min(Nb x 32, N - n0) words each, once the last post command of the previous N block is done, and only when enabled.

The DMA command register takes stores first, then vectors, then strips.
Tags carry the stream in bits [7:6]:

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

DMA errors
----------

A done with the error bit stops the job from issuing anything new.
A DMA command or tile command already presented keeps its valid until it is taken.
Post commands of tiles already accepted by the feed are still sent.
One whose output half or vectors are not ready waits until no DMA command is outstanding, because the store or load it waited for will not be issued.
When every outstanding DMA command, tile and post command has finished, ``done`` reports ST_DMA_ERROR.
Output blocks that were not stored are dropped.

Not in this release
-------------------

K chunks with partial-sum spills, the half and quarter shapes, and preemption at tile boundaries are not built.
The loop counters, the shape constants (tile rows and columns as shifts) and the resume record are kept for them.

Verification
------------

``make test-seq`` runs ``dv/seq/tb_mar_seq.sv`` in Verilator with assertions on and random initial state.
The testbench contains behavioral models of the DMA (byte memory, scratchpad array, random and out-of-order latency, error injection), the feed (reads the named operand lines at tile acceptance and again at done, and requires them to be equal), the array drain with two accumulator credits, the post unit (bias, scale, ReLU, clamp and saturation from its lane registers) and quadrant power.
An independent checker computes C from the source matrices in memory and compares every element and that every C byte is written exactly once.
It also reports a load that overwrites a strip of a tile still in the feed, a post write into a block being stored, any buffer outside the window, and any command issued after an error.

Jobs cover M, N and K in {1, 31, 32, 33, 100, 256}, Mb and Nb from 1 to 8, both transposes, odd strides and unaligned addresses, INT8 and INT32 outputs, and bias and scale.
A job is also started and interrupted by reset, and the next job is presented in the first cycle after reset.

The benchmark job is 256x256x1024 INT8 with A stored MxK, B stored NxK, Mb = 1 and Nb = 8, against 200 cycles of read and write latency at 32 bytes per cycle each way, a feed of one k-step per cycle, 64 cycles from the last k-step to the first output row, and one output row per cycle.
Its budget is the 72,817-cycle target less 500 cycles for the descriptor fetch and completion record, which ``mar_seq`` does not see.

.. list-table::
   :header-rows: 1

   * - Run (seed 11)
     - Result
   * - Jobs
     - 33 passed, with one DMA error job and one reset
   * - Benchmark cycles, job accepted to done
     - 68,698 (budget 72,317)
   * - Array busy in the benchmark
     - 65,536 k-steps, 95.3%
   * - Synthesis of ``mar_seq`` alone, ASAP7 slow corner, before placement
     - 17,868 cells, worst setup slack +830 ps at 1,876 ps

The worst path in synthesis runs through ``mar_gemm_layout`` into the setup registers.
Layout of the unit was not run.
