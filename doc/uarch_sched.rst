Scheduler microarchitecture
===========================

``mar_sched`` keeps the ready order of the contexts in sorted shift arrays and turns a change of the ready set into a decision two cycles later.
It also owns the time base, the held absolute deadlines, the release chains of periodic contexts, the dispatch handshake to ``mar_cmd``, the preemption request to ``mar_seq``, the standby choice ahead of a release and the budget counter of the running job.
The arrays are ``mar_sched_queue`` instances, the sorted shift array with one comparator per entry described in "A Configurable Hardware Scheduler (CHS) for Real-Time Systems", section "CHS Architecture (2)".
The release chains and their queue are in ``mar_sched_release``.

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
   * - ``ctx_pending``, ``ctx_head_ready``, ``ctx_blocked``
     - in
     - Work state per context from ``mar_cmd``.
   * - ``dispatch_valid``, ``dispatch_ready``, ``dispatch_ctx``, ``dispatch_hold``
     - out, in, out, in
     - Dispatch handshake to ``mar_cmd``.
   * - ``seq_free``
     - in
     - No job holds the tile channel, and a sequencer instance can take the next job.
   * - ``retire_valid``, ``retire_ctx``, ``retire_end_of_job``
     - in
     - Record responses from ``mar_cmd``. An END_OF_JOB record ends the held deadline.
   * - ``job_stop``
     - in
     - The running GEMM has left the tile channel and starts no further tile. It may still drain.
   * - ``job_done_valid``, ``job_done_ctx``
     - in
     - A sequencer has finished the job of a context, at most one in a cycle. It ends the drain of a stopped job.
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
   * - ``ctx_preloaded``
     - in
     - Per context, the first tile of its next job has been loaded ahead of its release.
   * - ``standby_valid``, ``standby_ctx``
     - out
     - The periodic context whose first tile should be loaded next (see `Standby`_).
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

Every input except ``ctx_pending`` is registered before it reaches the decision logic, because the unit constraints give the ports 30% of the period.
``ctx_pending`` is taken as it arrives, so that a doorbell is decided two cycles after ``mar_cmd`` sees the new producer index.
Its paths lead to the ready set, the arrival detect and the first decision stage, but not through the arrival group logic (see `Decision`_).
The ENABLE bits are also read at the port, but only to select their maintenance update a cycle early (see `Maintenance`_).

A change of any other input therefore reaches the decision one cycle later.
``job_stop`` is registered too, so the running context is cleared one cycle after its job stops, and the budget count leaves that cycle out.

Sorted arrays
-------------

Each array holds up to NUM_CTX entries of key and context ID, best first, ordered by key and then by lower ID.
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
   * - relative deadline
     - DEADLINE (32 bits)
     - enabled contexts
   * - earliest deadline
     - absolute deadline (TIME_W bits, wrap-safe)
     - contexts with a held deadline
   * - release (in ``mar_sched_release``)
     - release time (TIME_W bits, wrap-safe)
     - periodic contexts whose next release is still to come

The ready bit of an entry is looked up by its ID from the ready vector of the current cycle, so a doorbell, a block or a dispatch changes the order in force without touching the arrays.
A context is ready when it is enabled, has pending descriptors, is not blocked, is neither running nor draining and, if it runs a release chain, its job has been released.

The two wrap-safe arrays take a ``live`` mask per context.
An entry whose key is not live may lie anywhere on the wrapping time line, so it is not compared, and an insert goes behind the last live entry that is ahead of it.
The live entries then stay sorted, and entries that are not live are carried along until they are removed.

Maintenance
~~~~~~~~~~~

One context is updated per cycle, in the four decision arrays together.
The update is a three-stage pipe: select, fetch and apply.
Select picks a context whose configuration differs from the copy taken at its last update, or whose held deadline has changed.
Fetch reads its configuration, start time and pending bit, updates the copies and computes the EDF key.
Apply removes the context from every array and inserts it again where it is a member.
A change of PRIORITY, PERIOD, DEADLINE or ENABLE holds back decisions until its update has been applied, which takes three cycles after the registered input changes, but only while the context is ready.
The arrays are read through the ready set, so the keys of a context that is not ready do not matter, and a write to an idle context does not delay a doorbell to another one.
An ENABLE write is selected from the port, so its update is applied a cycle sooner, because it is usually the last write before a context's first doorbell.
A PRIORITY, PERIOD or DEADLINE write to a context within three cycles before its own doorbell delays that doorbell's decision by up to two cycles.

Contexts whose configuration changed go first, then arrivals that no group holds, then members of the youngest arrival group, then any other context.

Ended jobs
~~~~~~~~~~

An EDF key is live while its job is pending and the key was inserted after the job arrived.
Once the job ends, that is after ``ctx_pending`` falls or a new job arrives, the key is no longer a live time, and software may move the time base by up to half the wrap before the entry is removed (see `Time base`_).
Such an entry is left out of the compares, so it never holds back an insert.

Held deadlines
--------------

A job arrives when ``ctx_pending`` rises, or when ``retire_end_of_job`` is seen while the context still has pending work.
The job's start is kept per context: the time base at the arrival for a context without a release chain, and the release time of the job for one with a chain.
The absolute deadline is that start plus DEADLINE, and it is held until the record of the job's END_OF_JOB descriptor.
``deadline_passed[c]`` is set while context c has a job open and its absolute deadline is before the time base, three cycles after the arrival at the earliest.

The key of a chained context is taken apart from the held deadline.
Its next job arrives for the key two cycles after ``ctx_issue_eoj``, when the chain has moved on to the next release, if the context is still pending.
The EDF key is then the next release plus DEADLINE, while the held deadline of the previous job stays in force until its record, which can follow many cycles later.
A context without a chain takes its key and its held deadline from the same arrival.

Release chains
--------------

A periodic context (enabled, with PERIODIC) starts its chain when its first job arrives.
That job is released at once, and its release time is the time base at the arrival.
Each ``ctx_issue_eoj`` of the context moves the release on by PERIOD and clears the released bit, so the next job waits for ``r(n+1) = r(n) + PERIOD``.
The sum is formed a cycle ahead in a register per context, so the update waits for no adder.
A context issues at most one descriptor in two cycles, which an assertion checks, so the sum is never stale.
Clearing ENABLE or PERIODIC stops the chain, and the next job starts a new one.

Each chain compares its own release time with the time base, and a chain whose release has come sets its released bit in the next cycle.
So every release due on one tick sets its ready bit in the same cycle, also when the release has already passed at the ``ctx_issue_eoj`` that set it.
The released bit is held until the next ``ctx_issue_eoj``, so a job rung after its release time is ready as soon as it is pending.
Only chains whose release is still to come are compared.
They lie within one PERIOD of the time base while the time base moves forward, so their release times are always in one half of the wrap.

The release queue holds the same chains sorted by release time, for the standby choice.
It is kept by its own select, fetch and apply pipe, one context per cycle, and an entry takes part in the order once its context is pending and its key has been inserted.

``ctx_release_ok`` is the released bit, or set for a context without a chain.
``mar_cmd`` holds local descriptors of a context whose job is not released, so a chain of NOP or semaphore descriptors keeps to its releases as well.

Arrival groups
--------------

The EDF array takes one insert per cycle, so arrivals compete for a few cycles before they are inserted.
Arrivals that start at the time base of the arrival cycle form one group, whose members are ordered by the relative deadline array.
A job of a running chain starts at its release time instead, so such a late arrival takes a group of its own.
Up to two late arrivals in one cycle get groups, as many as a doorbell and an END_OF_JOB issue bring.
There are four groups, and a group is freed when its last member has been inserted, three cycles after its arrival when nothing else waits.

A ready context that is neither in the EDF array nor in a group holds back EDF decisions until it has been inserted.
That happens only when three or more late arrivals come in one cycle or all four groups are busy.
Doorbells at the AXI4-Lite rate and releases do not cause it, but ``mar_cmd`` can issue two END_OF_JOB descriptors of chains in one cycle (a GEMM completion and a local descriptor), and with a doorbell of a third chain in the same cycle the EDF decisions wait a few cycles for the insert.

Decision
--------

The decision takes two cycles.
In the first cycle, each array gives its first ready entry.
Under EDF, eight candidates are taken: the head of the EDF array among fresh entries, the best ready member of each group from the relative deadline array, the best of this cycle's arrivals that start now, and the two late arrivals of this cycle.
Arrivals of the current cycle are candidates directly, so their group assignment is only registered and stays off the decision path.
In the second cycle, the candidates are compared pairwise as start plus offset, and the discipline selects the result.
The compare folds the context-number tie-break into the difference as a borrow, so no equality test follows the subtraction.

A decision is started in every cycle in which the ready set, the discipline, a key or an arrival changes.
``decision_valid`` is asserted two cycles later with ``decision_ctx`` or ``decision_none``, reflecting the ready set and keys of the cycle in which it started.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles to ``decision_valid``
   * - ``ctx_pending`` changes
     - 2
   * - A release: the first cycle in which the time base is not before the release time
     - 3
   * - Any registered input changes
     - 3
   * - PRIORITY, PERIOD, DEADLINE or ENABLE of a ready context changes
     - 2 after its update is applied

A key write to the running context and a new job of the running context also start a decision, so that the preemption compare sees the new running key.

Dispatch
--------

The running context is the one whose job holds the tile channel.
It runs from the dispatch handshake until the registered ``job_stop``, which ``mar_seq_dual`` raises when the job will start no further tile.
The job then drains in its sequencer instance (the tiles in the array, post-processing and stores) until the registered ``job_done_valid`` for its context, and the next job can be dispatched meanwhile.
A draining context is left out of the ready set, because ``mar_cmd`` cannot dispatch it again before the done, whether its job was suspended or completed.
In this release ``mar_seq_dual`` holds one sequencer instance, so ``job_stop`` and the done come in the same cycle and no job drains while another runs.

``dispatch_valid`` is raised with the last decided context when CTRL.ENABLE is set, ``dispatch_hold`` is low, the registered ``seq_free`` is high, no context runs, no decision is in flight, and the decided context is still ready and has ``ctx_head_ready``.
It is held with a stable ``dispatch_ctx`` until ``dispatch_ready``.
No dispatch is made in a cycle in which a context has just left the running or draining state, because the decision in hand was taken without that context.
Its context usually still has a descriptor pending, so it is ready again, and the decision that follows from the change of the ready set includes it.

A suspended job is therefore resumed only after its done, which comes after its resume point has been written.
A completed job with more work pending is ready again after its done, and preempts the job dispatched during its drain if its key is strictly lower.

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
     - the eight candidates, as for the decision
     - start plus DEADLINE of the running job
     - each candidate against the running deadline, ORed

Under EDF, any candidate before the running deadline means that the earliest candidate is before it, so the result does not wait for the pairwise compare.
Equal keys never preempt, whatever the context numbers.

The view of a decision counts as running when a context runs and the registered ``job_stop`` is low.
The request is set only if the job still runs when the decision completes, so a preemptor that arrives in the cycle of the registered stop, or later, does not raise it, and it is decided for the next dispatch instead.
A DISCIPLINE write while a job runs reaches the decision three cycles after the write, and can raise the request.
The preempted context keeps its pending descriptor and is a candidate again once ``ctx_running`` falls.

The budget count of the job is saved in the budget RAM at every stop, including a suspension, and reloaded at the next dispatch of the same job, so it counts across preemptions.
The cycles of the drain are not counted.

Standby
-------

``standby_valid`` and ``standby_ctx`` name, in release order, the first context in the release queue that meets all of these:

* its release time r satisfies r - now <= LEAD_TIME, compared wrap-safe against ``now + LEAD_TIME``,
* its next job's key is strictly lower than the running context's key (PRIORITY, PERIOD, or r + DEADLINE against the running deadline),
* its job is pending and its ``ctx_preloaded`` bit is low.

Both outputs are low when no such context exists or no job runs.
A context whose bit rises is passed over at the next evaluation, so the output moves on to the next such context.

The choice takes two cycles.
In the first cycle every context forms its eligibility bit, using the time base and LEAD_TIME of the cycle before and the running keys of the cycle before, which are registered for the preemption compare.
The running context must have run in both cycles.
In the second cycle the release queue is scanned for its first eligible entry, and the result is registered.
So the outputs reflect the ready state of two cycles before, and ``ctx_preloaded`` of three cycles before.
A context that is re-keyed or rung takes part once its queue entry is in place, a few cycles later.

Budget and deadline errors
--------------------------

One counter counts the cycles of the running context.
It is saved per context in a 1R1W RAM when the descriptor ends and reloaded at the next dispatch of the same job, so the count covers the whole job.
The count restarts when a new job of the context arrives, also when the arrival falls in the cycle of the dispatch.
``overrun_err`` pulses once when the count passes a nonzero BUDGET, also when a resumed job starts exactly at BUDGET.
``deadline_err`` pulses once per dispatch when the running context's deadline has passed.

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
The drain bits were added after the second run. They are registers that enter the ready set beside the running bits, and the unit with them has not been synthesized.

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
   * - A chained context is never released before its release time
     - ``formal-sched-bmc``, ``test-sched`` (``ctx_release_ok`` against a model of the chains)
   * - 32 contexts pending in one cycle under each discipline, decision after two cycles
     - ``test-sched``
   * - A doorbell every other cycle to all 32 contexts with distinct deadlines, each decided two cycles later, under each discipline
     - ``test-sched``
   * - 16 chains released on one tick while the other 16 contexts are rung across that tick, under EDF and fixed priority
     - ``test-sched``
   * - Jobs of chains rung after their release, decided in order of release plus DEADLINE
     - ``test-sched``
   * - Time base near the 48-bit wrap with deadlines on both sides
     - ``test-sched``
   * - Jobs end and the time base moves by half the wrap, then new jobs arrive
     - ``test-sched``
   * - Random traffic with chains, end-of-job issues, job ends, configuration writes and time base writes, with the decision latency checked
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
   * - Random traffic in which ``mar_seq`` ends the job one to six cycles after ``preempt_req``, with the budget count carried across the suspension
     - ``test-sched``
   * - Random traffic with two sequencer instances, in which a stopped job drains for 0 to 80 cycles with its ``ctx_head_ready`` low, ends with one done in a cycle, the next job is dispatched during the drain, and every dispatch names the best ready context of two cycles before, also with the running and draining contexts of the cycle after
     - ``test-sched``
   * - A preemptor dispatched while the suspended job drains, the next best context dispatched while a completed job with more work pending drains, and preempted by it after its done
     - ``test-sched``
   * - Under EDF, a chain whose END_OF_JOB has issued is keyed by its next release and does not preempt a job whose deadline lies between its old and new deadlines, while ``deadline_passed`` of the old job holds until its record
     - ``test-sched``
   * - ``standby_valid`` and ``standby_ctx`` equal a reference two cycles later
     - ``test-sched`` (waived for 12 cycles after a queued context is re-keyed, rung or made periodic)
   * - Four chains queued behind a running job are named in release order, skipping an equal and a worse priority, and moving on when ``ctx_preloaded`` rises
     - ``test-sched``
   * - A dispatch names the best ready context of two cycles before
     - ``formal-sched-bmc``

In random traffic the unit test also makes many contexts pending in one cycle.
After a cycle with more than two late arrivals, which no AXI4-Lite traffic can cause, the latency check is waived for NUM_CTX + 8 cycles while the decisions are still checked.
It prints how many latency and standby checks were made and waived.
Half of the contexts run release chains, and a job that completes without a preemption request issues its END_OF_JOB with its completion half of the time.
Every release is checked for its exact cycle.

Proof
~~~~~

The harness instantiates ``mar_sched`` with 4 contexts and a proof-only TIME_W of 6 bits, so the wrap is reached within a few steps.
It recomputes the best ready context from the ports and checks every decision against it, and the assertions of ``mar_sched``, ``mar_sched_release`` and ``mar_sched_queue`` are proved with it.
It also checks that a dispatch names the best ready context of two cycles before, also with the running and draining contexts of the cycle after, and that ``preempt_req`` is raised exactly by a decision whose view had a strictly better ready context while a job ran, is held until the registered stop, and is low while nothing runs.
The reference keys the next job of a chain by its release from two cycles after its ``ctx_issue_eoj``, and any other job from its arrival or END_OF_JOB record.
It takes releases from ``ctx_release_ok``, and a separate assertion ties that output to a model of the chains: a chained context is never released before the time base has reached its release time.
The environment is constrained as follows:

* ``rst_n`` is low in the first step only.
* PRIORITY is below 4, PERIOD below 8 and DEADLINE below 16.
* The start of every job that is pending, or was pending in the previous cycle, lies less than 16 ticks from the time base. All live keys are then within half the wrap, as the specification requires, while keys of ended jobs are free.
* ``job_stop`` is only asserted while a context runs. It is not tied to ``preempt_req``, so a job may stop at any cycle of the request.
* ``job_done_valid`` names a context whose job has stopped and has had no done, at the earliest in the cycle of the stop.
* ``ctx_issue_eoj`` comes from a context that has been pending for two cycles, did not arrive in the same cycle, and did not issue in the cycle before.

Time base writes, LEAD_TIME and ``ctx_preloaded`` are unconstrained, so an ended EDF key can lie anywhere relative to a new key.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``bmc_fp`` (fixed priority only)
     - abc bmc3
     - 10 steps
     - pass
   * - ``bmc_rm`` (rate monotonic only)
     - abc bmc3
     - 10 steps
     - pass
   * - ``bmc_edf`` (EDF only)
     - abc bmc3
     - 7 steps
     - pass
   * - ``cover`` (fixed priority, first ``preempt_req`` and first ``standby_valid``)
     - smtbmc yices
     - 16 steps
     - reached in steps 10 and 11
   * - ``prove`` (all disciplines, switching)
     - abc pdr
     - unbounded
     - undecided at the 480 s limit, 29 property outputs proved
   * - ``induct`` (all disciplines, switching)
     - smtbmc yices
     - k-induction, 6 steps
     - base case passes, induction step fails

The bounded depths count the reset step.
The three bounded tasks were run on this version, and the cover task before the drain bits were added.
In the cover traces a context is dispatched in step 7 and runs from step 8, ``preempt_req`` is first raised in step 10 and ``standby_valid`` is first set in step 11.
No assumption on the neighbouring units can bring the request earlier, because every step of it is a latency of this unit from reset: the insert that follows ENABLE (3 cycles), the decision (2), the dispatch (1), the registered running view (1) and the decision that finds the preemptor (2).
The 10-step tasks therefore check the dispatch choice, and that no request is raised without cause up to step 9, but they reach no raised request, and the rise and hold of ``preempt_req`` are checked by simulation only.
The EDF depth predates the input registers.
A run of the bounded tasks takes about 21 minutes on a loaded machine, almost all of it in the last step of the two 10-step tasks.
The stale-entry case and the release queue under load are covered by simulation.

The unbounded tasks use lemmas asserted in ``mar_sched``: registers that take the same value (``fire_q`` and its reference copy, the running view and its copy, the two registered disciplines), the first decision stage against the reference of its view under each discipline, the preemption compare against the reference, and a view in which no change was seen keeping the best context of the view before.
They hold in ``test-sched``.
Both unbounded runs were made before the drain bits and the separate key arrival of chained contexts were added.
With the lemmas, the PDR run of ``prove`` still stops at its 480 s limit, with 29 outputs proved, against 26 without them.
The ``induct`` task passes its base case, and its induction step fails on the release queue key assertion of ``mar_sched_release`` from a state that no reset reaches, in which the release queue holds context numbers of 4 and above.
Range assertions on those numbers (``mar_sched_queue`` entries and the ``mar_sched_release`` pipe) were added after that run and hold in ``test-sched``, but neither unbounded task has been run with them.
