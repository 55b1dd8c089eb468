Scheduler microarchitecture
===========================

``mar_sched`` turns a change of the ready set into a decision two cycles later, under every discipline and for any number of arrivals in one cycle.
The fixed-priority and rate-monotonic orders are kept in sorted shift arrays, and under EDF every context's deadline is registered in the first stage and compared with every other in the second.
The unit also owns the time base, the held absolute deadlines, the release chains of periodic contexts, the dispatch handshake to ``mar_cmd``, the preemption request to ``mar_seq``, the standby choice and the budget counter.

The unit is split into five modules and a shared find-first.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``mar_sched``
     - Input registers, time base, job arrivals and held deadlines, dispatch, preemption request, standby choice and the reference checks.
   * - ``mar_sched_release``
     - Release chains, the release queue and the chain half of the standby choice.
   * - ``mar_sched_order``
     - Maintenance pipe and the fixed-priority and rate-monotonic arrays, two ``mar_sched_queue`` instances.
   * - ``mar_sched_decide``
     - The two decision stages.
   * - ``mar_sched_budget``
     - Budget counter, budget RAM and the error pulses.
   * - ``mar_sched_first``
     - Tree of pairs that picks the lowest hit entry, with the entry type as a parameter. It serves the two array find-firsts of the first decision stage and the slot 0 search of the maintenance (see `Maintenance`_).

``mar_sched_queue`` is the sorted shift array with one comparator per entry described in "A Configurable Hardware Scheduler (CHS) for Real-Time Systems", section "CHS Architecture (2)".

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``ctx_cfg``, ``sched_discipline``, ``engine_enable``, ``prescaler``
     - in
     - Context table and global registers from ``mar_regs``.
   * - ``time_wr_valid``, ``time_wr_value``, ``time_now``
     - in, in, out
     - Time base write and value.
   * - ``ctx_pending``, ``ctx_queued``, ``ctx_head_ready``, ``ctx_blocked``
     - in
     - Work state per context from ``mar_cmd``. ``ctx_pending`` covers every descriptor until its record, and ``ctx_queued`` only those not yet issued.
   * - ``ctx_follow``
     - in
     - A descriptor is pending behind the one at the context's issue index, registered in ``mar_cmd``.
   * - ``ctx_pend_valid``, ``ctx_pend_time``
     - in
     - The time base value at which the descriptor after the context's issue index became pending, from ``mar_cmd``.
   * - ``dispatch_valid``, ``dispatch_ready``, ``dispatch_ctx``, ``dispatch_hold``
     - out, in, out, in
     - Dispatch handshake to ``mar_cmd``.
   * - ``seq_free``
     - in
     - No job holds the tile channel, and a sequencer instance can take the next job.
   * - ``retire_valid``, ``retire_ctx``, ``retire_end_of_job``
     - in
     - Record responses from ``mar_cmd``. An END_OF_JOB record ends the held deadline.
   * - ``ctx_susp_retire``
     - in
     - Per context, ``mar_cmd`` retires a suspended GEMM without a final done of the pool, which ends its job.
   * - ``job_stop``
     - in
     - The running GEMM has left the tile channel and starts no further tile. It may still drain.
   * - ``job_start_valid``, ``job_start_ctx``
     - in
     - The first tile of a dispatched job, new or resumed, starts in this cycle. Its budget count and deadline check begin here.
   * - ``job_done_valid``, ``job_done_ctx``, ``job_suspended``
     - in
     - A sequencer has finished the job of a context, at most one in a cycle. It ends the drain of a stopped job. ``job_suspended`` marks the done of a job that a preemption suspended with tiles left.
   * - ``ctx_issue_eoj``
     - in
     - Per context, ``mar_cmd`` issued a descriptor with END_OF_JOB, which moves a release chain on.
   * - ``ctx_release_ok``
     - out
     - Per context, the head job may start. Low for a periodic job before its release.
   * - ``preempt_req``
     - out
     - A ready context has a strictly lower key than the running one. Held until the registered ``job_stop``.
   * - ``tile_boundary``
     - in
     - Not used. ``mar_seq`` stops at its own tile boundaries.
   * - ``lead_time``
     - in
     - LEAD_TIME in time-base ticks.
   * - ``standby_valid``, ``standby_ctx``, ``standby_preempt``
     - out
     - The context whose first tile should be loaded next, and whether it would preempt the running job (see `Standby`_).
   * - ``deadline_passed``, ``ctx_running``, ``ctx_ready``, ``release_armed``
     - out
     - Status. ``release_armed`` is set while a pending periodic job waits for its release.
   * - ``overrun_err``, ``deadline_err``
     - out
     - Error pulses for ERR_STATUS.
   * - ``decision_valid``, ``decision_none``, ``decision_ctx``
     - out
     - Trace of every decision.

Input registers
---------------

Every input except ``ctx_pending``, ``ctx_queued`` and ``ctx_issue_eoj`` is registered before it reaches the decision logic, because the unit constraints give the ports 30% of the period.
``ctx_pending`` and ``ctx_queued`` are taken as they arrive, so that a doorbell is decided two cycles after ``mar_cmd`` sees the new producer index.
The ready set, the release queue and ``release_armed`` use ``ctx_queued`` ANDed with the ENABLE bit at the port, and job arrivals and held deadlines use ``ctx_pending``.
``ctx_issue_eoj`` masks the pending bit of its context in the same cycle when the context runs a release chain whose next release has not come (see `Release chains`_).
Both enter the decision only in the masks after the key compares (see `Decision`_).
The ENABLE bits are also read at the port, but only to select their maintenance update a cycle early (see `Maintenance`_).
``ctx_pend_time`` and ``ctx_pend_valid`` are registered like the other inputs.
PERIOD and the time base write are read at the port by the release compare that is made a cycle ahead, whose result is registered.

A change of any other input therefore reaches the decision one cycle later.
``job_stop`` is registered too, so the running context is cleared one cycle after its job stops.

Static orders
-------------

Each of the fixed-priority and rate-monotonic arrays holds up to NUM_CTX entries of key and context ID, best first, ordered by key and then by lower ID.
Every entry compares its key with the incoming key, so an insert finds its slot in one cycle.
A remove by ID closes the gap in the same cycle, and an insert and a remove of the same ID re-key that context.

.. list-table::
   :header-rows: 1

   * - Array
     - Key
     - Members
   * - fixed priority
     - PRIORITY (8 bits)
     - enabled contexts
   * - rate monotonic
     - PERIOD (32 bits)
     - enabled contexts
   * - release (in ``mar_sched_release``)
     - release time (TIME_W bits, wrap-safe)
     - periodic contexts whose next release is still to come

The ready bit of an entry is looked up by its ID from the ready vector of the current cycle, so a doorbell, a block or a dispatch changes the order in force without touching the arrays.
A context is ready when it is enabled, has pending descriptors not yet issued (``ctx_queued``), is not blocked, is not running and, if it runs a release chain, its job has been released.
A context whose stopped job is still draining is ready under the same conditions (see `Dispatch`_).

Maintenance
~~~~~~~~~~~

One context is updated per cycle, in both arrays together.
The update is a three-stage pipe: select, fetch and apply.
Select picks the lowest context whose ENABLE, PRIORITY or PERIOD differs from the copy taken at its last update.
Fetch reads its configuration and updates the copies.
Apply removes the context from both arrays and inserts it again if it is enabled.
An ENABLE write is selected from the port, so its update is applied a cycle sooner.

A context is moving from the first cycle in which its registered ENABLE, PRIORITY or PERIOD differs from its copy until its update has been applied, which is three cycles later when nothing else waits for the select.
The entries of a moving context may hold old keys, so the first decision stage leaves them out of both find-firsts and reads the keys of the context from the configuration registers instead.
Three slots carry them, one per place a moving context can be:

.. list-table::
   :header-rows: 1

   * - Slot
     - Context
   * - 0
     - The lowest context whose registers differ from its copy and which is in neither the select nor the apply stage, found by a tree over the contexts
   * - 1
     - The context in the select stage
   * - 2
     - The context in the apply stage

Each slot registers its context number and the key of the discipline in force beside the array picks, and the second stage compares the array pick and the ready slots by key and then by context number (see `Decision`_).
So a key write, an ENABLE write and a discipline switch, in any order and in any cycle before a doorbell, never delay its decision.
Register writes on AXI4-Lite come at least two cycles apart, so slot 0 is always free for the next changed context.
Only when two contexts change in the same or consecutive cycles, which the register port cannot produce, does a second one wait for the select, and decisions are then held while it is ready.
EDF decisions are never held back, because the EDF keys are not kept in an array.

Jobs and deadlines
------------------

A job becomes its context's head job when ``ctx_pending`` rises, or, while the context stays pending, when ``ctx_issue_eoj`` of the job before it is seen.
The time base of that cycle is kept per context in ``head_time_q``, which for a release chain takes in the next cycle the time at which the next job's first descriptor became pending, registered from ``ctx_pend_time`` in the issue cycle.
The job arrives for its key when ``ctx_pending`` rises, or two cycles after the ``ctx_issue_eoj``, when the release chain has moved on.
If nothing is queued behind the END_OF_JOB at that point, ``head_gap_q`` is set, and the job arrives when ``ctx_queued`` rises, which is its doorbell.
A descriptor rung while the context is still pending in the middle of a job is not an arrival, so the job keeps its key and deadline until the context runs out of pending descriptors.
Its start is kept per context in ``start_q``.

.. list-table::
   :header-rows: 1

   * - Job
     - Start
   * - of a release chain
     - its release time
   * - rung into an idle periodic context a period or more after its release time
     - the time base at the doorbell, where the chain restarts
   * - queued behind another job of a periodic context, with its first descriptor pending a period or more after its release time
     - the time at which that descriptor became pending, where the chain restarts
   * - queued behind another job of an aperiodic context
     - ``head_time_q``, the time base when the previous END_OF_JOB issued
   * - rung into an aperiodic context after the previous END_OF_JOB issued, before its record
     - the time base at the doorbell
   * - rung into an idle aperiodic context
     - the time base at the doorbell

The EDF key is the start plus DEADLINE.
The held deadline, which drives ``deadline_passed`` and ``deadline_err``, takes the same start, but only once the record of the previous job's END_OF_JOB descriptor has been seen, which can follow many cycles later.
Until then the previous job's held deadline stays in force.
``deadline_passed[c]`` is set while context c has a job open and its held deadline is before the time base, three cycles after the arrival at the earliest.
The held deadline of the next job reaches ``passed_q`` three cycles after the registered record of the previous END_OF_JOB, but ``mar_cmd`` can grant the next record of the context in the cycle after that record's response, and reads ``deadline_passed`` one cycle later.
For those three cycles ``deadline_passed[c]`` is therefore taken from the next job's ``start_q`` plus DEADLINE, compared with the time base in one carry-save sum, so the first record of the next job carries DEADLINE_MISS by its own deadline.
The next job has arrived by then, two cycles after the END_OF_JOB issue, while the record takes longer. The head job's EDF key would not serve, because a job of local descriptors can issue its own END_OF_JOB before that record and so move the chain and the key on.

Release chains
--------------

A periodic context (enabled, with PERIODIC) starts its chain when its first job arrives.
That job is released at once, and its release time is the time base at the arrival.
Each ``ctx_issue_eoj`` of the context moves the release on by the PERIOD in force in the issue cycle, so the next job is released at ``r(n+1) = r(n) + PERIOD``.
Clearing ENABLE or PERIODIC stops the chain, and the next job starts a new one.

A job rung into an idle periodic context at or after ``r + PERIOD``, where r is its own release time, restarts the chain as a first job does (``overdue`` in ``mar_sched_release``).
A job queued behind the head job is judged from the time its first descriptor became pending.
``mar_cmd`` gives that time as ``ctx_pend_time`` in the END_OF_JOB issue cycle (see the pending times of ``uarch_cmd.rst``), and the scheduler registers it.
In the next cycle the chain holds the job's own release time r, and ``pend_late`` registers the compare of the pending time with ``r + PERIOD``, or of the time base for a job rung in that cycle.
When the job arrives, two cycles after the issue, a late one restarts the chain at its pending time, and its key and held deadline start there.
Its released bit is set at once unless a time base write has since moved the time base back before that time.
A job rung two cycles after the issue or later arrives at its doorbell and is judged as in an idle context.
The registered terms of the restart are formed ahead of ``overdue``, so the compare still meets them in one gate.
That compare of the time base with ``r + PERIOD`` is made in carry-save form, because its result steers the chain start and the key of an arrival in the same cycle.
So a context that pauses for many periods does not release a burst of jobs whose deadlines have passed.
A job that is rung earlier keeps its release time and is ready as soon as it is pending.

From the cycle of its END_OF_JOB issue a chain stands for its next job.
Whether that job's release has come in the issue cycle is given by ``next_due``, the compare of the time base with ``r + PERIOD`` from the registered time base, release time and PERIOD.
In carry-save form, a - b - p is formed as s + 2k + 2 from the sum s and carry k of a, ~b and ~p, which costs one row of full adders ahead of a single adder, so the bit settles before ``ctx_issue_eoj`` arrives.
A time base or PERIOD write reaches the compare from its register in the next cycle, and no port reaches it directly.
The issue port then masks the context's pending bit only when ``next_due`` is low, and the released bit takes ``next_due`` at the issue.
A chain whose next release has come by the issue cycle, also in that very cycle or many periods before, therefore stays released and in the ready set without a gap.
A chain whose next release is still to come leaves the ready set in the issue cycle and is released by its release check like any other.
An assertion checks that ``next_due`` always equals the plain compare of the time base with ``r + PERIOD``.

Each chain compares its own release time with the time base, and a chain whose release has come sets its released bit in the next cycle.
So every release due on one tick sets its ready bit in the same cycle.
No decision is taken with a chain whose head job is not released.
Only chains whose release is still to come are compared.
They lie within one PERIOD of the time base while the time base moves forward, so their release times are always in one half of the wrap.

The release queue holds the same chains sorted by release time, for the standby choice.
It is kept by its own select, fetch and apply pipe, one context per cycle, and an entry takes part in the order once its context is pending and its key has been inserted.
The insert position is found from the registered part of the live mask alone, which keeps the ``ctx_queued`` port off the compare of every entry. The registered part falls a cycle after the pending bit, so the only entry it keeps beyond the live mask is one whose job ended in that cycle, with the key it held while it was live.

``ctx_release_ok`` is the released bit, or set for a context without a chain.
``mar_cmd`` holds local descriptors of a context whose job is not released, so a chain of NOP or semaphore descriptors keeps to its releases as well.

Decision
--------

The decision takes two cycles under every discipline.
In the first cycle, each static array gives its first ready entry among contexts that are not moving, the three slots register the keys of the moving contexts (see `Maintenance`_), and under EDF the key of every context (start plus DEADLINE) is summed into ``key_q`` and the ready set into ``ready_q``.
In the second cycle every pair of registered keys is compared once (496 compares at 32 contexts), the lower context winning a tie, and the ready context that beats every other ready one is chosen.
Under fixed priority and rate monotonic the second cycle compares the array pick of the discipline and the slots whose context is ready, in six pairs, by key and then by context number.
The pick and the slots always name different contexts, because the find-firsts leave the moving contexts out.
The discipline then selects the result.
The compare of a with b is the sign of a + ~b, which folds the context-number tie-break into the sum, so no equality test follows it.

The start of a context in the first stage is its ``start_q``, or the start it would take if it arrived in this cycle, when it was not pending in the cycle before, its previous job's END_OF_JOB has just moved it on, or it waits in ``head_gap_q`` for its next job.
Both are formed from registers, so every arrival of a cycle, however many there are, takes part at once, and ``ctx_pending`` and ``ctx_queued`` enter only the registered ready set.
The sum with a chain's release time and the sum with any other start are formed side by side, and the release-time one is selected last, because its select waits for the overdue compare of the chain (see `Release chains`_).
Only ready contexts take part, and a ready context always has a live key, so the key of an ended job is never compared.

A decision is started in every cycle in which the ready set, the discipline, a DEADLINE, a key of the running context or an arrival changes.
Under fixed priority and rate monotonic a decision is also started in every cycle in which a ready context is moving, and in the cycle after, because a key written back to its old value while the entry moves leaves the context settled with a key that the previous view did not have.
``decision_valid`` is asserted two cycles later with ``decision_ctx`` or ``decision_none``, reflecting the ready set and keys of the cycle in which it started.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles to ``decision_valid``
   * - ``ctx_queued`` changes
     - 2
   * - A release: the first cycle in which the time base is not before the release time
     - 3
   * - Any registered input changes
     - 3
   * - PRIORITY, PERIOD or ENABLE of a ready context changes, fixed priority or rate monotonic
     - 3

A key write to the running context and a new job of the running context also start a decision, so that the preemption compare sees the new running key.

Dispatch
--------

The running context is the one whose job holds the tile channel.
It runs from the dispatch handshake until the registered ``job_stop``, which ``mar_seq_dual`` raises when the job will start no further tile.
The job then drains in its sequencer instance (the tiles in the array, post-processing and stores) until the registered ``job_done_valid`` for its context, and the next job can be dispatched meanwhile.
A draining context stays in the ready set and takes part in every decision, whether its job was suspended or completed, so a worse context is never dispatched ahead of it.
The exception is a job that stopped while ``preempt_req`` was low, which therefore completes, and whose context has no descriptor behind it (``ctx_follow`` low).
Its pending bit is masked until the done, because nothing of the context is left to dispatch, and the next context is dispatched during the drain.
``mar_cmd`` cannot dispatch it again before the done, so while the decided context is draining no dispatch is made.
Its drain bit clears in the cycle after the registered done, and the dispatch follows with no new decision, three cycles after ``job_done_valid`` when ``ctx_head_ready`` is already high.
In this release ``mar_seq_dual`` holds one sequencer instance, so ``job_stop`` and the done come in the same cycle and no job drains while another runs.

``dispatch_valid`` is raised with the last decided context when CTRL.ENABLE is set, ``dispatch_hold`` is low, the registered ``seq_free`` is high, no context runs, no decision is in flight, and the decided context is still ready, is not draining and has ``ctx_head_ready``.
It is held with a stable ``dispatch_ctx`` until ``dispatch_ready``.
No dispatch is made in a cycle in which a context has just stopped running, because the decision in hand was taken without that context.
Its context usually still has a descriptor pending, so it is ready again, and the decision that follows from the change of the ready set includes it.
The done of a draining context does not change the ready set, so the decision in hand stays valid across it.

A suspended job is therefore resumed only after its done, which comes after its resume point has been written.
A completed job with more work pending is dispatched again after its done when it is still the best ready context, and the array waits for it meanwhile.
A draining context is never the running context of a preemption compare, so no request is raised against it.
It can be the best ready context of a decision while another job runs, and then preempts that job, and is dispatched after its done.

Preemption
----------

``preempt_req`` is raised with a decision whose best ready context has a key strictly lower than the running context's key under the discipline in force.
It is asserted in the same cycle as the ``decision_valid`` that names the preemptor, and held until the job stops.
The compare is made in the second decision stage, beside the candidate compares, so no stage is added.

.. list-table::
   :header-rows: 1

   * - Discipline
     - Best key (first stage)
     - Running key (first stage)
     - Second stage
   * - fixed priority
     - PRIORITY of the first ready entry of the array
     - PRIORITY of the running context
     - 8-bit less-than
   * - rate monotonic
     - PERIOD of the first ready entry of the array
     - PERIOD of the running context
     - 32-bit less-than
   * - earliest deadline
     - ``key_q`` of every context, as for the decision
     - start plus DEADLINE of the running job
     - each ready key against the running deadline, ORed

Under EDF, any ready key before the running deadline means that the earliest one is before it, so the result does not wait for the pairwise compare.
Equal keys never preempt, whatever the context numbers.

The view of a decision counts as running when a context runs and the registered ``job_stop`` is low.
The request is set only if the job still runs when the decision completes, so a preemptor that arrives in the cycle of the registered stop, or later, does not raise it, and it is decided for the next dispatch instead.
A DISCIPLINE write while a job runs reaches the decision three cycles after the write, and can raise the request.
The preempted context keeps its pending descriptor and is a candidate again once ``ctx_running`` falls.

Standby
-------

``standby_valid`` and ``standby_ctx`` name the context whose first tile the sequencer pool should load next, while a job runs.
``standby_preempt`` is set when that context is a would-be preemptor, and clear when it is the plain next job.
The choice is made in this order:

#. The last decided context, if it is still ready and its decision found it strictly better than the running job. It preempts at once.
#. The first chain in release order whose release r is due within the lead time (r - now <= LEAD_TIME, compared wrap-safe against ``now + LEAD_TIME``), whose job is pending, and whose next job's key is strictly lower than the running context's key (PRIORITY, PERIOD, or r + DEADLINE against the running deadline).
#. The last decided context, if it is still ready. It is the best ready context other than the running one, and ``standby_preempt`` is clear.

Otherwise, and while no job runs, ``standby_valid`` is low.
A draining context is never named, in any of the three cases, because the next GEMM of a context may not load before the stores of its previous GEMM have completed.
When the decided context is draining, the standby is therefore a chain that would preempt, or none.
A standby that stops qualifying is no longer named.
A loaded standby stays named for as long as it qualifies.

The chain half takes two cycles in ``mar_sched_release``.
In the first cycle every chain forms its eligibility bit, using the time base and LEAD_TIME of the cycle before and the running keys of the cycle before, which are registered for the preemption compare.
The running context must have run in both cycles.
Under EDF the bit compares r + DEADLINE with the running deadline in carry-save form, with one adder.
In the second cycle the release queue is scanned for its first eligible entry, and the result is registered.
``mar_sched`` then registers the final choice, so the chain half reflects the state of three cycles before, and the two decided cases the decision of one cycle before.
A context that is re-keyed or rung takes part in the chain half once its queue entry is in place, a few cycles later.

Budget and deadline errors
--------------------------

The budget charges the job whose tiles are in the array.
A job is charged from the registered ``job_start_valid`` of its first tile after a dispatch until the next ``job_start_valid`` of another job, or until its own registered final done or registered ``ctx_susp_retire`` when no other job starts first.
So the previous job is charged up to the cycle in which the next one starts, including its own last tile and drain.
A suspended done ends no charge, because the job has not finished. A suspended job that ``mar_cmd`` retires as SW_ABORT or BUDGET_ABORT, through its local pipeline or at a suspended done that an ABORT makes final, has finished at that retirement, so its charge ends there and the next job of its context arrives new. A preempted job is therefore charged through its drain until its preemptor's first tile starts, and when no other first tile starts before its own next one, its count runs on without a break.
The count is saved per context in a 1R1W RAM when the charge ends and read at the next dispatch of the same context, so the count covers the whole job across preemptions.
It restarts at zero for a new job, that is when the context's next job arrives, also when the arrival falls in the cycle of the dispatch or of the start.
A job stays new until its first tile starts, because a dispatch can end without a tile (a preemption, an abort or a failed load before the first tile), and the RAM word of its context then still holds an earlier job's count.
``overrun_err`` pulses once when the count passes a nonzero BUDGET, also when a resumed job starts exactly at BUDGET.
``deadline_err`` pulses once per charge when the charged job's held deadline has passed while the job still runs, from its first tile start until the registered ``job_stop``.
A job that has stopped and only finishes its last tiles and stores is still charged, but its deadline passing raises no error, because it no longer runs. Its record carries DEADLINE_MISS.

An assertion checks that every first tile start follows a dispatch.
With one sequencer instance, ``mar_top`` reports the first tile that starts after a dispatch, which belongs to the dispatched job.

Time base
---------

The time base is a TIME_W-bit counter that advances every PRESCALER+1 cycles.
The prescaler counts down from PRESCALER and the time base advances when it reaches zero, so a new PRESCALER value takes effect at the next advance.
A write through ``time_wr_valid`` loads the time base and reloads the prescaler.
Held deadlines and release times keep their values across a write.

Keys are compared wrap-safe, which is correct while all live keys lie within half the wrap of the time base.
Software must keep the start of every pending job within that window when it writes the time base.

Timing
------

``syn/sched/config.mk`` synthesizes ``mar_sched`` alone with the full configuration in the ASAP7 flow, and the netlist is timed before placement at the slow corner with ideal clocks and ``syn/constraint.sdc`` (1.876 ns, 30% of the period as input and output delay).

.. list-table::
   :header-rows: 1

   * - Figure
     - Trees only
     - With the dispatch wait and the key arrival of chains
   * - Cells
     - 244,182
     - 251,760
   * - Area
     - 30,163 um2
     - 31,163 um2
   * - Worst setup slack
     - 62 ps
     - 40 ps
   * - Total negative slack
     - 0 ps
     - 0 ps
   * - Worst hold slack
     - 19 ps (9 ps on the removal check of ``rst_n``)
     - 19 ps (9 ps on the removal check of ``rst_n``)

In both runs the three worst paths run from ``ctx_pending`` through the ``live`` mask of the release queue into the insert position of its key registers.
The paths through the find-firsts of the first decision stage into ``cand_base_q`` and ``cand_off_q`` are no longer among the three worst.
Every find-first there is a tree over the array entries, and ``ctx_pending`` enters each entry only through its own lookup, ANDed with a mask formed from registers.
The earlier form, with each find-first written as a chain of overrides, missed the period by 63 ps on the EDF array head.
The drain bits were added after the second run. Both runs predate the EDF decision without its array and groups, the standby choice and the budget charge from the first tile start, and that version has no figure, because its runs of ``make synth-sched`` did not finish. The second, on the version with the budget kept new until the first tile start, was still in the ABC mapping after 80 minutes on a machine at a load average of 35 to 45.

The version with registered EDF keys, whose all-pairs compare is described under `Decision`_, meets the slow corner in ``make synth-sched`` with +75.31 ps worst setup slack, 0 ps total negative slack and 254,267 cells. Its three worst paths again run from ``ctx_pending`` through the ``live`` mask of the release queue into its entry registers, and no decision path is among them. The version before it, which formed the keys inside the first-stage compares, missed by 471.45 ps on a path from a PERIOD register into ``cand_base_q``.

The moving-context slots were added after that run and have no synthesis figure.
They add a tree over the contexts from registers to the slot registers in the first stage, the moving mask ahead of the lookups of the find-firsts on their register side, and six compares of key and context number in the second stage beside the EDF compares.

On commit 53b2f1f ``make synth-sched`` missed the slow corner by 237.98 ps with 266,156 cells, on the one-cycle look-ahead of ``next_due`` from ``time_wr_valid`` through the next time base value, an adder and the wrap-safe compare, and ``make synth`` missed by 13.20 ps inside the scheduler from a PERIOD register into the release time.
With ``next_due`` formed from registers in carry-save form, the release queue ordered by the registered live mask and the EDF standby compare in carry-save form, ``make synth-sched`` meets with +16.35 ps at 256,847 cells, and the linked ``make synth`` with the same figure, on the time base into the EDF head key of ``mar_sched_decide``.
The charge end of ``mar_sched_budget`` has +1,217.61 ps or more from the registered ``ctx_susp_retire``.

Placement and routing were not run.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Decision equals an independent reference, two cycles after its view
     - ``test-sched``, assertions in ``mar_sched``, ``formal-sched-bmc``
   * - No ID twice, entries form a prefix, live entries sorted
     - assertions in ``mar_sched_queue``, ``formal-sched-bmc``
   * - Array membership and keys match the maintenance copies
     - assertions in ``mar_sched``, ``formal-sched-bmc``
   * - Every moving context is held by a slot or holds decisions back, and exactly one static candidate wins the second stage
     - assertions in ``mar_sched_order`` and ``mar_sched_decide``, ``formal-sched-bmc``
   * - A chained context is never released before its release time
     - ``formal-sched-bmc``, ``test-sched`` (``ctx_release_ok`` against a model of the chains)
   * - 32 contexts pending in one cycle under each discipline, decision after two cycles
     - ``test-sched``
   * - A doorbell every other cycle to all 32 contexts with distinct deadlines, each decided two cycles later, under each discipline
     - ``test-sched``
   * - A PRIORITY or PERIOD write 0, 1, 2 and 3 cycles before the written context's own doorbell that makes it the best, under fixed priority and rate monotonic, and with a switch from each discipline to a static one in the same window: the doorbell is decided two cycles later and the written context is named within 4 cycles
     - ``test-sched`` (directed, 24 cases, fails when a moving entry holds the decision back)
   * - 16 chains released on one tick while the other 16 contexts are rung across that tick, under EDF and fixed priority
     - ``test-sched``
   * - Jobs of chains rung after their release, decided in order of release plus DEADLINE
     - ``test-sched``
   * - Time base near the 48-bit wrap with deadlines on both sides
     - ``test-sched``
   * - Jobs end and the time base moves by half the wrap, then new jobs arrive
     - ``test-sched``
   * - Random traffic with chains, end-of-job issues, job ends, configuration writes at most every other cycle and time base writes, with the decision latency checked
     - ``test-sched``
   * - Overrun when a job resumes with its count exactly at BUDGET
     - ``test-sched`` (random traffic)
   * - ``preempt_req`` rises only with a decision whose view had a strictly better ready context, is set by every such decision while the job runs, and falls only at the stop
     - ``test-sched`` (against the reference, every cycle), assertions in ``mar_sched``, ``formal-sched-bmc``
   * - A strictly better context that stays ready for 24 cycles while a job runs has raised ``preempt_req``
     - ``test-sched``
   * - Ties of PRIORITY and of absolute deadline with lower and higher context numbers do not preempt, and a deadline before the 48-bit wrap preempts one after it
     - ``test-sched``
   * - A switch from fixed priority to rate monotonic while a job runs raises ``preempt_req`` three cycles after the write
     - ``test-sched``
   * - A better context rung from three cycles before to one cycle after the stop, preempting only when rung at least one cycle before ``job_stop``, and dispatched next in every case
     - ``test-sched``
   * - Random traffic in which ``mar_seq`` ends the job one to six cycles after ``preempt_req``, with a suspended done when tiles were left and the budget count carried across the suspension
     - ``test-sched``
   * - Random traffic with two sequencer instances, in which a stopped job drains for 0 to 80 cycles with its ``ctx_head_ready`` low, ends with one done in a cycle, the next job is dispatched during the drain, every dispatch names the best ready context of two cycles before, draining contexts included, also with the running context of the cycle after, and no draining context is dispatched or named as the standby
     - ``test-sched``
   * - A preemptor dispatched while the suspended job drains, and no dispatch while a completed job with more work pending drains as the best ready context, which is dispatched again within 4 cycles of its done
     - ``test-sched``
   * - A preempted context still draining when its preemptor ends its only job, with a worse context ready: the worse one is not dispatched, the drained one is dispatched within 4 cycles of its done, and it is not named as the standby while the preemptor runs
     - ``test-sched`` (directed, fails when a draining context is left out of the ready set)
   * - A draining chain whose next job is pending and already released, with a worse context ready, is dispatched next when its done and END_OF_JOB issue come, and the worse one is not dispatched
     - ``test-sched`` (directed)
   * - A chain whose next release has come 5 ticks before its END_OF_JOB issue, or in the issue cycle itself (also with PRESCALER 2 and across the 48-bit wrap), or after a PERIOD write 1 or 3 cycles before the issue, stays in the ready set and in every decision, while a second chain issuing in the same cycle with its next release far off leaves the ready set. With the next release 1, 3 or 25 ticks after the issue, also in the last cycle of a tick with PRESCALER 1 and 2, the chain leaves the ready set and is named within 4 cycles of its release. Decisions are taken in every cycle around the issue
     - ``test-sched`` (directed, fails when the chain leaves the ready set at an issue after its next release)
   * - A chain whose END_OF_JOB issues in the cycle after its first doorbell stays in the ready set with PERIOD 0 and 1, and leaves it with PERIOD 2 until a cycle after the issue
     - ``test-sched`` (directed)
   * - Under EDF, a chain whose END_OF_JOB has issued is keyed by its next release and does not preempt a job whose deadline lies between its old and new deadlines, while ``deadline_passed`` of the old job holds until its record
     - ``test-sched``
   * - ``standby_valid``, ``standby_ctx`` and ``standby_preempt`` equal a reference built from the decisions and a model of the release queue
     - ``test-sched`` (the chain half waived for 12 cycles after a queued context is re-keyed, rung or made periodic)
   * - A worse ready context is named as the plain next job, then the first chain in release order that would preempt, named LEAD_TIME ticks (246 to 252 cycles at 250) before its release and kept named after it is released
     - ``test-sched``
   * - Under EDF, the END_OF_JOB issues of two chains whose releases have passed and a doorbell of a third context in one cycle, and the doorbell two cycles later with their key arrivals, each decided two cycles after every change of the ready set
     - ``test-sched``
   * - A periodic job rung within a period of its release keeps it and passes its deadline, and one rung a period late restarts the chain and meets its deadline
     - ``test-sched``
   * - An aperiodic job queued behind another is keyed and timed from the END_OF_JOB issue of that job, not its record
     - ``test-sched``
   * - A descriptor rung while the issued one before it in the same job waits for its record keeps the job's deadline, and a job rung while the END_OF_JOB before it waits for its record is timed from its doorbell
     - ``test-sched`` (directed, fails when an issued descriptor no longer counts as pending)
   * - A chain whose END_OF_JOB issues while its next release is still to come is not named by the decision that a doorbell starts in the same cycle, and its ``ctx_release_ok`` is low in the cycle after
     - ``test-sched``
   * - A job whose first tile starts 20 cycles after its dispatch passes a BUDGET of 10 about 10 cycles after the start, and a job is charged until the next start or its own end, at its final done or at the retirement of its suspended GEMM
     - ``test-sched`` (directed, and every overrun of the random traffic against a model of the charge)
   * - A job preempted 10 cycles after its first tile, with a suspended done 30 cycles before its preemptor's first tile, passes a BUDGET of 100 when the cycles up to that tile and from its own resumed tile add up to 100. With a BUDGET between those charged cycles and the wall time it does not pass. When the preemptor ends without a tile, the job passes 100 cycles after its first tile, the wait included
     - ``test-sched`` (directed, fails when a suspended done ends the charge or when the resumed count is not the running one)
   * - A job preempted 10 cycles after its first tile, whose suspended GEMM ``mar_cmd`` retires 60 or 61 cycles after that tile, either with its suspended done or later through the local issue, while its preemptor starts a tile only 100 cycles after it. With a BUDGET of 60 it passes exactly at the retirement when 61 cycles were charged, and never when 60 were, although the wall time passes 60. The pulse is expected BUDGET + 1 cycles after the edge that takes the first tile start
     - ``test-sched`` (directed, 4 cases, the two with 60 cycles fail when the retirement does not end the charge)
   * - After such a retirement 36 cycles after the first tile, a new job of the same context rung 6 cycles later, or a next job that arrives with the END_OF_JOB issue of the retired GEMM, both before the preemptor's first tile 70 cycles after the first. The new job passes a BUDGET of 50 exactly 51 cycles after its own first tile and not before
     - ``test-sched`` (directed, 2 cases, fail when the retired job stays charged, so that the new job starts from the cycles between its arrival and the preemptor's tile)
   * - A suspended context other than the charged one is retired while the charged job waits for its preemptor's tile. The charge goes on, and the charged job passes a BUDGET of 100 when its cycles before that tile and after its resumed tile add up to 101
     - ``test-sched`` (directed, fails when any retirement ends the charge, passes on a budget counter that ignores retirements)
   * - Random traffic in which a quarter of the suspended jobs is retired at the suspended done and another quarter 1 to 30 cycles after it unless dispatched again first, at most one of the later retirements in a cycle and none of a context offered for dispatch in that cycle, half of them with an END_OF_JOB issue. Every overrun is checked against the model of the charge
     - ``test-sched`` (prints the retirements and how many ended a charge, at least 10 such per run)
   * - A job stopped by a preemption before its first tile, with an earlier job's count of 40 in its RAM word, passes a BUDGET of 10 about 10 cycles after its first tile starts at the next dispatch
     - ``test-sched`` (directed, fails when the job is taken as started at its first dispatch)
   * - In the cycles after the last record of a job, ``deadline_passed`` gives the deadline of the next job, met and passed
     - ``test-sched`` (directed, fails when the held deadline of the ended job is kept until ``passed_q`` moves)
   * - A running job that passes its deadline pulses ``deadline_err`` once, and a stopped job whose deadline passes while it finishes pulses nothing
     - ``test-sched`` (directed, fails when the check lasts for the whole charge)
   * - Random traffic in which a job's first tile starts 0 to 8 cycles after its dispatch, and for a quarter of the jobs 9 to 40 cycles after it, and a preemption stops some jobs before their first tile
     - ``test-sched`` (at least 20 such stops per run)
   * - A dispatch names the best ready context of two cycles before
     - ``formal-sched-bmc``

In random traffic the unit test also makes many contexts pending in one cycle, and keeps contexts pending for a while after their last queued descriptor, as an outstanding record does.
Every change of the ready set is checked for its decision two cycles later, with no waiver for crowds of arrivals or for configuration writes.
The directed cases change the keys of many contexts in one cycle during their setup, which the register port cannot do, and the latency check is waived for NUM_CTX + 8 cycles after such a change, because the updates then queue for the select.
The test fails if any check is waived in random traffic.
It prints how many latency and standby checks were made, and how many of each were waived.
Half of the contexts run release chains, and a job that completes without a preemption request issues its END_OF_JOB with its completion half of the time.
Every release is checked for its exact cycle.

Proof
~~~~~

The harness instantiates ``mar_sched`` with 4 contexts and a proof-only TIME_W of 6 bits, so the wrap is reached within a few steps.
It recomputes the best ready context from the ports and checks every decision against it, and the assertions of ``mar_sched``, ``mar_sched_release`` and ``mar_sched_queue`` are proved with it.
It also checks that a dispatch names the best ready context of two cycles before, draining contexts included, also with the running context of the cycle after, that neither a dispatch nor the standby names a draining context, and that ``preempt_req`` is raised exactly by a decision whose view had a strictly better ready context while a job ran, is held until the registered stop, and is low while nothing runs.
The reference keys the next job of every context from two cycles after its ``ctx_issue_eoj``, or from its doorbell when nothing was queued then, a chain's job by its release and any other by the time base of the issue, restarts a chain rung a period or more late, and leaves a chain whose END_OF_JOB issues out of the ready set in that cycle unless the release of its next job has come.
It takes releases from ``ctx_release_ok``, and a separate assertion ties that output to a model of the chains, in which a chain is released a cycle after the time base has reached its release time, or kept released across an END_OF_JOB issue whose next release has come.
The environment is constrained as follows:

* ``rst_n`` is low in the first step only.
* PRIORITY is below 4, PERIOD below 8 and DEADLINE below 16.
* The start of every job that is pending, or was pending in the previous cycle, lies less than 16 ticks from the time base. All live keys are then within half the wrap, as the specification requires, while keys of ended jobs are free.
* ``job_stop`` is only asserted while a context runs. It is not tied to ``preempt_req``, so a job may stop at any cycle of the request.
* ``job_done_valid`` names a context whose job has stopped and has had no done, at the earliest in the cycle of the stop. ``job_suspended`` is free.
* ``ctx_susp_retire`` of a context is set only with a suspended done of that context, or later while the job is suspended, does not run and is not offered for dispatch. A dispatch or a retirement ends the suspension.
* A context with ``ctx_queued`` set is pending, and ``ctx_pending`` rises only together with ``ctx_queued``, as a doorbell into an empty ring raises it.
* ``ctx_issue_eoj`` comes from a context that has been queued for two cycles, did not arrive in the same cycle, and did not issue in the cycle before.
* ``job_start_valid`` and ``job_start_ctx`` follow the dispatch handshake. The budget outputs do not steer the decision, so the properties do not depend on when a first tile starts, and the unit test drives the starts separately.

Time base writes and LEAD_TIME are unconstrained, so the start of an ended job can lie anywhere relative to a new one.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``bmc_fp`` (fixed priority only)
     - abc bmc3
     - 10 steps
     - pass, in 39 minutes
   * - ``bmc_rm`` (rate monotonic only)
     - abc bmc3
     - 10 steps
     - pass, in 32 minutes
   * - ``bmc_edf`` (EDF only)
     - abc bmc3
     - 7 steps
     - pass, in 2 minutes
   * - ``cover`` (fixed priority, first ``preempt_req`` and first ``standby_valid``)
     - smtbmc yices
     - 16 steps
     - not run on this version
   * - ``prove`` (all disciplines, switching)
     - abc pdr
     - unbounded
     - undecided at the 480 s limit, 61 of 82 property outputs proved, among them the assertion that a done ends the drain of a stopped job
   * - ``induct`` (all disciplines, switching)
     - smtbmc yices
     - k-induction, 6 steps
     - stopped before it finished, no result

The bounded depths count the reset step.
The bounded results above are those of the version with ``ctx_susp_retire``, each task run by itself on one core of a loaded machine.
Run together on two cores by ``make formal-sched-bmc``, the three tasks had not finished after 43 minutes, when ``bmc_fp`` and ``bmc_rm`` had checked 9 of their 10 steps and ``bmc_edf`` had not started, and that run was stopped.
The tenth step takes most of the time of ``bmc_fp`` and ``bmc_rm``.
The harness then gained the assumption that no ``job_stop`` follows a stop in the next cycle, which holds because a stop is the fall of the front pool instance, an instance becomes the front only with a new dispatch, and no dispatch is made while a job runs.
Without it, PDR found a second stop of one job in the cycle after the first and a done of nothing running two cycles later, which failed the drain assertion in frame 10 to 13.
With it, the bounded tasks pass and ``prove`` gives the result in the table.
The ``induct`` result is that of the version with the EDF decision in slices, the head job start, the periodic restart and the standby choice.
On the first slot version, ``bmc_fp`` and ``bmc_rm`` failed the lemma that a view without a decision keeps the best context of the view before: a key written back to its old value while the entry was in the apply stage left the context settled with a different key and no decision, which is why the cycle after a move also starts one.
The check of a single EDF winner is made only while EDF is in force, because with it active under the static disciplines the eighth step of ``bmc_fp`` did not finish in over an hour.
In the cover traces of the previous version a context is dispatched in step 7 and runs from step 8, ``preempt_req`` is first raised in step 10 and ``standby_valid`` is first set in step 11.
No assumption on the neighbouring units can bring the request earlier, because every step of it is a latency of this unit from reset: the insert that follows ENABLE (3 cycles), the decision (2), the dispatch (1), the registered running view (1) and the decision that finds the preemptor (2).
The 10-step tasks therefore check the dispatch choice, and that no request is raised without cause up to step 9, but they reach no raised request, and the rise and hold of ``preempt_req`` are checked by simulation only.

The unbounded tasks use lemmas asserted in ``mar_sched`` and its modules: registers that take the same value (``fire_q`` and its reference copy, the running view and its copy, the two registered disciplines), the selected first-stage result against the reference of its view, the preemption compare against the reference, a view in which no change was seen keeping the best context of the view before, and the strengthening invariants.
These are one entry per context in every array, entries forming a prefix in sorted order, context numbers in range in every array and pipe, release queue keys equal to the release times, exactly one EDF winner whenever a context is ready under EDF, the running context one-hot and never draining, and ``preempt_req`` and the standby only while a job runs.
