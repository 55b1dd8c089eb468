Register block (mar_regs)
=========================

``mar_regs`` is the AXI4-Lite slave and holds the context table, the producer indices, the global control registers, interrupt and error status and the performance counters.
The register map is given in the interface specification.

Transaction handling
--------------------

The slave serves one transaction at a time with a five-state machine (idle, write, write response, read, read response).
In the idle state AR, AW and W are ready together, except that AW and W are held off while ARVALID is high, so a read that arrives with a write goes first.
A write is performed in the cycle in which its second half (AW or W) is taken, or both together, so a doorbell updates the producer index and raises ``doorbell_valid`` in the cycle after the handshake.
A read is decoded in the read state and its data registered for the response, which keeps the 32-way context multiplexer and the field multiplexer out of the response path.
``axil_hold`` from ``mar_pwr`` keeps the idle state from taking a new transaction. A transaction already open always completes.

A flag that is cleared by reset and set in the first cycle after it keeps every ready low in reset and in that first cycle.
With the two-flop reset synchronizer of ``mar_top``, the first handshake is taken at the fourth clock edge after ``rst_n`` rises.

Decode
------

The word address is decoded into a global register, a semaphore, a RUN_CYCLES entry, a performance counter or a context register with its context number and offset.
Context numbers at or above NUM_CTX and holes in the global block are unmapped and get SLVERR.
Every offset of a context block is mapped, so the full configuration has no unmapped context address.
Read-only registers take writes with OKAY and ignore them.
The addresses and codes that ``mar_pkg`` does not carry are in ``mar_regs_pkg``, together with the FEATURES value of this release.
FEATURES reads ``0x3ff``, every function of the feature list, and ``sw/mar_regs.h`` gives the same value as ``MAR_FEATURES_VALUE``.

Status and interrupts
---------------------

IRQ_STATUS and ERR_STATUS are write-one-to-clear. A set event in the cycle of a clearing write wins, so an event is never lost.
The interrupt lines are registered ORs of the pending and enabled bits, eight contexts per line.
IRQ_MASKED, ERR_MASKED and IRQ_LINES are read from the same registers and gates, so they agree with the ports.

ERR_STATUS has one cause more than ``mar_pkg`` lists, the power switch failure in bit 4 (``ERR_POWER`` in ``mar_regs_pkg``).
It is raised inside the block on every rising bit of ``quad_failed`` from ``mar_pwr``, detected against a registered copy, so a quadrant that stays failed reports once.
PWR_FAILED reads ``quad_failed`` directly. A write to it is masked with ``quad_failed`` of its own cycle and sent to ``mar_pwr`` as the one-cycle ``quad_fail_clear`` in the next cycle, so only a failure that is already visible can be cleared.
PWR_TIMEOUT is a 16-bit register with reset value ``0x400`` that drives ``pwr_ack_limit``. The treatment of 0 as 1 is left to ``mar_pwr``.

Context STATUS is assembled at read time from the unit state inputs (``ctx_running``, ``ctx_blocked``, ``ctx_ready``, ``ctx_pending``) and the saved resume point, in the priority order of the state table.
``ctx_pending`` is set from the doorbell until the record of the last descriptor, whatever ENABLE is, so a disabled context with pending descriptors reads WAITING.
Its descriptor index is the consumer index from ``mar_cmd``.

The resume point of a context is written by ``resume_wr_valid`` from ``mar_seq`` and its valid bit is cleared by ``resume_clr_valid`` from ``mar_cmd``, which comes once the descriptor has been retired or aborted.
A clear in the same cycle as a write of the same context wins, so an abort that meets a preemption leaves no point behind.
The descriptor index and tile count stay readable after the clear.

Counters and capture
--------------------

``mar_regs_stat`` holds everything that counts or captures, so that ``mar_regs`` keeps the slave, the configuration and the read multiplexer.
Every activity and retirement input is registered once before it is counted, which keeps other units' output paths out of the incrementers.

.. list-table::
   :header-rows: 1

   * - Counter
     - Counts a cycle when
   * - PERF_BUSY
     - ``engine_busy``
   * - PERF_MAC
     - ``kstep``
   * - PERF_STALL_OPERAND
     - ``feed_busy`` and not ``kstep``
   * - PERF_STALL_DRAIN
     - ``drain_valid`` and not ``drain_ready``
   * - PERF_STALL_DMA
     - not ``seq_idle``, not ``feed_busy``, not ``dma_idle`` and no power wait
   * - PERF_STALL_POWER
     - not ``seq_idle`` and a power wait, that is ``quad_want`` has a bit that ``quad_on`` lacks

The six 64-bit counters sit in one array and are read through one multiplexer, with one high-half latch shared by all of them.
RUN_CYCLES and JOBS are 32 registers of 32 bits each, and each array has one incrementer.
The running context is encoded from the one-hot ``ctx_running`` a cycle ahead of the increment.
A retirement (``retire_valid`` from ``mar_cmd``) is registered with the record's fields, read from ``cons_idx`` and ``ctx_last_status`` in the cycle of the event, because ``mar_cmd`` updates both in the cycle before ``retire_valid``.
The descriptor index is the consumer index minus one.
A context has one record in flight at a time, so the fields cannot change under a registered event.

The capture takes the first retirement with DECODE_ERROR, DMA_ERROR or BUDGET_ABORT, and separately the first error report of ``mar_dma`` (``err_valid``, ``err_ctx``, ``err_addr``).
A write of ERR_CAPTURE with bit 31 set clears both. A failure in the cycle of the clearing write is captured, as a set beats a clear in the status registers.

Verification
------------

``make test-regs`` runs ``dv/regs/tb_mar_regs.sv`` against a register model in the testbench.
It checks the reset handshake rule, every unmapped and read-only case, 600 random context register writes and readbacks with response backpressure and all three AW/W orders, the doorbell and abort event timing, read priority over a write, the time base staging, semaphores, the set-over-clear rule, interrupt and error lines and their masked views, LEAD_TIME, RESUME and RESUME_TILE, the resume point clear and its priority over a write in the same cycle, and the FEATURES value.
It drives 64 random combinations of the context state inputs and compares STATUS with the state table, and it drives 3,000 cycles of random activity and compares every counter and RUN_CYCLES entry with counts of the specified conditions.
Four hundred random retirements with random status codes, end-of-job flags and AXI error reports are checked against JOBS, ERR_CAPTURE and ERR_ADDR, with a clear every hundred events.
It checks the reset value, width and output of PWR_TIMEOUT, the timing of ERR_STATUS[4] and ``irq_err`` after a failure, that a quadrant which stays failed raises the cause only once and that a second failure raises it again, that PWR_FAILED follows ``quad_failed``, and that a PWR_FAILED write passes on only the failed bits, one cycle after its handshake.
It ends with ``axil_hold`` and a reset in the middle of a write, after which PWR_TIMEOUT is back at its reset value.
