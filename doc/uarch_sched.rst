Scheduler microarchitecture
===========================

``mar_sched`` keeps the ready order of the contexts in sorted shift arrays and turns a change of the ready set into a decision two cycles later.
It also owns the time base, the held absolute deadlines, the dispatch handshake to ``mar_cmd`` and the budget counter of the running job.
The arrays are ``mar_sched_queue`` instances, the sorted shift array with one comparator per entry described in "A Configurable Hardware Scheduler (CHS) for Real-Time Systems", section "CHS Architecture (2)".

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

The ready bit of an entry is looked up by its ID from the ready vector of the current cycle, so a doorbell, a block or a dispatch changes the order in force without touching the arrays.
A context is ready when it is enabled, has pending descriptors, is not blocked and is not running.

Maintenance
~~~~~~~~~~~

One context is updated per cycle, in all four arrays together.
The update is a three-stage pipe: select, fetch and apply.
Select picks a context whose configuration differs from the copy taken at its last update, or whose held deadline has changed.
Fetch reads its configuration, start time and pending bit, updates the copies and computes the EDF key.
Apply removes the context from every array and inserts it again where it is a member.
A change of PRIORITY, PERIOD, DEADLINE or ENABLE holds back decisions until its update has been applied, which takes three cycles.

Fetch takes DEADLINE from a copy registered one cycle earlier, so that the key adder does not start at the port.
An update whose fetched DEADLINE differs from the maintenance copy therefore also holds back decisions, and a DEADLINE written during the fetch leaves the context dirty for a second update.

Stale entries
~~~~~~~~~~~~~

An EDF entry is stale once its job has ended, that is after ``ctx_pending`` falls or a new job arrives, until the entry is removed.
Its key is no longer a live time, so software may move the time base by up to half the wrap in the meantime (see `Time base`_).
An insert compared against such a key can find its slot before some entries and after a later one, which duplicates or loses entries.
Two rules keep every compared key live:

* Contexts with a stale entry are selected at the same priority as contexts that hold back decisions.
* An EDF insert is dropped while another context holds a stale entry. The context is removed from the EDF array, stays dirty and is inserted by a later update. Until then it competes through its arrival group, or holds back EDF decisions if it has none.

A stale entry of the context being updated does not block the insert, because the same update removes it.

Held deadlines
~~~~~~~~~~~~~~

A job arrives when ``ctx_pending`` rises, or when ``retire_end_of_job`` is seen while the context still has pending work.
The time base value at the arrival is kept as the job's start time, and the absolute deadline is that start plus DEADLINE.
``deadline_passed[c]`` is set while context c has pending work and its absolute deadline is before the time base, three cycles after the arrival at the earliest.
The absolute deadline uses the registered copy of DEADLINE, so ``deadline_passed`` reflects a DEADLINE write three cycles after it.

Arrival groups
~~~~~~~~~~~~~~

The EDF array takes one insert per cycle, so up to 32 arrivals in one cycle cannot enter it at once.
Arrivals are therefore placed in one of four arrival groups, keyed by the time base value at arrival.
All members of a group share their start time, so their order is the order of the relative deadline array.
Until a member is inserted into the EDF array, it competes through its group.
Contexts that hold back decisions are updated first, then members of the youngest group.
An arrival that finds no group with its time and no free group holds back EDF decisions until it has been inserted.

Decision
--------

The decision takes two cycles.
In the first cycle, each array gives its first ready entry, and each arrival group gives its first ready member from the relative deadline array.
In the second cycle, the EDF array head and the group candidates are compared pairwise as start plus offset, and the discipline selects the result.

A decision is started in every cycle in which the ready set, the discipline, a key or an arrival changes.
``decision_valid`` is asserted two cycles later with ``decision_ctx`` or ``decision_none``, reflecting the ready set and keys of the cycle in which it started.
A change of ``ctx_pending`` therefore gives its decision two cycles later, whatever the number of contexts that changed.
With EDF, this holds while no more than four distinct arrival times wait for insertion.

Dispatch
--------

``dispatch_valid`` is raised with the last decided context when CTRL.ENABLE is set, ``dispatch_hold`` is low, ``seq_idle`` is high, no context runs, no decision is in flight, and the decided context is still ready and has ``ctx_head_ready``.
It is held with a stable ``dispatch_ctx`` until ``dispatch_ready``.
The context runs from the handshake until ``job_done_valid``, and the next decision follows from the change of the ready set.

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
Held deadlines keep their values across a write.

Keys are compared wrap-safe, which is correct while all live keys lie within half the wrap of the time base.
Software must keep the start of every pending job within that window when it writes the time base.
Keys of ended jobs are not bound by the window, which is why stale EDF entries are never compared (see `Stale entries`_).

Not built
---------

Preemption and periodic releases are not built.
``preempt_req`` and ``release_armed`` are held low, and ``tile_boundary`` is not used.
The release queue will be a further ``mar_sched_queue`` keyed by release time whose expired entries set arrivals.

Timing
------

``syn/sched/config.mk`` synthesizes ``mar_sched`` alone with the full configuration in the ASAP7 flow, and the netlist is timed before placement at the slow corner with ideal clocks and ``syn/constraint.sdc`` (1.876 ns, 30% of the period as input and output delay).

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 148,336
   * - Area
     - 18,176 um2
   * - Worst setup slack
     - 23 ps
   * - Total negative slack
     - 0
   * - Worst hold slack
     - 19 ps

The worst path runs from ``retire_end_of_job`` through the arrival detect, the group view and the relative deadline find-first into ``cand_off_q``.
The pairwise compare of the second decision stage has 219 ps of slack.
Three paths failed in an earlier run and were moved off the ports: the prescaler compare ahead of the 48-bit increment, and the two key adders that took DEADLINE from the port.
Placement and routing were not run.

Verification
------------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - Decision equals an independent reference, two cycles after its view
     - ``test-sched``, assertions in ``mar_sched``, ``formal-sched``
   * - No ID twice, entries form a prefix, sorted order
     - assertions in ``mar_sched_queue``, ``formal-sched``
   * - Array membership and keys match the maintenance copies
     - assertions in ``mar_sched``, ``formal-sched``
   * - 32 contexts pending in one cycle under each discipline, decision after two cycles
     - ``test-sched``
   * - Time base near the 48-bit wrap with deadlines on both sides
     - ``test-sched``
   * - Jobs end and the time base moves by half the wrap, then new jobs arrive
     - ``test-sched``
   * - Overrun when a job resumes with its count exactly at BUDGET
     - ``test-sched`` (random traffic)

Proof
~~~~~

The harness instantiates ``mar_sched`` with 4 contexts and a proof-only TIME_W of 6 bits, so the wrap is reached within a few steps.
It recomputes the best ready context from the ports and checks every decision against it, and the assertions of ``mar_sched`` and ``mar_sched_queue`` are proved with it.
The environment is constrained as follows:

* ``rst_n`` is low in the first step only.
* PRIORITY is below 4, PERIOD below 8 and DEADLINE below 16.
* The start of every job that is pending, or was pending in the previous cycle, lies less than 16 ticks behind the time base. All live keys are then within half the wrap, as the specification requires, while keys of ended jobs are free.
* ``job_done_valid`` is only asserted while a context runs.

Time base writes are unconstrained, so a stale EDF entry can lie anywhere relative to a new key.

.. list-table::
   :header-rows: 1

   * - Task
     - Engine
     - Depth
     - Result
   * - ``bmc_fp`` (fixed priority only)
     - abc bmc3
     - 10 steps
     - pass, about 2 minutes
   * - ``bmc_rm`` (rate monotonic only)
     - abc bmc3
     - 10 steps
     - pass, about 2 minutes
   * - ``bmc_edf`` (EDF only)
     - abc bmc3
     - 7 steps
     - pass, 14 seconds
   * - ``prove`` (all disciplines, switching)
     - abc pdr
     - unbounded
     - undecided (timeout 480 seconds)

The bounded depths count the reset step.
Seven steps cover one EDF insert and the decision after it, but not a second insert against a held entry, so the EDF proof does not yet reach the stale-entry case.
Under EDF, the eighth step did not finish within five minutes with abc bmc3, smtbmc with bitwuzla or smtbmc with yices, with or without time base writes.
The stale-entry case is covered by simulation.

The unbounded proof is not complete, so ``formal-sched`` fails.
The flattened harness has 36 properties, and a separate 25-minute run of abc pdr proved 24 of them and left the rest open.
