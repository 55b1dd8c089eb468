Command processor (mar_cmd)
===========================

``mar_cmd`` turns the per-context rings into work.
It fetches descriptors into an on-chip buffer, decodes and checks the head descriptor of each context, hands GEMM descriptors to ``mar_seq`` when the scheduler dispatches their context, executes NOP, SEM_SIGNAL and SEM_WAIT itself, and writes one completion record per descriptor in ring order.
It also keeps a preempted GEMM at the head of its context until it is dispatched again, carries out software aborts and budget overruns, and reads the standby job that ``mar_seq`` prefetches for a would-be preemptor.
All of its memory traffic goes through the high-priority command port of ``mar_dma``.

The unit is split into nine modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mar_cmd``
     - Ring indices and counters per context, the decode request arbiter, dispatch, aborts, completion entries and retirement.
   * - ``mar_cmd_port``
     - Fetch and record request arbiters, the stage that picks one of them per cycle, the record contents, the count of outstanding commands and ``mar_cmd_dma``.
   * - ``mar_cmd_sem``
     - The ``NUM_SEM`` counters, with software writes and SEM_SIGNAL increments.
   * - ``mar_cmd_wait``
     - A copy of the head's counter per context and the registered bit that says whether a head SEM_WAIT has reached its target.
   * - ``mar_cmd_mark``
     - The pending times of the descriptors not yet issued, one mark per producer index move (see `Pending times`_).
   * - ``mar_cmd_issue``
     - Issue pipeline for locally executed descriptors (select, read the head, compare the semaphore, issue).
   * - ``mar_cmd_decode``
     - Descriptor buffer (``mar_ram_1r1w``), the buffer reader, field checks, the window check through ``mar_gemm_layout()`` and assembly of ``mar_gemm_t`` for the sequencer, both for a dispatch and for the standby job.
   * - ``mar_cmd_dma``
     - Address stage and a two-entry command queue toward ``mar_dma``, guarded by credits.
   * - ``mar_cmd_arbiter``
     - Round-robin arbiter with log-depth find-first, used five times.

Types local to the unit (head kind, head record, completion entry and tag layout) are in ``mar_cmd_pkg``.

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
   * - ``ctx_pending``, ``ctx_queued``, ``ctx_head_ready``, ``ctx_blocked``
     - out
     - Work state per context for ``mar_sched``. ``ctx_pending`` also goes to ``mar_regs`` and ``mar_pwr``.
   * - ``ctx_follow``
     - out
     - A descriptor is pending behind the one at the issue index, per context, registered.
   * - ``dispatch_valid``, ``dispatch_ready``, ``dispatch_ctx``
     - in, out, in
     - Dispatch handshake from ``mar_sched``.
   * - ``ctx_susp_retire``
     - out
     - Per context, a suspended GEMM is retired without a final ``done``: at its local issue, or at a ``done`` with ``suspended`` that an abort makes final. ``mar_sched`` ends the GEMM's budget charge with it.
   * - ``retire_valid``, ``retire_ctx``, ``retire_end_of_job``
     - out
     - One pulse per record response.
   * - ``ctx_issue_eoj``
     - out
     - Per context, a descriptor with END_OF_JOB issued this cycle. A GEMM issues when it completes, not when it is dispatched.
   * - ``ctx_pend_valid``, ``ctx_pend_time``
     - out
     - Per context, the time base value at which the descriptor after the issue index became pending, valid while that descriptor is pending.
   * - ``ctx_release_ok``
     - in
     - Per context, the head job has been released. Low for a periodic job before its release time.
   * - ``deadline_passed``, ``time_now``
     - in
     - Sampled into each record. ``time_now`` also stamps the pending times.
   * - ``job_valid``, ``job_ready``, ``job``
     - out, in, out
     - Decoded GEMM (``mar_gemm_t``) to ``mar_seq``.
   * - ``done_valid``, ``done``
     - in
     - Job end from ``mar_seq``, with OK, DMA_ERROR, BUDGET_ABORT or SW_ABORT, or with ``suspended`` set for a preempted GEMM.
   * - ``pool_ctx_busy``
     - in
     - Per context, an instance of ``mar_seq_dual`` holds its job, its standby job or the loads of a dropped standby job (``ctx_busy``, registered).
   * - ``ctx_resume``
     - in
     - Saved resume point per context from ``mar_regs``.
   * - ``resume_clr_valid``, ``resume_clr_ctx``
     - out
     - Clears the valid bit of a context's resume point once its descriptor has been retired.
   * - ``abort_valid``, ``abort_ctx``
     - in
     - One pulse per write of 1 to a context's ABORT register.
   * - ``dma_abort_valid``, ``dma_abort_ctx``
     - out
     - One pulse per abort that hits a running or dispatched GEMM. ``mar_top`` stops that context's job in ``mar_seq`` with it, and ``mar_dma`` cancels the context's low-port commands not yet issued on AXI.
   * - ``overrun_valid``, ``overrun_ctx``
     - in
     - One pulse per budget overrun of a context with OVERRUN_ABORT set, from ``mar_top``.
   * - ``ctx_overrun_owed``
     - out
     - Per context, registered, the head GEMM owes an overrun.
   * - ``standby_valid``, ``standby_ctx``
     - in
     - Standby context chosen by ``mar_sched``.
   * - ``pre_valid``, ``pre_ready``, ``pre_job``
     - out, in, out
     - Standby job (``mar_gemm_t``) for the prefetch of ``mar_seq``.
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
     - Next descriptor to issue (the head). A GEMM stays the head until its last ``done``.
   * - fetch index
     - Next descriptor to fetch.
   * - ``prod_idx``
     - Producer index from ``mar_regs``.

Descriptor i uses buffer slot i mod 2 and completion entry i mod 2.
The fetch index runs at most two ahead of the issue index, and the issue index at most two ahead of the consumer index, so two slots and two entries per context are enough and no slot table is needed.
``ctx_pending`` compares ``prod_idx`` with the consumer index, so it covers exactly the pending descriptors of the specification, whatever ENABLE is, and a context stays pending until the record response of its last descriptor.
``ctx_queued`` compares ``prod_idx`` with the issue index and marks pending descriptors that have not been issued yet, which is what readiness and dispatch need.
A context whose GEMM runs or is suspended is still queued, because a GEMM stays the head until its last ``done``.
``ctx_follow`` registers the compare of ``prod_idx`` against the issue index plus one, so the scheduler can tell whether a GEMM that finishes is the last pending descriptor of its context.
Both compares are combinational from registers, so they are valid in the cycle that the new producer index is visible, which is no later than the cycle after ``doorbell_valid``.
``doorbell_valid`` itself is not needed by the logic.

Pending times
-------------

The scheduler restarts a periodic release from the time at which the next job's first descriptor became pending, which can lie long before that job becomes the head job.
``mar_cmd_mark`` therefore keeps, per context, a mark for every move of ``prod_idx``: the new producer index and the time base value of the cycle in which the move is seen.
The descriptors from the end of the mark before it up to that index became pending at that time.
The marks form a circular buffer of ``PEND_MARKS`` (4) entries per context. The first mark covers the issue index, and it is dropped when the last descriptor it covers issues.
``ctx_pend_time`` gives the pending time of the descriptor after the issue index, which is the time of the first mark, or of the second when the first ends at the issue index, or the time base of the cycle when that descriptor is rung in it.
So in the cycle of an END_OF_JOB issue the output gives the pending time of the next job's first descriptor, and the scheduler registers it there.
The producer index reaches ``ctx_pend_valid`` only through equality compares, because the path ends at an input of ``mar_sched``.
A move and a drop in one cycle take effect together.

A move that finds all four marks taken joins the newest mark, whose end moves on while its time is kept.
Its descriptors then count as pending from that earlier time, which differs from the specification when the first descriptor of a periodic job lies among them (listed in ``known_issues.rst``).
The marks cost 64 flops each, 8,192 at 32 contexts.

Prefetch
--------

An enabled context requests a fetch while its fetch index differs from ``prod_idx`` and fewer than two of its slots are in use.
The request is formed from registers only, so that neither ``ctx_cfg`` nor ``prod_idx`` reaches the fetch arbiter and no compare follows a grant.
One register per context holds ENABLE and whether a slot is free in the next cycle's count.
Two more hold the compares of ``prod_idx`` with the fetch index and with the index after it, and a grant in the cycle before selects the second, so a granted fetch never leaves a stale request behind.
A new producer index and a change of ENABLE therefore reach the arbiter one cycle later.
The lag on the producer index is exact because software only moves it forward.
A context can still be granted one fetch in the cycle in which its ENABLE is cleared, and that fetch completes like any other.
One fetch arbiter and one record arbiter run in parallel, and the two alternate when both have a winner.
A grant advances the fetch index in the same cycle, so several fetches of different contexts, and both slots of one context, can be outstanding.
The slot address is ``RING_BASE + 128 (i mod 2^RING_SIZE)``, formed in two registered stages (mask, then a 33-bit add on the 128-byte aligned base).

The tag of a high-port command holds the record flag (bit 8, the top bit), the context (bits 5:1) and the slot (bit 0).
Each ``desc_beat`` is written straight into the buffer at ``{context, slot, beat}``.
The buffer holds ``NUM_CTX`` x 2 x 4 lines of 256 bits (64 Kibit in the shipped configuration).
Beat 3 carries only reserved words and the record, so it is written but never read.
A fetch ``done`` marks its slot full, or failed when the error bit is set.

Decode
------

The decode arbiter picks a context whose head slot is full or failed and whose head is not yet decoded.
The reader reads beats 0 to 2 in three cycles and assembles the 768 bits of descriptor words 0 to 23.
A dispatch read comes first, then a standby read, then a decode read, and the reader starts the next request in the cycle of the last read, so it sustains one request every three cycles.

The checks follow the descriptor checks of the interface specification.
Simple field checks are made from a register stage.
The half check compares the window's first line plus its number of lines with ``CFG.SPAD_BANKS`` x ``CFG.SPAD_BANK_LINES`` / 2, which is 8192 in the shipped configuration and 512 in the small one.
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

``ctx_head_ready`` is set for an enabled context whose head is a decoded GEMM, whose job has not failed and has no abort or overrun waiting, that has no GEMM in the sequencer, that has a free completion entry, and whose FENCE (if set) is met because every earlier descriptor has its record response.
``dispatch_ready`` is the same condition without the enable and the abort, taken for ``dispatch_ctx``, while no earlier dispatch is still being read or handed off.
A dispatch handshake marks the context's GEMM as in the sequencer and queues a buffer read.
The mark is kept per context, and ``mar_seq`` can hold two GEMMs of different contexts at once, one draining while the next runs.
Their ``done`` pulses come in either order, at most one per cycle, and each acts only on the state of its own context.
The issue index, the slot and the completion entries do not move.
The job is on ``job`` six to eight cycles later and is held until ``job_ready``.
Its ``resume`` field is ``ctx_resume[ctx]`` when that point is valid and names the head descriptor, and zero otherwise.

A ``done`` without ``suspended`` issues the GEMM: the issue index advances, the slot is freed, a completion entry is opened with the status of the ``done``, and ``ctx_issue_eoj`` pulses if the descriptor has END_OF_JOB.
If the context holds a valid resume point, ``resume_clr_valid`` then clears it, so RESUME reads invalid once the resumed descriptor has finished.
The next head is decoded after the ``done``, about seven cycles, because the head register holds the GEMM until then.

Suspend and resume
------------------

A ``done`` with ``suspended`` set only clears the in-sequencer mark.
The descriptor stays the head with its slot full, no entry is opened, the consumer index does not move and END_OF_JOB is not issued, so the context stays pending and its periodic release stays set.
``ctx_head_ready`` rises again once the FENCE and entry conditions hold, which they still do, and the next dispatch reads the same slot and hands the same descriptor to ``mar_seq`` with the saved point.
``mar_seq`` writes the point into ``mar_regs`` in the cycle of the ``done``, and the register is visible the cycle after, long before the context can be dispatched again.
A descriptor can be suspended any number of times.
Since nothing is issued, a suspend cannot fetch into the held slot, meet a FENCE again, issue a later local descriptor or repeat END_OF_JOB.

Abort
-----

An abort of context c acts on the oldest descriptor of c whose status is not yet decided.
A descriptor that has issued keeps its status, and its record stands even if it has not yet been written.
The rows are checked in order.

.. list-table::
   :header-rows: 1

   * - State of context c at ``abort_valid``
     - Action
   * - A GEMM is in the sequencer, or is being dispatched in this cycle, and its ``done`` has not come
     - ``mar_cmd`` marks the GEMM as aborted and pulses ``dma_abort_valid`` in the next cycle. ``mar_top`` then stops ``mar_seq`` at its next tile boundary, which reports SW_ABORT. This holds also when a record with END_OF_JOB of the previous job is still open.
   * - An issued descriptor of c with END_OF_JOB still waits for its record
     - Ignored, because the job has ended.
   * - The head is undecided (a suspended GEMM, a blocked SEM_WAIT, any descriptor still being fetched or decoded, or a GEMM waiting for dispatch)
     - The head is armed. It issues through the local pipeline as SW_ABORT, and the rest of its job is SKIPPED.
   * - No undecided descriptor is pending
     - Ignored.

An armed head is not offered to the scheduler.
``mar_sched`` decides from ``ctx_head_ready`` registered twice, so it can still raise ``dispatch_valid`` for an armed GEMM up to two cycles after the arm, and it holds a dispatch until its handshake.
Such a dispatch is taken and treated as an abort of a running GEMM.
If the local pipeline already holds the head, the dispatch wins and the pipeline drops its issue, also while the dispatch waits for ``dispatch_ready``.
The descriptor then issues once, at the ``done`` of the dispatched job, and a dispatch offer for a context keeps its head from being selected for local issue.
An armed SEM_WAIT issues without waiting for its counter, and an armed SEM_SIGNAL still increments its counter, as a SKIPPED one does.
An armed descriptor keeps the release and enable conditions of every local descriptor, so a periodic job that is not yet released is retired at its release.
Retiring an armed descriptor that holds a resume point clears the point through ``resume_clr_valid``.

An armed GEMM is selected for local issue only while ``pool_ctx_busy`` of its context is low.
The ABORT drops a standby job of the context in the pool, but the loads of that job that have issued a burst still complete, and the record of the descriptor allows software to reuse its operands.
The wait covers a suspended GEMM that is offered again as the standby job, which is the usual case of an abort at a preemption.

When the aborted GEMM's ``done`` arrives, its status becomes SW_ABORT whatever ``mar_seq`` reported, BUDGET_ABORT included.
A ``done`` with ``suspended`` for an aborted GEMM retires it in the same way, and the point that ``mar_seq`` saved with it is cleared.
This covers an abort that reaches ``mar_top`` after the dispatch and before ``mar_seq`` has taken the job, which ``mar_seq`` does not see, and an abort in the cycle of a preemption, where the abort wins.
SW_ABORT raises no ``err_set`` bit, and the DMA_ERROR of an aborted job (from its cancelled low-port commands) is not reported as ``ERR_DMA``.
An abort changes nothing in another context.

Resume point clears are queued per context and sent one per cycle by a round-robin arbiter.
A point saved again for the same context drops a clear still queued for the old one.

Budget overrun
--------------

An overrun on ``overrun_valid`` is owed by the context's GEMM when that GEMM is in the sequencer, is dispatched in the overrun's cycle or is suspended at the head.
Otherwise it is ignored, also when the GEMM's final ``done`` comes in the overrun's cycle, because its last tile has started.
The owed bit of the context is kept until the GEMM's final ``done`` or its retirement, and is output as ``ctx_overrun_owed``.

While the GEMM is in the sequencer, ``mar_top`` stops it if its instance still has a tile to start, and the ``done`` then carries BUDGET_ABORT.
An instance that is finishing lets the job run on.
Its ``done`` is final if every tile has started, and the GEMM then completes normally, or else suspended.
A suspended GEMM that owes an overrun is armed.
It is kept out of ``ctx_head_ready`` and the standby read, and it issues through the local pipeline as BUDGET_ABORT, with the rest of its job SKIPPED and its resume point cleared.
This follows the armed abort, including the wait for ``pool_ctx_busy``, but raises no DMA abort, so the transfers of the job finish.
``mar_top`` shows the context to the pool as disabled while it owes the overrun, which drops a held standby job.

``mar_sched`` can still dispatch the armed GEMM up to two cycles after the overrun from its registered view of ``ctx_head_ready``.
The dispatch is taken and the arm falls, while the owed bit stays.
``mar_top`` sees ``ctx_overrun_owed`` at the dispatch and stops the job in the sequencer, which ends it as BUDGET_ABORT without a tile.
An ABORT that reaches the GEMM before its retirement wins, so an armed head issues as SW_ABORT and a GEMM in the sequencer is retired as SW_ABORT at its ``done``.
The owed bit and the suspended bit per context are registers, and the final status of a ``done`` is a two-way select, so the overrun adds no logic to the paths from the decoder and from the registered ``done``.

Standby job
-----------

While ``standby_valid`` is set, the head of ``standby_ctx`` is read for ``mar_seq`` when it is a decoded GEMM that could be dispatched but for its FENCE: enabled, not failed, not armed for an abort, not in the sequencer, with a free entry, no overrun owed and no dispatch of it waiting.
The read uses the reader like a dispatch read, after any dispatch read, and issues nothing and moves no index.
The result is on ``pre_job``, with ``resume`` filled as for a dispatch, and is held until ``pre_ready``.
There is one standby job at a time.
The same context is not read again until standby moves to another context or drops, or the context's head issues.
An ABORT of the context voids a standby read that is in flight, from the cycle of the request to the last read cycle, and the job is then not offered.
The pool discards an offer in the cycle of its context's ABORT, and a job offered later could be taken after the drop and load operands of a descriptor that is being retired.
A standby job waiting for ``pre_ready`` does not count against ``idle``.

Local execution
---------------

Heads that are not an executable GEMM go through the four-stage issue pipeline of ``mar_cmd_issue``: select, read the head record, compare the semaphore, issue.
A head is selected only while ``ctx_release_ok`` is set for its context and no END_OF_JOB descriptor of the context has issued in the two cycles before.
The scheduler moves the release of a periodic context on in the cycle after ``ctx_issue_eoj``, and the hold keeps the next job's local descriptors from issuing on the old release.
A context is locked while it is in the pipeline.
A SEM_WAIT issues when ``(counter - target) mod 2^32`` is below ``2^31``.
A wait that misses is polled again only after a semaphore has changed.
A change that lands while a poll is in flight re-arms the poll, to avoid losing the wake-up.

``ctx_blocked`` is set while the head is a SEM_WAIT whose counter has not reached its target and whose job has not failed.
No other head blocks its context, a reached SEM_WAIT included.
The reached bit of each context is a register in ``mar_cmd_wait``, computed from the head and the counter of the next cycle.
Each context keeps a copy of its head's counter, taken at the load and updated from the SEM_SIGNAL increments and the software writes, so no context reads the whole counter file and the registered stage holds one 32-bit subtract per context.
The bit is correct in the cycle a head is loaded from the decoder and in the cycle an increment changes the counter.
A software write reaches the copies one cycle after the counter, because with the write taken at once the compare behind the ``sem_wr_*`` inputs missed the slow corner by 145.67 ps in ``make synth-cmd``.
``ctx_blocked`` therefore follows a write one cycle late, both when the write reaches the target and when it moves the counter back below it.
A wait whose counter stays on the reached side never blocks, also when a write lands in its load cycle, because the bit then holds the counter before the write.
An armed ABORT does not clear ``ctx_blocked``, because the BLOCKED state of the specification depends only on the counter, so a wait short of its target stays blocked until it issues as SW_ABORT.
A budget overrun stops only a GEMM and has no effect on it, and a wait in a job ended by BUDGET_ABORT is SKIPPED and does not block.

A SEM_SIGNAL is given its completion entry at issue, and its counter is incremented when its record is sent.
At that point every earlier record of the context has its response, which is the ordering the specification requires.
The increment is also made for a SKIPPED signal.
A software write through ``sem_wr_*`` in the same cycle as an increment wins.

Errors and skipping
-------------------

A failed job is tracked by one flag per context.
A DECODE_ERROR, DMA_ERROR, SW_ABORT or BUDGET_ABORT issued locally, or a finished GEMM with a status other than OK, sets the flag unless that descriptor has END_OF_JOB.
While the flag is set, every head issues as SKIPPED without execution, and the flag clears after the descriptor with END_OF_JOB.
No descriptor of a context issues while its GEMM is in the sequencer, so the flag is always current when the next descriptor issues.

.. list-table::
   :header-rows: 1

   * - Event
     - ``err_set`` bit
   * - Fetch done with error, record done with error, or a GEMM of a job that was not aborted finishing with DMA_ERROR
     - ``ERR_DMA``
   * - A descriptor issued with DECODE_ERROR
     - ``ERR_DECODE``

Completion
----------

A context requests a record when the entry at its consumer index is open and no record of the context is in flight.
Every entry holds its final status, because a GEMM opens its entry only when it finishes.
The record is a ``mar_record_t`` with the status, ``deadline_passed[ctx]`` and ``time_now[31:0]`` sampled in the stage after the grant, and the descriptor index.
It is written with DMA_RECORD to the slot address plus 120.
On the record's ``done`` the consumer index advances, the entry is freed and ``ctx_last_status`` is updated.
A record write that fails is not repeated. It retires its descriptor all the same, raises ``ERR_DMA`` and leaves DMA_ERROR in ``ctx_last_status`` whatever status the record carried, because the record in memory cannot be trusted.
In the next cycle ``retire_valid`` pulses with the context and END_OF_JOB, and ``irq_set_valid`` pulses with it when the descriptor has IRQ.
Records of different contexts are in flight together.

``idle`` is high when no high-port command is queued or outstanding, no completion entry is open, no resume point clear is queued, and the reader, decode and issue pipelines are empty.

Verification
------------

The concurrent assertions at the end of ``mar_cmd`` check the index order (consumer, issue, fetch, producer), the counters against the indices, that the consumer index moves by exactly one per record response, that every record names the consumer index of its context with no other record of the context in flight, that a dispatched GEMM is the decoded head with its fence met, that an armed context has no GEMM in the sequencer, that an owed overrun belongs to a GEMM in the sequencer or suspended at the head and that only such a head issues as BUDGET_ABORT, that every descriptor issues once (a local issue only for the head the pipeline selected and with no GEMM of the context in the sequencer, a ``done`` only for the descriptor that was dispatched, and never both in one cycle), that at most one DMA abort is raised per cycle, that ``ctx_susp_retire`` is set only for a suspended GEMM at the head or with a ``done`` that has ``suspended`` set, never with a final ``done`` and never beside a dispatch offer of its context without a ``done``, and that its descriptor issues in that cycle as SW_ABORT or BUDGET_ABORT, and the protocols of every input and of ``pre_job``.
The sub-modules check their handshakes, that no issue carries both abort statuses, the credits, the held layout inputs, that the reached bit of every context matches its counter copy and that the copy equals the head's counter except in the cycle after a write to it, that no descriptor beat is written into a slot that a dispatch or standby read is reading, and that a context is in the issue pipeline at most once.

The proof in ``dv/formal/cmd`` (``make formal-cmd``) runs at ``MAR_CFG_SMALL`` (4 contexts) with the DMA, sequencer, scheduler, doorbells, semaphores and context configuration driven by the solver under their protocols.
Its properties are immediate assertions on registered history, and each matches a concurrent assertion in the RTL.
As a proof-only reduction, the descriptor buffer returns free data on every read, which covers every descriptor content without storing the buffer.
Software is assumed to keep at most 2^15 descriptors pending.
Aborts, overruns, standby requests, ``pre_ready`` and the resume points are free inputs.
The scheduler model starts a dispatch from ``ctx_head_ready`` of the same cycle or, as ``mar_sched`` does, of two cycles before, so a dispatch can meet a head that an abort has armed in between.
The sequencer model holds up to two jobs of different contexts, ends either of them in any cycle, one per cycle, with OK, DMA_ERROR or BUDGET_ABORT, and may end any job with ``suspended`` set.
No cover property shows that two jobs are in flight within the bounded depth.
The two properties of ``ctx_susp_retire`` are checked by the ``prove`` task only, because they are proved unbounded there and doubled the time of the ``bounded`` task.
On this release the ``prove`` task took 1 minute 1 second and the ``bounded`` task 2 minutes 7 seconds, with the overrun inputs free and the reached bit of every head in the design.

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
   * - ``ctx_susp_retire`` comes with a ``done`` only if the ``done`` has ``suspended`` set, and without one only for a GEMM held at the head since a suspended ``done`` that did not retire it and not yet dispatched again, so at most once per suspension.
     - ``prove``
     - Proved.
   * - ``ctx_susp_retire`` without a ``done`` never meets a dispatch offer of its context.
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

The unit test (``make test-cmd``) runs the shipped configuration against a behavioral DMA with memory (random latency up to 220 cycles, interleaved beats, fetch and record errors), a sequencer model, a scheduler model, random doorbells on 13 contexts and a model of the resume registers of ``mar_regs``.
The sequencer model holds up to two jobs of different contexts, as a pair of sequencer instances would (``mar_seq_dual`` holds one in this release), and the scheduler model dispatches whenever it has room, so one job often drains while the next runs.
Each job ends after its own random delay, so the ``done`` pulses come in either order, one per cycle, with OK or DMA_ERROR, or the job is suspended (up to four times per descriptor) with a random resume point.
The model stops a job that it holds when that context is aborted or when ``dma_abort_valid`` names it, and reports SW_ABORT, and, like ``mar_seq``, it does not see an abort that comes before it has taken the job.
Descriptors mix NOP, GEMM, SEM_SIGNAL, SEM_WAIT, FENCE, IRQ and END_OF_JOB with every kind of bad descriptor, including windows that are too small or cross a half.
Software aborts a random context about every 300 cycles, biased toward the running context and contexts with a saved point, and the standby context moves at random.
A pool model takes the standby jobs that the testbench accepts and drives ``pool_ctx_busy``. It drops the held standby job at an ABORT of its context, at half of the standby moves and at a job of its context that does not match, and the loads of a dropped standby job run on for 1 to 200 cycles. An offer is taken and discarded in the cycle of an ABORT of its context, when a job of its context is presented and once the sequencer model holds that job, and a job waits while the loads of a dropped standby job of its context run.

The reference in the testbench walks each ring from the specification and checks every record (index, address, status, deadline flag, time), consumer indices cycle by cycle, retirement and interrupt events, error pulses, job fields, fences, semaphore values and wait targets.
It also checks these rules:

* Every descriptor gets one record, in order, however often it is suspended, and a suspended descriptor is never issued.
* A dispatched or standby job carries exactly the saved point of its descriptor, or none, and a resumed descriptor always carries one.
* RESUME is never cleared while its descriptor is suspended and is invalid within 64 cycles of the record of its descriptor, and no point is left at the end.
* ``ctx_issue_eoj`` pulses once per job, in ring order, before the job's last record, and for a GEMM only at its last ``done``.
* An abort of a context whose GEMM is dispatched in that cycle or earlier hits that GEMM, also when a descriptor with END_OF_JOB ahead of it still waits for its record response. Otherwise it hits one descriptor between the first without a record and the last pending one, and the rest of the job is SKIPPED. A descriptor fetched after the abort, or a GEMM that had not finished by then, must be the one hit. An abort of a context with nothing pending, or during the record write of its job's last descriptor, is ignored.
* ``dma_abort_valid`` pulses in the cycle after an abort of a running job, and only for a context whose aborted GEMM is dispatched.
* A standby job is an unfinished GEMM at the head of its context, with the descriptor's fields, and is not offered twice while standby stays on its context.
* No standby job is offered after an ABORT of its context that came during its read.
* No record is issued for a descriptor whose standby job is held, or while loads of its dropped standby job run.
* A failed fetch retires its descriptor as DMA_ERROR with END_OF_JOB and IRQ, and after a failed record write ``ctx_last_status`` reads DMA_ERROR and the record is not written again.
* In every cycle ``ctx_pending`` equals the compare of ``prod_idx`` with ``cons_idx``, also for the context that is enabled late, a queued context is pending, and a context whose head is ready is queued.
* ``ctx_susp_retire`` pulses exactly once for every GEMM whose last ``done`` had ``suspended`` set, before the GEMM's record, and never for another descriptor. If an abort reached the GEMM before that ``done``, the pulse comes in the cycle of the ``done``. Otherwise it marks the local issue of the suspended GEMM at the head, so it comes after the ABORT or overrun that reached the GEMM, never in a cycle with a ``done`` or a dispatch offer of its context, and before the next END_OF_JOB issue of the context. The local issue is visible outside only for a GEMM with END_OF_JOB, whose pulse must come in the cycle of its ``ctx_issue_eoj``. A pulse at a final ``done``, or at a suspended ``done`` that leaves the GEMM at the head, is an error, and so is a pulse in reset.

A first run is cut by a reset in mid-traffic, and two further runs go to completion, the last with a software write to an unused semaphore every few cycles, so that semaphore changes land during the polls of blocked waits.
A head wait whose counter has reached its target must issue within two polls.
In every cycle of every run, a blocked context must have a SEM_WAIT short of its target in that cycle or the one before, fetched and not in a failed job, among the three descriptors after its last record.
A fourth run also aborts, in one cycle in four, a context whose GEMM is suspended and neither held by the sequencer model nor offered for dispatch, because the random aborts alone reach that case on some seeds only.
In a fifth run the scheduler model decides from ``ctx_head_ready`` of two cycles before, as ``mar_sched`` does. In one cycle in sixteen it also aborts a context whose head has just become ready, so that the dispatch decided from that readiness meets the armed head.
The run fails unless a dispatch meets an armed head and the local pipeline drops its issue of one.
A sixth run dispatches in one cycle in eight, and moves the standby context as often, at three moves in four to a context whose head is ready or whose GEMM is suspended. In one cycle in four it aborts the context of a held standby job, and in one cycle in sixteen the context of a standby read in flight. The run fails unless a held standby job is aborted, a standby read is aborted and a descriptor whose standby job was dropped is retired as SW_ABORT.
The test fails if any of these cases is not reached: a suspend, a resume, a resume clear, a standby job, two jobs in the sequencer, a ``done`` ahead of an earlier dispatched job's, a resumed GEMM retired with an error or an abort, a failed record write, an abort of a running job, of a job not yet taken by the sequencer, of a suspended GEMM and of a SEM_WAIT, an ignored abort and a DMA abort.

A further run drives budget overruns, with the scheduler model deciding from ``ctx_head_ready`` of two cycles before.
In one cycle in four it overruns a context whose GEMM is suspended, when there is one, and otherwise in one cycle in 40 a context with a GEMM in the sequencer model (seven times in eight) or any context.
A context is left out while an abort of it is unresolved, and while a GEMM dispatched in that time has not reached the sequencer model, because the descriptor of its head is then not known from outside.
The sequencer model stops half of its jobs at an overrun and reports BUDGET_ABORT, and lets the other half run on as a finishing instance does, so they may still end suspended or OK.
The reference takes a GEMM that owes an overrun and ends suspended, or that is suspended at the overrun, as BUDGET_ABORT with the rest of its job SKIPPED, unless an ABORT reaches it first.
It checks that such a GEMM is not ready for dispatch from the cycle after the overrun, that it is dispatched again only on a decision from a view no later than the overrun's cycle, with ``ctx_overrun_owed`` high when the dispatch comes after that cycle, that no standby read starts for a context that owes an overrun, and that ``ctx_overrun_owed`` is never high without an owed GEMM.
The pool model drops a held standby job of such a context and discards its offers.
The run fails unless an overrun is ignored, stops a job in the sequencer, is followed by a suspended ``done`` and lands on a suspended GEMM, and unless a BUDGET_ABORT record is written.
Over all random runs, the test fails unless a suspended GEMM is retired at a ``done`` that an abort makes final, by its local issue as SW_ABORT and as BUDGET_ABORT, by the local issue of a GEMM with END_OF_JOB, and at a final ``done`` after a new dispatch.

Four directed sweeps follow on one context, with fixed DMA latencies (4 cycles for a fetch, 40 for a record).
Descriptor 0 is a GEMM with END_OF_JOB, a GEMM without it, a NOP with END_OF_JOB or a SEM_SIGNAL without it, and descriptor 1 is a GEMM with END_OF_JOB that is dispatched and runs while the record of descriptor 0 is written.
Each run makes one ABORT, one cycle later than the run before, from the doorbell until the cycle after the record response of descriptor 0, so every cycle from the retirement of descriptor 0 (its ``done``, or for a NOP or SEM_SIGNAL its record command) through its write response gets an ABORT.
The expected statuses follow the table of concurrent requests in the interface specification (Concurrent requests on one resource).
An ABORT in the dispatch cycle of descriptor 1 or later aborts descriptor 1. Before that dispatch, an ABORT in the record's life of an END_OF_JOB descriptor is ignored, and one in the record's life of a descriptor without END_OF_JOB aborts descriptor 1.
The SEM_SIGNAL must add one to its counter whether it is retired as OK or as SW_ABORT.
Each sweep must have descriptor 1 dispatched within the record's life, so that one ABORT lands in its dispatch cycle, and the test fails unless, behind an END_OF_JOB record, at least one ABORT is ignored before that dispatch and one hits descriptor 1 after it, and the SEM_SIGNAL is aborted in at least one run.

Two further sweeps race an ABORT with a dispatch.
In them the scheduler model dispatches from ``ctx_head_ready`` of two cycles before, as ``mar_sched`` does, and every GEMM runs for 20 cycles.
In the first, descriptor 0 is a GEMM with END_OF_JOB, and the next job, a GEMM with END_OF_JOB, is rung in the cycle after the ABORT.
In the second, one job of three GEMMs is rung at once, and descriptor 1 is dispatched while the record of descriptor 0 is written.
Each run makes one ABORT, one cycle later than the run before, until the ABORT lands after the last ``done``.
The ABORT must retire the first GEMM of its job whose ``done`` has not come by its cycle as SW_ABORT and the rest of the job as SKIPPED, and the next job must retire as OK.
Each sweep fails unless the raced GEMM is dispatched in the cycle of the ABORT, one cycle after it and two cycles after it in some run, and the second also needs three such runs within the record write of descriptor 0.

Two sweeps cover overruns on one context with descriptor 0 a GEMM without END_OF_JOB, descriptor 1 a NOP with END_OF_JOB and descriptor 2 the next job's GEMM.
The first run of descriptor 0 ends suspended after 20 cycles whatever overrun it meets, as in a finishing instance, and the scheduler model dispatches it again no earlier than 30 cycles later, from ``ctx_head_ready`` of two cycles before.
The sequencer model stops the second run at an overrun.
In the first sweep each run makes one overrun, one cycle later than the run before, from the doorbell until after the last ``done`` of descriptor 0.
An overrun from the first dispatch until before the last ``done`` must retire descriptor 0 as BUDGET_ABORT and descriptor 1 as SKIPPED, and otherwise both are OK, while descriptor 2 is always OK.
An overrun in the first run or at its suspended ``done`` must leave descriptor 0 without a second run.
A BUDGET_ABORT without a second run must pulse ``ctx_susp_retire`` once, after both the overrun and the suspended ``done``, and every other run must not pulse it.
The sweep fails unless overruns land before the dispatch, in the first run, at the suspended ``done``, in the suspended wait, 0, 1 and 2 cycles before a second dispatch decided earlier, in the second run and at its last ``done``, and unless some run retires descriptor 0 while it is suspended.
In the second sweep the overrun lands 10 cycles into the suspended wait and an ABORT from 6 cycles before it to 8 cycles after it.
An ABORT in or before the overrun's cycle must retire descriptor 0 as SW_ABORT, and a later one leaves it SW_ABORT or BUDGET_ABORT, with descriptor 1 SKIPPED or, after a BUDGET_ABORT, SW_ABORT.
Every run must pulse ``ctx_susp_retire`` once, after the earlier of the overrun and the ABORT.
The sweep fails unless a later ABORT gives each of the two outcomes.

Two more sweeps use the same descriptors without an overrun, with descriptor 0 first without and then with END_OF_JOB.
Each run makes one ABORT, one cycle later than the run before, from the doorbell until the cycle after the last ``done`` of descriptor 0.
An ABORT before that ``done`` must retire descriptor 0 as SW_ABORT, and a later one leaves it OK.
Descriptor 1 is SKIPPED behind an aborted descriptor 0 without END_OF_JOB and otherwise OK, except that an ABORT after the last ``done`` of a descriptor 0 without END_OF_JOB retires it as SW_ABORT. Descriptor 2 is always OK.
A descriptor 0 that ran once was suspended and not run again, so it must pulse ``ctx_susp_retire`` once, in the cycle of its suspended ``done`` if the ABORT came before that ``done``, and after the ABORT otherwise.
A descriptor 0 that was aborted before its dispatch, or that ran a second time, must not pulse it.
Each sweep fails unless ABORTs land before the dispatch, one or two cycles before a dispatch decided earlier (which then meets the armed head), in the first run, at its suspended ``done``, in the suspended wait, before a second dispatch decided earlier, in the second run and after the last ``done``.

The last sweep covers the re-poll of a wait.
Descriptor 0 is a SEM_WAIT with END_OF_JOB whose target is one above its semaphore, and descriptor 1 a GEMM with END_OF_JOB.
Each of 80 runs makes one software write that brings the semaphore to the target, one cycle later than the run before, and no other semaphore changes.
A wake-up lost in a poll is therefore never repaired by a later change, and the wait stays unissued until the wake-up limit fails the run.
The sweep fails unless at least one write lands in the compare stage of a poll that misses and one in its issue stage.

Four last sweeps check ``ctx_blocked`` against a SEM_WAIT whose counter a software write moves.
Descriptor 0 is a SEM_WAIT, or a NOP with the SEM_WAIT as descriptor 1, and a GEMM with END_OF_JOB follows.
Either the counter starts ``2^31 - 1`` above the target and the write brings it to the target, so the wait is reached throughout, or it starts ``2^31`` above the target (not reached) and the write brings it to ``2^31 - 1`` above.
Each of 70 runs makes the write one cycle later than the run before.
The context must not be blocked in a cycle in which the counter has reached the target and had reached it in the cycle before, and must be blocked in every cycle in which the counter has been short of the target for two cycles, from 12 cycles after the later of the wait's fetch response and the NOP's record command until the wait's record.
Once blocked, it must stay blocked until the counter reaches the target.
Each sweep fails unless the new counter value is first visible in the cycle before the wait is loaded as the head, in that cycle and in the cycle after, and the unreached sweeps fail unless the wait blocks in some run.

.. list-table:: Unit test results (shipped configuration, last run, random runs only)
   :header-rows: 1

   * - Seed
     - OK
     - DECODE_ERROR
     - DMA_ERROR
     - SKIPPED
     - Suspends
     - Resumed jobs
     - Standby jobs
     - Aborts (hit, ignored)
     - Dispatches with two jobs in flight
     - Jobs ended ahead of an earlier one
   * - 1
     - 353
     - 152
     - 26
     - 227
     - 484
     - 445
     - 72
     - 304 (173, 131)
     - 633
     - 158
   * - 2
     - 333
     - 139
     - 36
     - 240
     - 495
     - 453
     - 91
     - 354 (227, 127)
     - 621
     - 176
   * - 3
     - 316
     - 148
     - 27
     - 265
     - 529
     - 483
     - 95
     - 336 (192, 144)
     - 664
     - 163

The four sweeps run 93, 93, 70 and 70 times on every seed, with 45, 45, 41 and 41 ABORTs in the record's life, and 21 runs retire the SEM_SIGNAL as SW_ABORT.

.. list-table:: Suspended GEMMs retired in the random runs (shipped configuration, last run)
   :header-rows: 1

   * - Seed
     - At a ``done`` made final by an abort
     - Local issue as SW_ABORT
     - Local issue as BUDGET_ABORT
     - Local issues seen at their END_OF_JOB issue
     - Final ``done`` after a new dispatch (no pulse)
   * - 1
     - 22
     - 19
     - 22
     - 21
     - 302
   * - 2
     - 11
     - 31
     - 22
     - 15
     - 296
   * - 3
     - 19
     - 28
     - 23
     - 25
     - 321

On every seed the overrun sweep runs 108 times and retires descriptor 0 while it is suspended in 54 of them.
Each suspend and abort sweep also runs 108 times, with 21 ABORTs before the dispatch, 2 that meet a dispatch onto the armed head, 26 in the first run, 1 at the suspended ``done``, 27 in the suspended wait, 2 before a second dispatch decided earlier, 26 in the second run and 3 after the last ``done``.

Fetch errors are not injected on SEM_SIGNAL descriptors, because a lost signal could leave a waiter blocked for good and hang the test.
The producers of the test pay off every semaphore target that a wait has set ahead of the signals made so far, with a margin that grows with the debt, so that every wait can be released.
The abort check accepts any descriptor of the window that was already fetched when the abort came, because the issue of a local descriptor is not visible outside the unit.

Faults were planted one at a time in a copy of the RTL.
END_OF_JOB issued at dispatch, a dispatch without its resume point, aborts that arm only a suspended head, a standby job offered again without standby moving and an aborted GEMM retired with the status of its ``done`` were each detected on the release before the abort rule changed.
Removing the re-arm of a wait whose poll met a semaphore change was not detected by the random runs of seeds 1 and 2, because the next change of any semaphore polls the wait again well within the wake-up limit of the test.
The poll sweep was added for it, and mutant M37 keeps the re-arm only for two changes in a row.
An overrun ignored for a suspended GEMM, and an owed overrun dropped at a suspended ``done``, were each detected by the overrun run of seed 1.
Five faults of ``ctx_susp_retire`` were each detected by the testbench checks of seed 1 alone: its local-issue term dropped, its ``done`` term dropped, a pulse at every local issue, a pulse at every final ``done`` and the output delayed by a cycle.
The pulse at every final ``done`` also fails an assertion in ``mar_cmd`` and the ``prove`` task.
