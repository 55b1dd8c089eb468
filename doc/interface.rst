Marinette-MXU interface specification
=====================================

Marinette-MXU is a matrix engine with one clock and one asynchronous active-low reset.
Software places descriptors in a ring in memory for each context, writes the context's doorbell over AXI4-Lite, and the engine fetches, schedules and runs the descriptors and writes a completion record for each one.
This document describes everything that can be seen at the ports and in memory.
It is the basis of the reference model and the top-level tests.

The shipped configuration has a 32x32 array, 32 contexts, 32 semaphores and a 512 KiB scratchpad.
A small configuration (4x4 array, 4 contexts, 4 semaphores) exists for proofs and reduced-size layout.
Where a figure depends on the configuration, this document gives the shipped one and names the parameter.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Engine clock, 533 MHz target.
   * - ``rst_n``
     - in
     - Asynchronous reset, active low. Deassertion is synchronized inside with two flops.
   * - ``s_axil_req`` / ``s_axil_rsp``
     - in / out
     - AXI4-Lite slave, 12-bit address, 32-bit data (``mar_axil_req_t``, ``mar_axil_rsp_t``).
   * - ``m_axi_req`` / ``m_axi_rsp``
     - out / in
     - AXI4 master, 40-bit address, 256-bit data, 4-bit ID (``mar_axi_req_t``, ``mar_axi_rsp_t``).
   * - ``irq[NUM_CTX/8-1:0]``
     - out
     - Level interrupt per group of eight contexts. Line g is the OR of the pending and enabled bits of contexts 8g to 8g+7.
   * - ``irq_err``
     - out
     - Level error interrupt, the OR of the pending and enabled error causes.
   * - ``qreq_n``
     - in
     - AMBA Q-channel request, asynchronous, synchronized inside.
   * - ``qaccept_n``, ``qdeny``, ``qactive``
     - out
     - Q-channel device side.
   * - ``pwr_req[3:0]``
     - out
     - Power switch request per array quadrant.
   * - ``pwr_ack[3:0]``
     - in
     - Power switch acknowledge per quadrant, asynchronous, synchronized inside.
   * - ``trace``
     - out
     - Observation port (``mar_trace_t``) for scheduling traces and measurement. It has no effect on the engine.

The port types are defined in ``rtl/mar_pkg.sv`` and are passed to ``mar_top`` as type parameters.

Trace port
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``decision_valid``
     - The scheduler has finished a decision this cycle. It pulses after every change of the ready set and of the discipline.
   * - ``decision_none``
     - With ``decision_valid``, no context is ready.
   * - ``decision_ctx``
     - With ``decision_valid``, the best ready context under the discipline in force.
   * - ``dispatch_valid``, ``dispatch_ctx``
     - A descriptor of the context starts on the array.
   * - ``kstep``
     - A k-step of a tile enters the array this cycle.
   * - ``tile_start``, ``tile_end``
     - The first, and the last, k-step of a tile enters the array this cycle. Both are set together for a tile of one k-step.

AXI4-Lite slave
---------------

The slave takes one transaction at a time.
A write needs both its AW and W handshakes, which may come in either order or together, and gets one B response.
A read gets one R response.
While a transaction is open, no other handshake is taken, so a read and a write that arrive together are served one after the other with the read first.
Only full 32-bit writes are defined; byte strobes other than ``4'hf`` are ignored and the whole word is written.
An address that is not in the register map gets ``SLVERR``, and a write to it has no effect.
A write to a read-only register gets ``OKAY`` and has no effect.

While ``rst_n`` is low, ``awready``, ``wready``, ``arready``, ``bvalid`` and ``rvalid`` are low, and they stay low until the third rising edge of ``clk`` after ``rst_n`` rises.
The first handshake can be taken at the fourth rising edge.
A transaction in progress when reset is asserted is lost, and no response is given for it.

AXI4 master
-----------

The master issues INCR bursts of 32-byte beats (``size`` 5) that never cross a 4 KiB boundary.
Reads use IDs 0 to 15, one per read tracker, so responses may return in any order and interleave between IDs.
A load whose destination line takes source bytes from both sides of a 4 KiB boundary reads that line as two one-beat bursts on the same ID, one on each side.
So two reads with one ID can be outstanding, and the memory must return them in order, as AXI requires for one ID.
At most 16 read bursts are outstanding in all, and loads of a running job hold at most 14 of them.
Up to 8 write bursts are outstanding. Write data follows the order of the AW handshakes.
``cache`` is ``4'b0011`` and ``prot`` is ``3'b000``.
A response of ``SLVERR`` or ``DECERR`` fails the descriptor that issued it (see `Errors`_).
A transfer is one DMA operation of a descriptor: the load of one operand strip or of a bias or scale vector, or the store of one output block (Mb x Nb tiles).
The failing transfer starts no new burst after the response, but every write burst whose address has been issued is completed with its full number of W beats, as AXI requires.
After a failing write response has been taken, at most two W beats of the failing transfer still carry their strobes, and they are the first of its beats sent after the response.
Every later W beat of the transfer has all strobes zero.
The two beats are those already queued for output when the response arrived, and they are sent unchanged because a W beat must not change while WVALID is high.
Memory written by these two beats is part of the output that DMA_ERROR allows to be partly written.
An abort of a job (see `Budget and abort`_) cancels only the loads and stores that have not issued a burst.
A transfer that has issued a burst completes with all of its bursts and full strobes, so memory output of an aborted job can still be written after the ABORT write, until the descriptor is retired.
The engine never issues a transaction while in reset, and ``awvalid``, ``wvalid`` and ``arvalid`` are low during reset.

Register map
------------

All registers are 32 bits. Reset values are zero unless given.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x000
     - ID
     - RO
     - ``0x4d415231``.
   * - 0x004
     - CONFIG
     - RO
     - [7:0] array dimension, [15:8] contexts, [23:16] semaphores.
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE. While clear, the scheduler dispatches nothing. Fetches and records in progress still complete.
   * - 0x00c
     - DISCIPLINE
     - RW
     - [1:0] 0 fixed priority, 1 rate monotonic, 2 earliest deadline first. Value 3 acts as 0 and reads back as 0.
   * - 0x010
     - PRESCALER
     - RW
     - [15:0] The time base advances by one every PRESCALER+1 cycles. A new value takes effect at the next advance. A TIME_LO write restarts the count, so the next advance comes PRESCALER + 1 cycles after it.
   * - 0x014
     - TIME_LO
     - RW
     - Time base bits [31:0]. A read latches bits [47:32] for the next TIME_HI read. A write sets the whole time base to {TIME_HI staged value, written value}.
   * - 0x018
     - TIME_HI
     - RW
     - [15:0] A read returns the bits latched by the last TIME_LO read. A write stages bits [47:32] for the next TIME_LO write.
   * - 0x01c
     - STATUS
     - RO
     - [0] busy (a descriptor is running, being fetched, or its record is being written).
   * - 0x020
     - IRQ_STATUS
     - W1C
     - One pending bit per context.
   * - 0x024
     - IRQ_ENABLE
     - RW
     - One enable bit per context.
   * - 0x028
     - ERR_STATUS
     - W1C
     - [0] budget overrun, [1] deadline passed while running, [2] DMA error, [3] decode error, [4] power switch failure (see `Switch failure`_).
   * - 0x02c
     - ERR_ENABLE
     - RW
     - One enable bit per error cause.
   * - 0x030
     - LEAD_TIME
     - RW
     - Standby lead time in time-base ticks (see `Preemption`_).
   * - 0x034
     - VERSION
     - RO
     - [15:8] major, [7:0] minor. ``0x00000100`` (1.0).
   * - 0x038
     - FEATURES
     - RO
     - One bit per function present (see `Feature bits`_).
   * - 0x03c
     - SPAD_CONFIG
     - RO
     - [15:0] scratchpad size in KiB, [23:16] number of banks.
   * - 0x040, 0x044
     - PERF_BUSY_LO, HI
     - RO
     - Cycles with STATUS.busy set.
   * - 0x048, 0x04c
     - PERF_MAC_LO, HI
     - RO
     - Cycles in which a k-step entered the array.
   * - 0x050, 0x054
     - PERF_STALL_OPERAND_LO, HI
     - RO
     - Cycles in which a tile is in the array feed and no k-step enters the array.
   * - 0x058, 0x05c
     - PERF_STALL_DRAIN_LO, HI
     - RO
     - Cycles in which the array offers a drained row that post-processing does not take.
   * - 0x060, 0x064
     - PERF_STALL_DMA_LO, HI
     - RO
     - Cycles in which a descriptor is in the sequencer, no tile is in the array feed, a DMA transfer is open and no quadrant power-up is awaited.
   * - 0x068, 0x06c
     - PERF_STALL_POWER_LO, HI
     - RO
     - Cycles in which a descriptor is in the sequencer and a quadrant it needs is not yet powered.
   * - 0x070
     - IRQ_MASKED
     - RO
     - IRQ_STATUS AND IRQ_ENABLE, one bit per context.
   * - 0x074
     - IRQ_LINES
     - RO
     - [NUM_CTX/8-1:0] the levels of ``irq``, [16] the level of ``irq_err``.
   * - 0x078
     - ERR_MASKED
     - RO
     - ERR_STATUS AND ERR_ENABLE.
   * - 0x080
     - ERR_CAPTURE
     - RW
     - First failing descriptor: [31] valid, [28:24] context, [23:16] status code, [15:0] descriptor index. A write with bit 31 set clears this register, ERR_ADDR_LO and ERR_ADDR_HI. Other writes have no effect.
   * - 0x084
     - ERR_ADDR_LO
     - RO
     - Bits [31:0] of the address of the first SLVERR or DECERR response: for a read, the address of the beat that carried it, and for a write, the address of the burst (both 32-byte aligned).
   * - 0x088
     - ERR_ADDR_HI
     - RO
     - [31] valid, [20:16] context of the transfer, [7:0] address bits [39:32].
   * - 0x08c
     - PWR_TIMEOUT
     - RW
     - [15:0] LIMIT, the power switch acknowledge timeout in units of 16 cycles (see `Switch failure`_). Reset value ``0x00000400`` (16,384 cycles). Values 1 to 65535 are used as written, and 0 acts as 1.
   * - 0x090
     - PWR_FAILED
     - W1C
     - [3:0] One bit per failed quadrant. Writing 1 to a set bit returns that quadrant to service, and writing 1 to a clear bit has no effect.
   * - 0x100 + 4s
     - SEM[s]
     - RW
     - Semaphore counter s, for s below NUM_SEM.
   * - 0x200 + 4c
     - RUN_CYCLES[c]
     - RO
     - Cycles in which context c was the running context, for c below NUM_CTX. Wraps at 2^32.

Context registers
~~~~~~~~~~~~~~~~~

Context c has a 64-byte block at 0x800 + 64c.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Description
   * - 0x00
     - RING_BASE_LO
     - RW
     - Ring base bits [31:0]. Bits [6:0] are ignored, so the ring is 128-byte aligned.
   * - 0x04
     - RING_BASE_HI
     - RW
     - [7:0] ring base bits [39:32].
   * - 0x08
     - RING_SIZE
     - RW
     - [3:0] log2 of the number of slots, 0 to 15.
   * - 0x0c
     - DOORBELL
     - RW
     - [15:0] producer index. A write is a doorbell. A read returns the last value written.
   * - 0x10
     - CONSUMER
     - RO
     - [15:0] consumer index.
   * - 0x14
     - PRIORITY
     - RW
     - [7:0] priority, lower is more urgent.
   * - 0x18
     - PERIOD
     - RW
     - Release period in time-base ticks of a periodic context, and the rate-monotonic key.
   * - 0x1c
     - DEADLINE
     - RW
     - Relative deadline in ticks. A value of 0 places the deadline at the job's start.
   * - 0x20
     - BUDGET
     - RW
     - Cycle budget per job; 0 means no budget.
   * - 0x24
     - WINDOW
     - RW
     - [12:0] first line of the scratchpad window, [29:16] number of lines. The window applies to both halves of the scratchpad.
   * - 0x28
     - CONTROL
     - RW
     - [0] ENABLE, [1] PERIODIC, [2] OVERRUN_ABORT.
   * - 0x2c
     - STATUS
     - RO
     - [0] running, [1] ready, [6:4] state (see `Context state`_), [15:8] status code of the last completion record (DMA_ERROR when its write failed), [31:16] current descriptor index, which equals CONSUMER.
   * - 0x30
     - RESUME
     - RO
     - [31] valid, [15:0] descriptor index of the saved resume point. Valid stays set while the descriptor runs again, and is cleared when its record is written, also when it is retired as SW_ABORT or BUDGET_ABORT.
   * - 0x34
     - ABORT
     - WO
     - A write with bit 0 set aborts the context's current job (see `Budget and abort`_). Reads return 0.
   * - 0x38
     - RESUME_TILE
     - RO
     - [15:0] number of output tiles of the suspended descriptor that had started before the preemption, counting every K chunk of every tile, modulo 2^16.
   * - 0x3c
     - JOBS
     - RO
     - Number of completed jobs, counted when the record of an END_OF_JOB descriptor has received its write response, whatever its status. Wraps at 2^32.

Context state
~~~~~~~~~~~~~

STATUS[6:4] gives the first state of this list that applies.

.. list-table::
   :header-rows: 1

   * - Value
     - State
     - Condition
   * - 3
     - RUNNING
     - A descriptor of the context is running.
   * - 5
     - BLOCKED
     - The descriptor at the consumer index is a SEM_WAIT whose target is not reached.
   * - 4
     - SUSPENDED
     - RESUME is valid.
   * - 2
     - READY
     - The context is ready (see `Scheduling`_).
   * - 1
     - WAITING
     - Descriptors are pending and the context is not ready, for example because it is disabled or its job's release time has not come.
   * - 0
     - IDLE
     - No descriptor is pending.

Feature bits
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Function
   * - 0
     - INT8 x INT8 GEMM.
   * - 1
     - INT4 operand modes.
   * - 2
     - FP8 operand modes (E4M3, E5M2) with FP32 accumulation.
   * - 3
     - Half and quarter shapes.
   * - 4
     - K chunks with partial sums.
   * - 5
     - FP32 and FP8 outputs.
   * - 6
     - Preemption at tile boundaries.
   * - 7
     - Periodic release and standby prefetch.
   * - 8
     - Overrun abort (BUDGET_ABORT).
   * - 9
     - Software abort (SW_ABORT).

A GEMM that needs an operand mode, shape, K chunk or output format whose bit is clear is retired with DECODE_ERROR.

Interrupts
~~~~~~~~~~

A context's IRQ_STATUS bit is set by a completion with the IRQ flag and stays set until software writes 1 to it.
``irq[g]`` is high while any of contexts 8g to 8g+7 has both its IRQ_STATUS and IRQ_ENABLE bits set, and ``irq_err`` while any cause has both its ERR_STATUS and ERR_ENABLE bits set.
The lines are levels, registered, and follow a change of the status or enable bits one cycle later.
IRQ_MASKED and ERR_MASKED read the same AND of status and enable, and IRQ_LINES reads the lines themselves.
A masked pending bit stays in IRQ_STATUS and raises its line as soon as it is enabled.

Counters
~~~~~~~~

The 64-bit counters are read as LO then HI. A read of LO returns bits [31:0] and latches bits [63:32], and a read of HI returns the latched bits, so the two halves are consistent even when a carry passes between the reads.
TIME_LO and TIME_HI work the same way for the 48-bit time base.
Each counter counts the condition of the cycle before, so a counter read during activity may lag by one cycle.
All counters, RUN_CYCLES and JOBS are cleared by reset and cannot be written.

The C header ``sw/mar_regs.h`` gives the same map.

Rings and doorbells
-------------------

Each context owns a ring of 2^RING_SIZE slots of 128 bytes at RING_BASE.
Descriptors are numbered by a free-running 16-bit index.
Descriptor i lives in slot i mod 2^RING_SIZE, at RING_BASE + 128 (i mod 2^RING_SIZE).
The producer index P is written by software through DOORBELL, and the consumer index C is kept by the engine.
Descriptors C to P-1 (modulo 2^16) are pending.
Software must keep P - C at or below 2^RING_SIZE and must not change a pending descriptor.
The ring base, ring size and window of a context must not be changed while it has pending descriptors.

A context with ENABLE set and pending descriptors is ready, unless it is running.
Within a context, descriptors are executed and completed strictly in ring order.
A NOP, SEM_SIGNAL or SEM_WAIT is executed by the engine without the array and is never dispatched.
It waits for the earlier descriptors of its own context, its FENCE and the release of its job, and for nothing that another context's GEMM does.
A NOP or SEM_SIGNAL behind a GEMM therefore retires once that GEMM has retired, while the next job of another context may already run.

Completion
~~~~~~~~~~

Every descriptor gets exactly one completion record, an 8-byte write into the last 8 bytes of its own slot (offset 120).
The events for descriptor i happen in this order:

1. Every data write of the descriptor has received its write response.
2. The record is written.
3. When the record's write response arrives, CONSUMER becomes i+1.
4. If the descriptor has the IRQ flag, the context's IRQ_STATUS bit is set, in the same cycle as the consumer index update or later.

A record is never written before the records of earlier descriptors of its context have received their write responses.
Records of different contexts are not ordered.

Record format
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - [7:0]
     - Status code.
   * - [8]
     - DEADLINE_MISS: the descriptor completed after its context's absolute deadline.
   * - [15:9]
     - Zero.
   * - [31:16]
     - Descriptor index i.
   * - [63:32]
     - Bits [31:0] of the time base when the record was issued.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - Executed.
   * - 1
     - DECODE_ERROR
     - A field is out of range or unsupported (see `Descriptor checks`_). No data was read or written.
   * - 2
     - DMA_ERROR
     - A read or write of the descriptor got SLVERR or DECERR. Output memory may be partly written.
   * - 3
     - BUDGET_ABORT
     - The job passed its budget with OVERRUN_ABORT set.
   * - 4
     - SW_ABORT
     - Software aborted the job through ABORT, or the GEMM needs a failed quadrant (see `Switch failure`_).
   * - 5
     - SKIPPED
     - An earlier descriptor of the same job failed, so this one was not executed.

Descriptors
-----------

A descriptor is 128 bytes, read as 32 little-endian 32-bit words.
Words 21 to 29 are reserved and should be zero. Words 30 and 31 hold the completion record.

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - [7:0]
     - Type: 0 NOP, 1 GEMM, 2 SEM_SIGNAL, 3 SEM_WAIT.
   * - 0
     - [15:8]
     - Flags: [8] END_OF_JOB, [9] IRQ, [10] FENCE. With FENCE the descriptor waits until every earlier descriptor of its context has the write response of its record.
   * - 0
     - [17:16]
     - A format: 0 INT8, 1 INT4, 2 E4M3, 3 E5M2.
   * - 0
     - [21:20]
     - B format, same encoding.
   * - 0
     - [26:24]
     - Output format: 0 INT8, 1 INT32, 2 FP32, 3 E4M3, 4 E5M2.
   * - 0
     - [29:28]
     - Shape: 0 full (32x32), 1 half (16x32), 2 quarter (16x16).
   * - 0
     - [30]
     - TRANS_A: 0 means A is stored M x K (row m at A + m ASTRIDE), 1 means K x M (row k at A + k ASTRIDE).
   * - 0
     - [31]
     - TRANS_B: 0 means B is stored K x N (row k at B + k BSTRIDE), 1 means N x K (row n at B + n BSTRIDE).
   * - 1
     - [15:0], [31:16]
     - M, N.
   * - 2
     - [15:0], [31:16]
     - K, Kc (K chunk in elements, 0 means K).
   * - 3
     - [7:0], [15:8]
     - Mb, Nb: block size in output tiles.
   * - 3
     - [16], [17], [18], [19]
     - RELU, BIAS_EN, SCALE_EN, CLAMP_EN.
   * - 4, 5
     -
     - Clamp minimum and maximum, signed 32-bit.
   * - 6, 7, 8
     -
     - A address [31:0], [39:32], A row stride in bytes.
   * - 9, 10, 11
     -
     - B address, B row stride.
   * - 12, 13, 14
     -
     - C address, C row stride.
   * - 15, 16
     -
     - Bias vector address.
   * - 17, 18
     -
     - Scale vector address.
   * - 19
     - [7:0]
     - Semaphore index (SEM_SIGNAL, SEM_WAIT).
   * - 20
     -
     - Semaphore target (SEM_WAIT).

A job is the run of descriptors of a context up to and including one with END_OF_JOB.

GEMM
~~~~

A GEMM computes C = A x B, where A is M x K, B is K x N and C is M x N, followed by post-processing.
Addresses and strides are arbitrary bytes.
C is written row by row, row m at C + m CSTRIDE, with 1 byte per element for INT8, E4M3 and E5M2 outputs and 4 bytes (little-endian) for INT32 and FP32.
Bytes of memory outside the M x N elements of C are never written.

Modes
^^^^^

The formats of A and B select the mode, and the mode allows a set of output formats.
Every other combination is retired with DECODE_ERROR.

.. list-table::
   :header-rows: 1

   * - A format
     - B format
     - Mode
     - Accumulation
     - Output formats
     - MACs per cycle (full shape)
   * - INT8
     - INT8
     - INT8 x INT8
     - INT32
     - INT8, INT32
     - 1,024
   * - INT8
     - INT4
     - INT8 x INT4
     - INT32
     - INT8, INT32
     - 1,024
   * - INT4
     - INT4
     - INT4 x INT4
     - INT32
     - INT8, INT32
     - 2,048
   * - E4M3 or E5M2
     - E4M3 or E5M2
     - FP8
     - FP32
     - FP32, E4M3, E5M2
     - 1,024

A as INT4 with B as INT8, and any pairing of an integer with an FP8 format, are not modes.

Element storage
^^^^^^^^^^^^^^^

INT8, E4M3 and E5M2 elements take one byte each.
INT4 elements are signed two's complement (-8 to 7) and are packed two per byte along each stored row, element 2j in bits [3:0] and element 2j+1 in bits [7:4] of byte j of the row.
Every stored row starts on a byte boundary, so a row of L INT4 elements takes ceil(L / 2) bytes.
When L is odd, the high nibble of the last byte is a pad nibble that is ignored, and no byte beyond the ceil(L / 2) bytes of the row is read.
For A stored M x K and B stored N x K, L is K; for A stored K x M it is M; for B stored K x N it is N.
Strides are in bytes in every format.

E4M3 has 4 exponent bits with bias 7 and 3 fraction bits. Exponent and fraction all ones (0x7f, 0xff) is NaN, and there is no infinity.
E5M2 has 5 exponent bits with bias 15 and 2 fraction bits. Exponent all ones with fraction zero is infinity, and with a nonzero fraction NaN.
In both formats exponent zero encodes a subnormal, with value fraction x 2^(1 - bias - fraction bits), and subnormal inputs are exact.

Integer modes
^^^^^^^^^^^^^

With products and sums taken modulo 2^32 as signed 32-bit values:

* acc(m, n) = sum over k of A(m, k) B(k, n), wrapping modulo 2^32.
* x1 = acc + bias(n) when BIAS_EN, wrapping modulo 2^32, else acc.
  bias(n) is a signed 32-bit little-endian word at BIAS + 4n.
* x2 = round_shift(x1 mult(n), shift(n)) when SCALE_EN, else x1.
  The scale vector holds a 32-bit word per column at SCALE + 4n, with the signed multiplier mult(n) in bits [15:0] and shift(n) in bits [20:16].
  The product is exact, and round_shift(p, s) is p for s = 0 and floor((p + 2^(s-1)) / 2^s) otherwise, so ties round toward positive infinity.
* x3 = max(x2, 0) when RELU, else x2.
* x4 = min(max(x3, CLAMP_MIN), CLAMP_MAX) when CLAMP_EN, else x3.
* The output is x4 saturated to the output format, [-128, 127] for INT8 and [-2^31, 2^31-1] for INT32.

Because integer sums wrap, the order of accumulation does not affect the result.

FP8 mode
^^^^^^^^

Every product p(k) = A(m, k) B(k, n) is formed exactly and represented in FP32.
A NaN operand, or zero times infinity, gives NaN. Infinity times a nonzero value gives an infinity with the product's sign.
Sums are IEEE 754 binary32 additions with round to nearest even, with subnormal results kept, overflow to infinity, and infinity plus an infinity of the other sign giving NaN.
Every NaN that the engine produces is the canonical quiet NaN 0x7fc00000, whatever the NaN inputs.
The sign of an exact zero sum follows IEEE 754 for round to nearest (x + (-x) is +0, and -0 + -0 is -0).

The result depends on the order of the additions, which is fixed as follows.
The K range is cut into chunks of Kc_eff elements, the last possibly shorter, where Kc_eff is K when Kc is 0 or at least K, and Kc otherwise.
For the chunk that starts at k0 and holds k0 to k1 - 1:

1. e = +0, then e = e + p(k) for k = k0, k0 + 2, k0 + 4, and so on below k1.
2. o = +0, then o = o + p(k) for k = k0 + 1, k0 + 3, and so on below k1.
3. The chunk sum is s = e + o.

A product is zero when one operand is zero (of either sign) and the other is finite.
A zero product is skipped and leaves the running sum unchanged, so a running sum is never -0.

The accumulated value is the first chunk's sum, to which each later chunk's sum is added in turn (acc = acc + s).
Post-processing then follows in this order, each step in binary32 with round to nearest even:

* x1 = acc + bias(n) when BIAS_EN, else acc. bias(n) is a binary32 value at BIAS + 4n.
* x2 = x1 scale(n) when SCALE_EN, else x1. scale(n) is a binary32 value at SCALE + 4n.
* x3 = +0 when RELU and x2 is negative or -0, else x2. A NaN passes unchanged.
* x4 = min(max(x3, CLAMP_MIN), CLAMP_MAX) when CLAMP_EN, where the bounds are read as binary32. The comparison orders -0 below +0. A NaN value passes unchanged, a NaN bound is not applied, and the bounds are applied in that order, so a minimum above the maximum gives the maximum.
* FP32 output writes x4, with NaN as 0x7fc00000.
* E4M3 and E5M2 outputs round x4 to nearest even in the output format, subnormals included.
  A value whose magnitude rounds above the largest finite value, and an infinity, saturate to the largest finite value with the value's sign (448 for E4M3, 57,344 for E5M2).
  A NaN is written as 0x7f in E4M3 and as 0x7e in E5M2.

Shape
^^^^^

The shape sets the output tile: 32 x 32 for full, 16 x 32 (16 rows of M, 32 columns of N) for half and 16 x 16 for quarter.
With array dimension D (CONFIG[7:0]) the full, half and quarter tiles are D x D, D/2 x D and D/2 x D/2.
Full uses all four array quadrants, half uses Q0 and Q1, and quarter uses Q0. Quadrants that no running job uses are clock-gated at once and powered down as described in `Quadrant power switches`_.
The shape changes only the schedule, the scratchpad use and the power, never the result.

Descriptor checks
~~~~~~~~~~~~~~~~~

A descriptor is retired with DECODE_ERROR, and nothing else is done for it, when any of these holds:

* the type is above 3;
* a GEMM has M, N or K equal to 0, or Mb or Nb equal to 0;
* a GEMM's A and B formats are not a mode (see `Modes`_), or its output format is not one that the mode allows;
* a GEMM's shape field is 3;
* a GEMM has 0 < Kc < K with Kc odd and an INT4 operand stored K-contiguous (A with TRANS_A clear, or B with TRANS_B set), because such a chunk would start in the middle of a byte;
* the GEMM's buffers do not fit in the context's window (see `Scratchpad window`_), or the window does not lie within a half of the scratchpad, that is, its first line plus its number of lines is above SPAD_CONFIG[15:0] x 16 (8192 in the shipped configuration);
* a SEM_SIGNAL or SEM_WAIT names a semaphore at or above NUM_SEM.

Scratchpad window
~~~~~~~~~~~~~~~~~

Each GEMM keeps its operand panels and staged outputs in its context's window of the scratchpad.
Software chooses Mb and Nb so that the buffers fit, and the engine checks this before any transfer.
With TM = TN = 32 for the full shape, Kl = ceil(Kc_eff / 32) where Kc_eff is K when Kc is 0 or at least K, and ob the output bytes per element:

* the window must hold 2 Mb SA Kl + 2 Mb TM ceil(Nb TN ob / 32) + 2 ceil(Nb TN 4 / 32) lines (A double buffer, output double buffer, bias and scale), and
* Nb SB Kl lines (the B panel).

TM and TN are 16 and 32 for half, and 16 and 16 for quarter. Kl is the same in every format.
TM and TN follow the tile of the shape, and the 32 in SA, SB and Kl is the line size in bytes in every configuration.
SA is TM when TRANS_A is 0 and 32 when TRANS_A is 1, and SB is TN when TRANS_B is 1 and 32 when TRANS_B is 0, because an operand stored one row per k takes a line per k whatever the tile width.
When 0 < Kc < K, the first amount also includes Mb TM ceil(Nb TN 4 / 32) lines for the partial sums of a block.

Windows of contexts that are enabled, have pending descriptors or hold a valid resume point must not overlap (see `Scheduling`_).

NOP
~~~

A NOP does nothing and completes with OK in order.

Semaphores
~~~~~~~~~~

There are NUM_SEM semaphores, each a 32-bit counter that software can read and write at SEM[s].
A SEM_SIGNAL waits until every earlier descriptor of its context has its record written, then adds one to its counter and completes with OK.
A SEM_WAIT completes with OK once its counter has reached the target, that is when (counter - target) mod 2^32 is below 2^31.
Until then its context is blocked and not ready, and later descriptors of the context wait behind it.
A software write of SEM[s] reaches the blocked state, and with it the ready set and STATUS, one cycle after the counter, so a decision or a STATUS read in the cycle after the write can still follow the old value. A SEM_SIGNAL reaches them in the same cycle as its counter.
A SEM_SIGNAL that is retired as SKIPPED or SW_ABORT still adds one to its counter, in order, so a waiter on another context is never left blocked by a failed or aborted job.
The failure is visible in the producer's records.

Errors
------

When a descriptor fails with DECODE_ERROR or DMA_ERROR, the remaining descriptors of its job (up to and including the next END_OF_JOB) are retired as SKIPPED without execution, each with its own record. This includes descriptors that become pending after the failure.
The context's next job then runs normally.
A DMA error also sets ERR_STATUS[2], and a decode error ERR_STATUS[3].

A descriptor whose fetch gets SLVERR or DECERR is retired as DMA_ERROR.
Its flags cannot be read, so it is taken to have END_OF_JOB and IRQ set.
It ends its job and sets the context's IRQ_STATUS bit when its record is written, and the descriptor after it starts a new job.
A record write that gets SLVERR or DECERR is not repeated.
The descriptor is retired all the same, CONSUMER advances, ERR_STATUS[2] is set, and STATUS[15:8] reads DMA_ERROR whatever status the record carried, so ERR_CAPTURE also takes the descriptor as DMA_ERROR.
The other descriptors of its job are not affected.
A descriptor that fails with DMA_ERROR may have written part of its output, including up to two W beats that follow the failing write response (see `AXI4 master`_).

The first descriptor retired with DECODE_ERROR, DMA_ERROR or BUDGET_ABORT is captured in ERR_CAPTURE, and the first SLVERR or DECERR response in ERR_ADDR_LO and ERR_ADDR_HI.
Both captures hold until software clears them, and later failures do not overwrite them.
A failure in the cycle of the clearing write is captured.

Scheduling
----------

The scheduler keeps a ready set of contexts.
An aperiodic context is ready when it is enabled, has a pending descriptor that has not yet issued and is not running.
A NOP, SEM_SIGNAL, reached SEM_WAIT or a descriptor to be SKIPPED at the head keeps its context ready until it issues.
A periodic context (CONTROL.PERIODIC) is ready under the same conditions once the release time of its pending job has come, that is at the first time base value that is not before the release time.
Under the discipline in force, the best ready context is the one with the lowest key, and among equal keys the lowest context number.
The key is PRIORITY under fixed priority, PERIOD under rate monotonic, and the absolute deadline under earliest deadline first.
A write of DISCIPLINE takes effect at the next decision.

Times compare wrap-safe over 48 bits: a is before b when (a - b) mod 2^48 is at or above 2^47.
The comparison is correct while the time base, the release times and the deadlines of all pending jobs lie in one interval shorter than 2^47 ticks.
Software must keep it so when it writes TIME_LO. A job's deadline stops being live when the job ends.

Releases and deadlines
~~~~~~~~~~~~~~~~~~~~~~

The absolute deadline of an aperiodic context's job is the time base value when the job became the context's head job, plus DEADLINE.
A job becomes the head job when its first descriptor becomes pending while the context has no pending descriptor, or, when it is queued behind another job, when the END_OF_JOB descriptor of that job is issued (a GEMM issues when it has finished, with its stores and other transfers complete, and any other descriptor when it executes, both before the descriptor's record write).
If the context runs out of pending descriptors in the middle of a job, the next descriptor to become pending starts the deadline again.

The first job of a periodic context is released at the time base value when its first descriptor became pending.
Each later job n + 1 is released at r(n + 1) = r(n) + PERIOD, counted from the release of job n and not from its completion.
A job whose descriptors become pending after its release time, but less than PERIOD after it, is ready as soon as they are pending, and its release time does not move.
A job whose first descriptor becomes pending PERIOD or more after its release time restarts the release.
It is released at the time base value when it became pending, as a first job is, and later releases are counted from there.
The absolute deadline of a periodic job is its release time plus DEADLINE.

A deadline is held until the record of the job's END_OF_JOB descriptor has been written.
A record written after the held deadline has DEADLINE_MISS set.
A running job that passes its deadline sets ERR_STATUS[1] and goes on running.

Decisions
~~~~~~~~~

A doorbell that makes a context ready, and a release, give a decision on the trace port within 4 cycles, however many doorbells and releases arrive together.
For a doorbell the cycles count from the W handshake of the doorbell write, and for a release from the first cycle in which the time base is not before the release time.
When the array is idle and CTRL.ENABLE is set, the best ready context is dispatched once its next descriptor has been fetched and decoded.
After each descriptor the best ready context is dispatched, which may be the same context.
A context whose GEMM will start no further tile, because it has started its last tile or was preempted or aborted, stays ready while that GEMM finishes its drain, post-processing, stores and record, and takes part in every decision.
When it is the best ready context, nothing is dispatched until that GEMM has finished, so a worse context never goes ahead of it, and the context is then dispatched within 4 cycles, provided its next descriptor has been fetched and decoded by then.
A GEMM that stops without a preemption request, because it has started its last tile or was aborted, and that is the last pending descriptor of its context leaves nothing to wait for, so its context is not ready while the GEMM finishes and the next context is dispatched at once.

Preemption
~~~~~~~~~~

A context preempts the running one when its key is strictly lower than the running context's key under the discipline in force.
Equal keys never preempt, and the context-number tie-break orders dispatch only.
A preemption decided in the cycle in which the running GEMM's last tile starts counts as a stop with a preemption request, so that context stays ready while the GEMM finishes.
A preemption stops the running GEMM at an output-tile boundary: once the decision is taken, no further tile of the running GEMM starts.
A tile starts when its first k-step enters the array, and it ends when its last k-step enters the array.
The running GEMM's tiles already started are finished, and their results are kept in the context's window.
The resume point is written to RESUME and RESUME_TILE, and the preempted context stays ready.
When the context is dispatched again, the descriptor continues from the saved tile, its operands are loaded again, and its results are the same as those of an uninterrupted run.
A preemption that arrives during a GEMM's last tile finds no further tile, so the descriptor completes normally and nothing is saved.
NOP, SEM_SIGNAL and SEM_WAIT descriptors are not preempted.

The preempting GEMM's first tile starts no later than 64 cycles after the end of the running tile, whatever the formats and shapes of the two jobs, provided that by the end of that tile its descriptor has been fetched and decoded, the operands of its first tile are in the scratchpad, and its quadrants are powered.
Otherwise it starts within 64 cycles of the last of these.
A doorbell needs a descriptor fetch and operand loads at the memory latency first, so a doorbell that comes shortly before the end of the running tile cannot meet the bound from the tile end.

The standby lead time is LEAD_TIME.
A periodic context whose release falls within LEAD_TIME ticks and that would preempt the running job has its descriptor decoded and the operands of its first tile loaded into its window ahead of its release, with DMA priority above the running job's loads.
One such standby job is held at a time, the first in release order, and the next is loaded once it has been dispatched.
A standby load goes ahead of every load of the running job that has not yet issued a read burst.
When no other standby load and no descriptor fetch is reading, its first read burst is issued no later than 2 cycles after the later of the load's issue to the DMA and the handshake of the read address in progress, unless a descriptor fetch or completion record is waiting, which goes first.
Later bursts of the standby load wait only for read slots freed by bursts already issued, of which the running job holds at most 14.

The first tile of a release starts within 64 cycles of the running tile's end when its descriptor has been fetched by the release time minus LEAD_TIME and LEAD_TIME x (PRESCALER + 1) is at least the standby time T, in cycles:

T = 40 + P + R + B + (ceil(N / 16) + 1) x L

.. list-table::
   :header-rows: 1

   * - Term
     - Value
   * - 40
     - Naming of the standby, decode of its descriptor, the 21 setup cycles of the sequencer, the issue of its first load, and the write and count of its last line.
   * - L
     - Memory read latency in cycles, from the AR handshake to the first R beat of a burst.
   * - N
     - Read bursts of the standby's first-tile strips and, when enabled, bias and scale vectors. A stored row of a strip takes one burst for every 4 KiB page it touches. A tile of TM rows and TN columns over a chunk of k_len elements has TM rows of A stored M x K, k_len rows stored K x M, and likewise TN or k_len rows of B.
   * - B
     - R beats of those bursts, 32 bytes each.
   * - R
     - R beats of the running job's read bursts already issued, at most 14 bursts of at most 128 beats (1,792 beats).
   * - P
     - Power-up of a quadrant that the standby uses and the running job does not, from ``pwr_req`` to ``pwr_ack``, and 0 when the running job uses every quadrant of the standby.

The standby load issues its first two bursts at once on the read slots that the running job leaves free, and the others as read slots free up, so after the running job's bursts complete it keeps 16 bursts in flight.
For example, a full-shape INT8 job with K = 64 stored M x K and K x N has N = 96 and B = 128, and at L = 200 with R = 448 it needs T = 2,016 cycles.
With a shorter LEAD_TIME the first tile starts within 64 cycles of the last of its descriptor, its first-tile operands and its quadrants, as above.
The operands of a periodic job must be valid in memory by its release time minus LEAD_TIME.
A failed standby load is reported in ERR_STATUS like any DMA error, and the job, once dispatched, is retired as DMA_ERROR without starting a tile.

The running context is the one whose job may still start tiles.
Once a job will start no further tile, because it was preempted, aborted or has started its last tile, the next job is dispatched while the previous one finishes its drain, stores and records, unless the best ready context is the one whose job is finishing (see `Decisions`_).

The engine holds up to three jobs at a time: the running job, a job that finishes, and a standby job.
When no context would preempt, the standby is the best ready context, which runs next when the running job ends, and its first-tile operands are loaded ahead as for a release, but only once the running job has started its first tile and while it has no load waiting, so that a worse context never delays the running job.
A change of job to a standby that has been loaded therefore also starts the next first tile within 64 cycles of the running tile's end.
A doorbell or a release not covered by LEAD_TIME starts the first tile within 64 cycles of the last of its descriptor, its first-tile operands and its quadrants, as above.
A GEMM that fails on a read before its first tile will start no tile from its first error response, so the next job's first tile starts within 64 cycles of the last of that response, its descriptor, its first-tile operands and its quadrants.

A standby that would preempt is kept for its release and is never given up for a plain next job.
Only a chain of preemptions faster than a job's drain and stores leaves two jobs finishing at once with no place for the next job.
The next job then waits until one of the finishing jobs is done, its operands are loaded only then, and its first tile starts within 64 cycles of the last of that done, its descriptor, its first-tile operands and its quadrants.
Its first-tile load is issued no later than 24 cycles after that done (the hand-over and 21 setup cycles), so with the terms above its first tile starts no later than 88 + P + R + B + (ceil(N / 16) + 1) x L cycles after the done, where R counts the beats of every read that the DMA has accepted before it.

Within a context, descriptors keep their sequential meaning.
A GEMM's operand loads start only after the previous GEMM of the same context has received the responses of all its stores, so the next GEMM of a context is never loaded ahead, and its first tile starts within 64 cycles of the last of its descriptor, its first-tile operands and its quadrants.
From the end of the previous GEMM's last tile, the drain and post-processing of that tile, the store of its last output block and the write latency therefore come first, then the dispatch, the 21 setup cycles and the first-tile load at the read latency.
For 64 x 64 x 64 jobs with read and write latencies of 4 cycles this is 318 to 720 cycles, most of it the store of a 4 to 16 KiB output block.
Across contexts, only semaphores order descriptors.

A context that is enabled, has pending descriptors or holds a valid resume point must have a window that overlaps no other such context's window, whatever the priorities and discipline, because a suspended job keeps partial sums and staged outputs in its window.

Budget and abort
~~~~~~~~~~~~~~~~

A job's budget counts the cycles from the start of its first tile until the first tile of the next job starts, or until the job finishes if no other job starts first, so a job is charged for its own last tile.
The count is kept across preemptions and starts again at the first tile after each dispatch of the job.
A suspended job that an ABORT or an overrun retires finishes when it is retired, so its count stops there and the next job of its context is charged from that job's own first tile.
The deadline-passed check of ERR_STATUS[1] likewise applies from the job's first tile start.
When it passes BUDGET (0 means no budget), ERR_STATUS[0] is set.
If CONTROL.OVERRUN_ABORT is set, the descriptor at the consumer index, running or suspended, also starts no further tile, and once its started tiles and outstanding transfers have finished it is retired as BUDGET_ABORT, with the rest of its job retired as SKIPPED.
A suspended descriptor is retired in this way without being dispatched again.
OVERRUN_ABORT is taken as it is when the budget passes.

A write of 1 to bit 0 of a context's ABORT register aborts the context's current job.
The descriptor at the consumer index, running, suspended or waiting, starts no further tile or transfer, and once its outstanding AXI transactions have completed it is retired as SW_ABORT, with the rest of its job retired as SKIPPED.
A context with no pending descriptor ignores the write. Other contexts are not affected.
An ABORT also applies to a job that has already failed: its next descriptor that has not issued is retired as SW_ABORT, and the rest of the job as SKIPPED.

An aborted GEMM may have written part of its output in memory, and every byte it wrote holds its final value, because output blocks are stored only once complete and a store that has started on AXI is finished.
An overrun stops only a GEMM. A NOP, SEM_SIGNAL or SEM_WAIT at the consumer index, and a GEMM whose last tile has started, complete normally.

Scratchpad and array are not visible at the ports.

Power
-----

Quadrant power switches
~~~~~~~~~~~~~~~~~~~~~~~

Each quadrant has a four-phase handshake with its power switch.
``pwr_req[q]`` rises only while ``pwr_ack[q]`` is low and falls only while it is high, so the switch acknowledges every edge by making ``pwr_ack[q]`` equal to ``pwr_req[q]``.
The one exception is a failed power-up (see `Switch failure`_).
A quadrant is powered up when a dispatched GEMM's shape uses it, and the GEMM's first tile waits until the acknowledge has arrived and the quadrant's reset and isolation are released.

When no running GEMM uses a quadrant and it holds no live accumulator and no operand in flight, its clock is stopped and its outputs are isolated, but ``pwr_req[q]`` stays high.
A tile is in flight in every quadrant of its shape from the cycle the operand feed accepts it until its results have drained from the array, or until a preemption or abort drops it before its first k-step.
The quadrant is then idle. Its flops keep their state and do not toggle.
An idle quadrant that is still unused starts its power-down (reset asserted, then ``pwr_req[q]`` low) at the end of the first idle cycle in which either of these holds:

* no context has a pending descriptor and no periodic release is armed;
* it is the quadrant's 4,096th idle cycle.

A GEMM whose shape uses an idle quadrant restarts its clock without the switch handshake, and the quadrant is on again two cycles later.
A quadrant is never reset between two GEMMs that find it idle, and it is reset at every power-up.
Pending work includes a descriptor of any context and a running sequencer job, so between back-to-back GEMMs of one shape the quadrants stay powered, and after the last job they power down at once.
Reset drives ``pwr_req`` low at once. After reset a quadrant requests power again only once ``pwr_ack[q]`` has been seen low, so a switch that is still acknowledging the old request is never reused before it has finished.

Switch failure
~~~~~~~~~~~~~~

A quadrant fails when its switch does not acknowledge in time.
The time allowed is 16 x LIMIT cycles, with LIMIT from PWR_TIMEOUT, and it is counted in three cases:

* after ``pwr_req[q]`` rises, until ``pwr_ack[q]`` is seen high;
* after ``pwr_req[q]`` falls, until ``pwr_ack[q]`` is seen low;
* while the quadrant is powered down and wanted by a GEMM, until ``pwr_ack[q]`` is seen low.

A switch whose acknowledge reaches the port within 16 x LIMIT - 3 cycles of the ``pwr_req[q]`` edge never causes a failure, because ``pwr_ack`` passes through a two-flop synchronizer.
A new LIMIT applies to a wait in progress, and a wait that has already lasted longer than the new time fails within 16 cycles of the write response.

A failure after a ``pwr_req[q]`` edge takes effect exactly 16 x LIMIT cycles after that edge.
At that point a failed power-up lowers ``pwr_req[q]`` while ``pwr_ack[q]`` is still low, which is the only case in which ``pwr_req[q]`` falls without an acknowledge.
After a failed power-down ``pwr_req[q]`` stays low.
A failed quadrant keeps ``pwr_req[q]`` low, is isolated, has its reset asserted and its clock stopped, and ignores ``pwr_ack[q]``.
It is never requested again until its PWR_FAILED bit is cleared.

A failure has these effects:

.. list-table::
   :header-rows: 1

   * - Where
     - Effect
   * - PWR_FAILED
     - The quadrant's bit is set at the failure, at the same clock edge at which a failed power-up lowers ``pwr_req[q]``.
   * - ERR_STATUS
     - Bit 4 is set one cycle after the failure, once per failure. A quadrant that stays failed does not set it again after software has cleared it.
   * - ``irq_err``
     - Rises two cycles after the failure when ERR_ENABLE[4] is set, and stays high until ERR_STATUS[4] is cleared or disabled.
   * - Q-channel
     - A request that is waiting for the answer is denied. ``qdeny`` rises one cycle after the failure, and AXI4-Lite handshakes are taken again from the same cycle. While any quadrant is failed, every request is denied.
   * - Completion record
     - The GEMM of the running job, if its shape uses the quadrant, starts no tile and is retired as SW_ABORT once the loads it has issued have completed. The rest of its job is retired as SKIPPED. Every later GEMM whose shape uses a failed quadrant is retired the same way when it is dispatched. ERR_CAPTURE is not changed.

A write of 1 to a PWR_FAILED bit clears it and returns the quadrant to the powered-down state, so that the next GEMM that needs it starts a new power-up.
That power-up waits for ``pwr_ack[q]`` to be seen low, and a switch whose acknowledge is still high fails again after 16 x LIMIT cycles.
PWR_FAILED and ERR_STATUS[4] are cleared separately. Reset clears both.
A switch failure never sets ERR_STATUS[0] to ERR_STATUS[3] and never aborts a GEMM whose quadrants are all working.

Q-channel
~~~~~~~~~

The engine is the device side of an AMBA Q-channel and follows its state order (run, request, stopped, exit, denied, continue).
``qreq_n`` is sampled through a two-flop synchronizer.
One cycle after the engine sees ``qreq_n`` low it decides, unless it must first power quadrants down as described below. It accepts, by driving ``qaccept_n`` low, when all of these hold, and otherwise denies by driving ``qdeny`` high:

* no context has a pending descriptor, and no periodic release is armed;
* no descriptor fetch, data transfer or record write is in progress;
* every quadrant is powered down, and none is failed;
* the AXI4-Lite slave has no open transaction (an accepted AW or AR without its B or R handshake, or a W owed).

A quadrant that is still powered does not cause a denial by itself.
When every other condition holds and no GEMM wants a quadrant, the engine leaves the request unanswered while the powered quadrants power down, and accepts once the last of them is off.
An idle quadrant starts at once, because no work is pending, and a busy one first finishes its drain, so the answer waits for the drain, the power-down steps and the switch acknowledge.
A switch that does not acknowledge makes the quadrant fail after the acknowledge timeout, and the request is then denied.
If a condition fails during the wait, the engine denies.
From the cycle the request is seen until ``qreq_n`` rises again after an accept, no new AXI4-Lite handshake is taken, and while stopped no descriptor is dispatched.
After a denial ``qdeny`` stays high until ``qreq_n`` rises, and then falls.
After an accept, ``qaccept_n`` rises one cycle after the engine sees ``qreq_n`` high, and the engine runs again.
``qactive`` is high while a context has pending descriptors, a release is armed or an AXI4-Lite transaction is open, and also, without a flop in the path, while AWVALID, WVALID or ARVALID is high, so that a register access can wake the clock.
The time base counts engine cycles, so it does not advance while the clock is stopped. Software that keeps periodic contexts across a stop reloads TIME_LO and TIME_HI after the exit.
After reset the channel is in the run state with ``qaccept_n`` high and ``qdeny`` low. The power controller must not hold ``qreq_n`` low across a reset of the engine.

Reset
-----

There is one reset. Asserting ``rst_n`` clears all registers, indices, queues and the time base, and ends all activity.
An AXI4 transaction that is open at reset is abandoned, so the memory system must be reset with the engine.
Quadrants are powered down after reset, and ``pwr_req`` is low.
The first AXI4-Lite handshake can be taken at the fourth rising edge of ``clk`` after ``rst_n`` rises.

Concurrent requests on one resource
-----------------------------------

A record write begins when its descriptor issues (see `Releases and deadlines`_), and the descriptor keeps the status it issued with.
Its AWVALID can follow some cycles later while other writes hold the channel.
The record write ends when CONSUMER moves past its descriptor, a few cycles after its B handshake, so an ABORT written in those cycles can still find it open.
A NOP, or a SEM_WAIT whose target is reached, can issue while the record of the descriptor ahead of it is still being written, so an ABORT then applies to the descriptor after it.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Two doorbell writes to one context
     - The later value is the producer index. Descriptors between the consumer index and it are pending. No descriptor is fetched twice or lost, provided software only moves the producer index forward.
   * - A doorbell during that context's completion
     - The completion advances CONSUMER, and the doorbell moves the producer index. Both take effect, in either order.
   * - A read of CONSUMER during a completion
     - Returns the value before or after the update. The record of descriptor i is in memory before CONSUMER reads above i.
   * - A write of PRIORITY, PERIOD or DEADLINE racing a dispatch
     - The dispatch uses the old or the new value. The next decision uses the new value.
   * - A write of DISCIPLINE while a context runs
     - Takes effect at the next decision, which preempts the running GEMM when another ready context's key is now strictly lower.
   * - An ABORT write and a preemption of the same context in one cycle
     - The abort wins. The descriptor is retired as SW_ABORT and no resume point is saved.
   * - A budget overrun with OVERRUN_ABORT and a preemption at the same tile boundary
     - The overrun wins. The descriptor is retired as BUDGET_ABORT and no resume point is saved.
   * - An ABORT write to a context whose job has passed its budget with OVERRUN_ABORT, before the descriptor is retired
     - The abort wins. The descriptor is retired as SW_ABORT, and its queued transfers are cancelled.
   * - An ABORT write to a context with a GEMM dispatched in that cycle or earlier and not yet retired
     - The abort hits the GEMM's job, also while the record of an earlier descriptor with END_OF_JOB is being written. The GEMM is retired as SW_ABORT and the rest of its job as SKIPPED. Records already issued stand.
   * - An ABORT write to a context with no such GEMM, during the record write of a descriptor with END_OF_JOB
     - Ignored, because the job has ended. The record stands.
   * - An ABORT write to a context with no such GEMM, during the record write of a descriptor without END_OF_JOB
     - The record stands. The abort applies to the next pending descriptor of the job, and is ignored if there is none.
   * - An ABORT write to a context whose GEMM is aborted by a switch failure
     - The GEMM is retired once, as SW_ABORT, and the rest of its job as SKIPPED.
   * - A write of IRQ_STATUS clearing a bit in the cycle it is set
     - The bit stays set.
   * - A write of ERR_STATUS clearing a bit in the cycle it is set
     - The bit stays set.
   * - A write of TIME_LO while deadlines are held
     - Held deadlines keep their values. Keys are compared against the new time.
   * - A write of SEM[s] in the cycle a SEM_SIGNAL increments s
     - The software write wins and the increment is lost. Software should only write a semaphore that no pending descriptor uses.
   * - A completion record and a data write of another context to one address
     - Software's duty to avoid. The order at the memory is free.
   * - An AXI4-Lite read and write arriving together
     - The read is served first.
