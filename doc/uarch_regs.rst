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

The word address is decoded into a global register, a semaphore, or a context register with its context number and offset.
Offsets beyond RESUME, context numbers at or above NUM_CTX and holes in the global block are unmapped and get SLVERR.
Read-only registers take writes with OKAY and ignore them.

Status and interrupts
---------------------

IRQ_STATUS and ERR_STATUS are write-one-to-clear. A set event in the cycle of a clearing write wins, so an event is never lost.
The interrupt lines are registered ORs of the pending and enabled bits, eight contexts per line.
The 64-bit performance counters count busy cycles and k-step cycles. A read of the low half latches the high half for the next read of the high half.

Verification
------------

``make test-regs`` runs ``dv/regs/tb_mar_regs.sv`` against a register model in the testbench.
It checks the reset handshake rule, every unmapped and read-only case, 600 random context register writes and readbacks with response backpressure and all three AW/W orders, the doorbell event timing, read priority over a write, the time base staging, semaphores, the set-over-clear rule, interrupt and error lines, counters, ``axil_hold`` and a reset in the middle of a write.
