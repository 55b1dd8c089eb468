Command processor (mar_cmd)
===========================

``mar_cmd`` turns the per-context rings into work.
It fetches descriptors into an on-chip buffer, decodes and checks the head descriptor of each context, hands GEMM descriptors to ``mar_seq`` when the scheduler dispatches their context, executes NOP, SEM_SIGNAL and SEM_WAIT itself, and writes one completion record per descriptor in ring order.
All of its memory traffic goes through the high-priority command port of ``mar_dma``.

The unit is split into four modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mar_cmd``
     - Ring indices and counters per context, request arbitration, the issue pipeline for locally executed descriptors, dispatch, completion entries, semaphores and retirement.
   * - ``mar_cmd_decode``
     - Descriptor buffer (``mar_ram_1r1w``), the buffer reader, field checks, the window check through ``mar_gemm_layout()`` and assembly of ``mar_gemm_t`` for the sequencer.
   * - ``mar_cmd_dma``
     - Address stage and a two-entry command queue toward ``mar_dma``, guarded by credits.
   * - ``mar_cmd_arbiter``
     - Round-robin arbiter with log-depth find-first, used four times.

Types local to the unit (head kind and head record, tag layout) are in ``mar_cmd_pkg``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ctx_cfg``, ``prod_idx``
     - in
     - Context table and producer indices from ``mar_regs``.
   * - ``doorbell_valid``, ``doorbell_ctx``
     - in
     - Doorbell event. Unused, because pending work is taken from ``prod_idx``.
   * - ``cons_idx``, ``ctx_last_status``
     - out
     - Consumer index and status of the last record, per context.
   * - ``ctx_pending``, ``ctx_head_ready``, ``ctx_blocked``
     - out
     - Work state per context for ``mar_sched``.
   * - ``dispatch_valid``, ``dispatch_ready``, ``dispatch_ctx``
     - in, out, in
     - Dispatch handshake from ``mar_sched``.
   * - ``retire_valid``, ``retire_ctx``, ``retire_end_of_job``
     - out
     - One pulse per record response.
   * - ``ctx_issue_eoj``
     - out
     - Per context, a descriptor with END_OF_JOB issued this cycle, locally or by dispatch.
   * - ``ctx_release_ok``
     - in
     - Per context, the head job has been released. Low for a periodic job before its release time.
   * - ``deadline_passed``, ``time_now``
     - in
     - Sampled into each record.
   * - ``job_valid``, ``job_ready``, ``job``
     - out, in, out
     - Decoded GEMM (``mar_gemm_t``) to ``mar_seq``.
   * - ``done_valid``, ``done``
     - in
     - Job end from ``mar_seq`` with OK or DMA_ERROR.
   * - ``dma_cmd_*``, ``dma_done_*``, ``desc_beat_*``
     - out, in, in
     - High-priority command port of ``mar_dma``.
   * - ``sem_wr_*``, ``sem_value``
     - in, out
     - Software semaphore writes and the ``NUM_SEM`` counters.
   * - ``irq_set_valid``, ``irq_set_ctx``, ``err_set``
     - out
     - Interrupt and error events for ``mar_regs``.
   * - ``idle``
     - out
     - No command queued or outstanding and no record waiting.

Ring state
----------

Every context keeps four 16-bit descriptor indices that move forward in this order.

.. list-table::
   :header-rows: 1

   * - Index
     - Meaning
   * - ``cons_idx``
     - Next descriptor whose record response is awaited. Output to ``mar_regs`` as CONSUMER.
   * - issue index
     - Next descriptor to dispatch or to execute locally (the head).
   * - fetch index
     - Next descriptor to fetch.
   * - ``prod_idx``
     - Producer index from ``mar_regs``.

Descriptor i uses buffer slot i mod 2 and completion entry i mod 2.
The fetch index runs at most two ahead of the issue index, and the issue index at most two ahead of the consumer index, so two slots and two entries per context are enough and no slot table is needed.
``ctx_pending`` is the context's enable ANDed with a compare of ``prod_idx`` against the issue index.
It is combinational from registers, so it is valid in the cycle that the new producer index is visible, which is no later than the cycle after ``doorbell_valid``.
``doorbell_valid`` itself is not needed by the logic.

Prefetch
--------

An enabled context requests a fetch while its fetch index differs from ``prod_idx`` and fewer than two of its slots are in use.
One fetch arbiter and one record arbiter run in parallel, and the two alternate when both have a winner.
A grant advances the fetch index in the same cycle, so several fetches of different contexts, and both slots of one context, can be outstanding.
The slot address is ``RING_BASE + 128 (i mod 2^RING_SIZE)``, formed in two registered stages (mask, then a 33-bit add on the 128-byte aligned base).

The tag of a high-port command holds the record flag (bit 7), the context (bits 5:1) and the slot (bit 0).
Each ``desc_beat`` is written straight into the buffer at ``{context, slot, beat}``.
The buffer holds ``NUM_CTX`` x 2 x 4 lines of 256 bits (64 Kibit in the shipped configuration).
Beat 3 carries only reserved words and the record, so it is written but never read.
A fetch ``done`` marks its slot full, or failed when the error bit is set.

Decode
------

The decode arbiter picks a context whose head slot is full or failed and whose head is not yet decoded.
The reader reads beats 0 to 2 in three cycles and assembles the 768 bits of descriptor words 0 to 23.
A dispatch read takes precedence over a decode read, and the reader starts the next request in the cycle of the last read, so it sustains one request every three cycles.

The checks follow the descriptor checks of the interface specification.
Simple field checks are made from a register stage.
The window rule is ``mar_gemm_layout()`` from ``mar_pkg``, called on registered inputs with ``CFG.ARRAY_DIM``.
It contains multiplies followed by a three-term sum and a compare, about 2.2 ns at the slow corner.
Its inputs are held for at least three cycles by construction, and its result is registered two cycles after the inputs, so the path from ``chk_gemm_q`` to ``res_head_q`` is a two-cycle path that needs a multicycle constraint.
An assertion checks that the inputs are held.

The result is one head record per context.

.. list-table::
   :header-rows: 1

   * - Kind
     - Set when
   * - ``HEAD_GEMM``
     - Type 1 and every check passes.
   * - ``HEAD_NOP``, ``HEAD_SIGNAL``, ``HEAD_WAIT``
     - Types 0, 2 and 3 with a semaphore index below ``NUM_SEM``.
   * - ``HEAD_BAD``
     - Any check fails. The record status is DECODE_ERROR.
   * - ``HEAD_FETCH_ERR``
     - The fetch returned an error. The record status is DMA_ERROR.

A failed fetch leaves the descriptor flags unknown.
The descriptor is then treated as END_OF_JOB with IRQ, so the failure is reported to software at once and a following job is not skipped.

Dispatch
--------

``ctx_head_ready`` is set for an enabled context whose head is a decoded GEMM, whose job has not failed, that has no GEMM in the sequencer, that has a free completion entry, and whose FENCE (if set) is met because every earlier descriptor has its record response.
``dispatch_ready`` is the same condition without the enable, taken for ``dispatch_ctx``, while no earlier dispatch is still being read or handed off.
A dispatch handshake advances the issue index, frees the slot, opens a completion entry that waits for ``done``, and queues a buffer read.
The job is on ``job`` six to eight cycles later and is held until ``job_ready``.
Fetches into the freed slot are held off until its three beats have been read.

Local execution
---------------

Heads that are not an executable GEMM go through a four-stage issue pipeline: select, read the head record, compare the semaphore, issue.
A head is selected only while ``ctx_release_ok`` is set for its context and no END_OF_JOB descriptor of the context has issued in the two cycles before.
The scheduler clears the release of a periodic context two cycles after ``ctx_issue_eoj``, and the hold keeps the next job's local descriptors from issuing on the old release.
A context is locked while it is in the pipeline.
A SEM_WAIT issues when ``(counter - target) mod 2^32`` is below ``2^31`` and otherwise leaves its context blocked (``ctx_blocked``).
A blocked wait is polled again only after a semaphore has changed.
A change that lands while a poll is in flight re-arms the poll, to avoid losing the wake-up.

A SEM_SIGNAL is given its completion entry at issue, and its counter is incremented when its record is sent.
At that point every earlier record of the context has its response, which is the ordering the specification requires.
The increment is also made for a SKIPPED signal.
A software write through ``sem_wr_*`` in the same cycle as an increment wins.

Errors and skipping
-------------------

A failed job is tracked by one flag per context.
A DECODE_ERROR or DMA_ERROR issued locally, or a ``done`` with a status other than OK, sets the flag unless that descriptor has END_OF_JOB.
While the flag is set, every head issues as SKIPPED without execution, and the flag clears after the descriptor with END_OF_JOB.
No descriptor of a context issues while its GEMM is in the sequencer, so the flag is always current when the next descriptor issues.

.. list-table::
   :header-rows: 1

   * - Event
     - ``err_set`` bit
   * - Fetch done with error, record done with error, or ``done`` with DMA_ERROR
     - ``ERR_DMA``
   * - A descriptor issued with DECODE_ERROR
     - ``ERR_DECODE``

Completion
----------

A context requests a record when the entry at its consumer index has a known status and no record of the context is in flight.
The record is a ``mar_record_t`` with the status, ``deadline_passed[ctx]`` and ``time_now[31:0]`` sampled in the stage after the grant, and the descriptor index.
It is written with DMA_RECORD to the slot address plus 120.
On the record's ``done`` the consumer index advances, the entry is freed and ``ctx_last_status`` is updated.
In the next cycle ``retire_valid`` pulses with the context and END_OF_JOB, and ``irq_set_valid`` pulses with it when the descriptor has IRQ.
A record write that fails still retires its descriptor and raises ``ERR_DMA``.
Records of different contexts are in flight together.

``idle`` is high when no high-port command is queued or outstanding, no completion entry holds a known status, and the reader, decode and issue pipelines are empty.

Verification
------------

The concurrent assertions at the end of ``mar_cmd`` check the index order (consumer, issue, fetch, producer), the counters against the indices, that the consumer index moves by exactly one per record response, that every record names the consumer index of its context with no other record of the context in flight, that a dispatched GEMM is the decoded head with its fence met, and the protocols of every input.
The sub-modules check their handshakes, the credits and the held layout inputs.

The proof in ``dv/formal/cmd`` (``make formal-cmd``) runs at ``MAR_CFG_SMALL`` (4 contexts) with the DMA, sequencer, scheduler, doorbells, semaphores and context configuration driven by the solver under their protocols.
Its properties are immediate assertions on registered history, and each matches a concurrent assertion in the RTL.
As a proof-only reduction, the descriptor buffer returns free data on every read, which covers every descriptor content without storing the buffer.
Software is assumed to keep at most 2^15 descriptors pending.

.. list-table::
   :header-rows: 1

   * - Property (per context)
     - Task
     - Result
   * - The consumer index moves by exactly one per record response and at no other time.
     - ``prove`` (abc pdr)
     - Proved, full 16-bit indices.
   * - ``retire_valid`` pulses exactly in the cycle after a record response.
     - ``prove``
     - Proved.
   * - A record names the consumer index of its context.
     - ``prove``
     - Proved.
   * - No record of a context is issued while another is in flight.
     - ``prove``
     - Proved.
   * - The consumer index never passes the producer index, and a record names a submitted descriptor.
     - ``bounded`` (smtbmc)
     - No counterexample to depth 24. Not proved unbounded.
   * - A job names a submitted descriptor without a record.
     - ``bounded``
     - No counterexample to depth 24. Not proved unbounded.

Together the proved properties give at most one record per descriptor, in ring order.
The first record of a context appears about 22 cycles after reset, so the bounded task covers only the first record of each context and is weak evidence for the last two rows.
The same two properties are checked by concurrent assertions and the scoreboard in every unit test run.
Liveness (every submitted descriptor is eventually retired) is not part of the proof and is covered by the watchdog of the unit test.

The unit test (``make test-cmd``) runs the shipped configuration against a behavioral DMA with memory (random latency up to 220 cycles, interleaved beats, fetch and record errors), a sequencer model (random delay, DMA_ERROR), a scheduler model and random doorbells on 13 contexts.
Descriptors mix NOP, GEMM, SEM_SIGNAL, SEM_WAIT, FENCE, IRQ and END_OF_JOB with every kind of bad descriptor, including windows that are too small or cross a half.
The reference in the testbench walks each ring from the specification and checks every record (index, address, status, deadline flag, time), consumer indices cycle by cycle, retirement and interrupt events, error pulses, job fields, fences, semaphore values and wait targets.
A first run is cut by a reset in mid-traffic, and a second run goes to completion.

.. list-table:: Unit test results (shipped configuration, second run)
   :header-rows: 1

   * - Seed
     - OK
     - DECODE_ERROR
     - DMA_ERROR
     - SKIPPED
     - GEMM jobs
     - Fetch errors
     - Record errors
     - Cycles (both runs)
   * - 1
     - 666
     - 345
     - 49
     - 500
     - 276
     - 44
     - 67
     - 39,671
   * - 2
     - 639
     - 363
     - 54
     - 504
     - 270
     - 61
     - 53
     - 40,710
   * - 3
     - 642
     - 351
     - 52
     - 515
     - 255
     - 42
     - 52
     - 32,489

Fetch errors are not injected on SEM_SIGNAL descriptors, because a lost signal could leave a waiter blocked for good and hang the test.
The wake-up re-arm of a blocked wait (a semaphore change during a poll) is a narrow race that the unit test does not reach, and a fault placed there was not detected.
