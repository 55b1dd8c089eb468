Design review
=============

The architecture plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through the plan and reported the faults that they could show.
A second review of the plan added cases C1 to C6, and a review of the specification of operand formats, K chunks, preemption, periodic release and abort added cases D1 to D20.
A review of the plan for preemption, standby prefetch, the feed flush and context abort added cases E1 to E15, and a review of the plan for jobs in flight, with a pool of sequencer instances, added cases S1 to S5.
Each row gives the failing case, its severity, the fix or the reason for none, and the test or run that covers it with its state.
Where a named test or run does not exist yet, the row says so.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 27 25

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Short-K tiles overwrite an accumulator that is still draining (INT8, M = 96, N = 32, K = 32, three tiles back to back).
     - high
     - Each cell captures a finished tile's sum in one of two drain registers. The drain returns a credit per drain register, and a tile's last k-step waits for a free one, so a finished sum never overwrites one that is still draining.
     - ``test-feed`` (credit wait), ``test-array`` (back-to-back tiles at K = 1, 2, 31, 32, 33). The top-level cases ``review_r1_short_k`` (M = 96, N = 32, K = 1, 2, 31, 32, 33, 64 and 96, INT8 and INT32 outputs) and ``review_r1_kchunk_int32`` (the same K with Kc below K wherever K exceeds 1, INT32 outputs, then FP8 jobs with chunks) pass.
   * - R2
     - Quarter-shape tiles with one-byte outputs clobber each other's half of a scratchpad line.
     - high
     - ``mar_post`` writes half-line rows by read-modify-write.
     - ``test-post`` (quarter pairs merged by read-modify-write at one row per cycle) and the top-level case ``review_r2_quarter_byte_out`` (N = 32 and 40, INT8, E4M3 and E5M2 outputs) pass.
   * - R3
     - Releases on one tick reach the ready queue one per cycle, so the best context decides about 35 cycles late.
     - high
     - Every context with an armed job keeps sorted entries with a ready bit, and all expired releases set their bits in the same cycle.
     - ``test-sched`` (32 contexts ready in one cycle, END_OF_JOB issues of two chains with a doorbell of a third in one cycle under EDF, random bursts, latency asserted for every change of the ready set), ``formal-sched-bmc`` (fixed priority and rate monotonic to depth 10, EDF to depth 7). Passes, with the decision 2 cycles after ``ctx_pending`` under every discipline and arrival pattern. The top-level cases ``decision_32ctx_releases_*`` and ``decision_32ctx_both_*`` release 32 contexts on one tick under each discipline and pass. The top-level cases ``sched_32ctx_fp``, ``sched_32ctx_rm`` and ``sched_32ctx_edf`` pass with at most 4 cycles from doorbell to decision.
   * - R4
     - The Q-channel accepts while an AXI4-Lite transaction is open, which gives stale read data or a hung store.
     - high
     - Accept only when the slave is quiescent, take no new handshake in Q_REQUEST, and assert qactive for open transactions and valids.
     - ``formal-pwr``, ``test-pwr``, ``test-regs`` (hold blocks new transactions), and the top-level cases ``q_split_write_held_read``, ``q_deny_blocked_job``, ``q_deny_running_and_queued`` and ``q_accept_power_down_wake``. All pass.
   * - R5
     - Stale 32-bit wrap-safe keys make the EDF order non-transitive.
     - high
     - The time base is 48 bits, and the specification states the 2^47 window. Under EDF only ready contexts are compared, and the key of a ready context is always that of its pending job, so a key of an ended job is never compared and a time write within the rules cannot break the order.
     - ``test-sched`` (time preset near the 48-bit wrap, deadlines straddling it, ties, and a 2^47 time jump after jobs end), ``formal-sched-bmc``, and the top-level cases ``sched_edf_wrap`` (time preset 6,000 ticks before the wrap, deadlines on both sides of it and ties) and ``sched_edf_periodic_wrap`` (releases and deadlines across the wrap). All pass. The unbounded proof is undecided (see the known issues).
   * - R6
     - The 64-cycle preemption start cannot be met when the preempting job's data is off chip.
     - high
     - Standby prefetch of the best would-be preemptor, no further tile after a preemption decision, and the bound measured from the later of tile end and data arrival.
     - No further tile starts after a preemption decision (tiles held by the feed are dropped), and ``preempt_doorbell_k1024`` passes. ``preempt_release_k1024`` meets the bound from the tile end with the standby loads passing a waiting plain load at the DMA port.
   * - R7
     - The benchmark overhead was undercounted, and A and B feed reads could meet in one bank.
     - medium
     - Loads issue as soon as a buffer half is free, A and B sit in separate bank halves, and feed ports catch up with two reads per cycle.
     - ``test-spad`` (worst-case strides), top-level 256x256x1024 utilization. ``test-spad`` passes with a worst feed rate of 0.9994 lines per cycle. ``bench_256x256x1024`` (A stored M x K, B stored N x K) reaches 0.929. The other three operand layouts (``bench_256x256x1024_a_mk_b_kn``, ``bench_256x256x1024_a_km_b_kn`` and ``bench_256x256x1024_a_km_b_nk``) stay below 0.90 and are listed in the known issues.
   * - R8
     - The FP32 accumulate loop does not fit two stages with add, normalize and round in series.
     - high
     - Leading-zero anticipation and alignment in stage 1, near/far-path add with a compound adder in stage 2.
     - ``make synth-cell`` meets 1.876 ns at the slow corner with the FP8 path in, with +626.64 ps before placement on commit bea01dd, and the linked ``make synth`` run times the array from the cell's model (see Timing closure in the known issues). ``test-array-cell`` checks the adder against C float arithmetic over 400,000 sums per seed.
   * - R9
     - Zero-operand gating froze forwarded registers and corrupted neighbours, left the multiplier toggling, and kept a stale accumulator on a zero first k.
     - high
     - Forwarded registers hold only on their own zero flag, multiplier inputs, product and accumulator hold on a zero product, first-k always writes.
     - ``test-array`` (50% zeros, zero first k) and the top-level cases ``gemm_sparse_k1024`` (half of the operands zero), ``fp8_nan_e4m3_inf_e5m2`` and ``fp8_inf_times_zero``. All pass. ``make power`` measures 38.1% lower dynamic power with 50% zero activations on an 8x8 array of the current cell.
   * - C1
     - A preempting job that changes format or shape, or follows an FP8 tile, waits for the whole drain (97 to 193 cycles), past the 64-cycle bound.
     - high
     - Carry format and shape with each tile's wavefront through array and post, and capture finished sums in a drain register per cell so both accumulators are free.
     - Format travels per row with the wavefront, and each cell has two drain registers, so a tile of another format follows after 1 cycle, or 3 after an FP8 tile (``test-array``, ``test-array-feed``). The cases ``review_c1_int8_by_fp8_and_half`` and ``review_c1_fp8_by_fp8`` preempt with exact results within the start bound and pass.
   * - C2
     - A failed job skips its SEM_SIGNAL, so a context waiting on the semaphore never completes.
     - high
     - A SEM_SIGNAL retired as SKIPPED still increments its semaphore in order, as the specification states.
     - Specified. ``mar_cmd`` increments a skipped SEM_SIGNAL in order, and the top-level case ``review_c2_skipped_signal`` passes.
   * - C3
     - An unaligned load row whose destination line straddles a 4 KiB boundary cannot be split into independent whole-line bursts.
     - high
     - The straddling line is fetched as two one-beat bursts with one ARID and one tracker, and realigned into a single line write.
     - ``test-dma`` passes with a 64-byte row at 0x0FF0. Top-level cases with such lines (``gemm_trans_b`` and others) pass.
   * - C4
     - Standby prefetch reads a periodic job's input before its release, so a frame written just before the release is computed stale.
     - medium
     - The specification requires operands to be valid by release minus the lead time.
     - The rule is in the specification. The case planned in the verification plan has not been written.
   * - C5
     - Two contexts of equal priority with overlapping windows overwrite a suspended job's partial sums.
     - high
     - Windows of all enabled contexts must be disjoint, and equal keys never preempt.
     - Rule in the specification. In ``review_c5_equal_keys_resume`` the equal key does not preempt, the resumed results are exact, and the case passes.
   * - C6
     - One standby context on spare DMA bandwidth cannot meet the 64-cycle start for a second preemptor or while the DMA is saturated.
     - high
     - Prefetch the first tile of every would-be preemptor due within the lead time, in release order, above the running job's loads, and specify the minimum lead time.
     - The scheduler names the standby contexts in release order and the pool loads them ahead, and ``review_c6_two_preemptors`` passes.
   * - D1
     - A release preempts a job whose short-K or partial-sum tiles are limited by the drain (INT8 with INT32 outputs and K = 32). Finished tiles wait ahead of the drain, so the preemptor's accumulators are free only about 158 cycles after the running tile ends.
     - high
     - None yet. The sequencer would have to hold back a tile while a preemption is pending unless its drain can clear in time.
     - Not covered by a case of its own. ``kchunk_preempt_int8_kc32`` preempts such a job from a doorbell, whose start is measured from its data, and passes.
   * - D2
     - FP8 tiles back to back leave no adder slot for the fold e + o of the finished tile.
     - high
     - The feed leaves two cycles without a k-step after an FP8 tile's last k-step, and the cell folds e + o in its own adder in those cycles into one of two drain registers.
     - ``test-array`` (FP8 tiles back to back with K = 1, 2, 3 and 32, gaps of 3 cycles measured).
   * - D3
     - The odd running sum of a one-element FP8 chunk, and a first product of -0, would leave a stale or negative-zero sum.
     - high
     - The fold adds +0 for the odd sum of a one-element chunk, and a first k-step with a zero product writes +0.
     - ``test-array-cell`` and the top-level FP8 cases with K = 1 and Kc = 32 for K = 33.
   * - D4
     - INT4 with an odd Kc below K and a K-contiguous operand starts every other chunk in the middle of a byte.
     - high
     - Such a descriptor is retired with DECODE_ERROR.
     - ``test-model`` (decode checks) and the top-level case ``decode_formats_window``.
   * - D5
     - The window rule undercounted strips stored one row per k in half and quarter shapes, whose 16-byte rows take a line each.
     - high
     - Such strips are counted at 32 lines per 32 k in the window rule.
     - ``test-seq`` and ``test-model`` (window sizes worked by hand).
   * - D6
     - After a resume in the same N tile as the preempting job, the post unit could keep the preemptor's bias and scale lanes.
     - high
     - ``mar_seq`` sets ``lane_load`` on the first final-chunk tile after every start and resume, and on every final-chunk tile of another N tile. Partial-sum tiles carry no bias or scale.
     - ``test-seq`` (lane rule checked for every post command) and the top-level cases ``kchunk_preempt_int8_kc*`` and ``kchunk_preempt_fp8_kc*`` with bias and scale, which pass.
   * - D7
     - A trailing NOP or SEM_SIGNAL of the running job holds the array for its record, so a preemptor waits about 1,000 cycles with the array idle.
     - medium
     - The specification now states that a NOP, SEM_SIGNAL or SEM_WAIT waits only for the earlier descriptors of its own context, its FENCE and its release, never for another context's GEMM. ``mar_cmd`` executes them on its own issue path and dispatches only GEMMs, so it meets the rule. The array is freed for the next job by the sequencer pool and scheduler, which dispatch it once the running job has started its last tile.
     - ``test-cmd`` issues local descriptors of one context while GEMMs of others run, and the top-level case ``review_d7_d8_nongemm_order`` passes.
   * - D8
     - A SEM_SIGNAL behind a GEMM whose last tile coincided with a preemption waits until its context is dispatched again, so a waiter on another context stays blocked for the whole preempting job.
     - high
     - A preemption during a GEMM's last tile finds no further tile, so the GEMM completes and is not suspended, and the SEM_SIGNAL then retires in ring order as in D7. ``mar_cmd`` keeps a suspended GEMM at the head only when ``mar_seq`` reports it suspended.
     - ``review_d8_signal_after_last_tile``, which rings the preemptor in the GEMM's last tile.
   * - D9
     - A periodic context that pauses for many periods releases a burst of stale jobs with past deadlines.
     - high
     - A job rung into an idle periodic context a period or more after its release time restarts the release at the doorbell, with its deadline counted from there.
     - ``test-sched`` (a job rung within a period keeps its release and passes its deadline, one rung a period late restarts and does not), ``formal-sched-bmc`` (the proof reference restarts the chain in the same way), and the top-level cases ``periodic_restart_fp`` and ``periodic_restart_edf``, which pass.
   * - D10
     - The time base stops while the Q-channel has stopped the clock, so periodic releases drift from wall time.
     - high
     - The specification states that the time base counts engine cycles and that software reloads it after the exit.
     - Specification only.
   * - D11
     - A context blocked on a semaphore leaves the ready queue and may never return when the wake-up only sets a ready bit.
     - high
     - Ready is computed per context as a level from pending, enabled, released, blocked and running.
     - Top-level case ``semaphores`` and ``test-sched``.
   * - D12
     - A suspended job's partial sums can be overwritten by a context enabled later with an overlapping window while the suspended one is disabled.
     - high
     - The disjoint-window rule covers every context that is enabled, has pending descriptors or holds a valid resume point.
     - Specification only.
   * - D13
     - An aborted SEM_SIGNAL does not increment its semaphore, so a waiter on another context hangs.
     - high
     - An armed or SKIPPED SEM_SIGNAL still adds one when its record is sent. Only a DECODE_ERROR, or a failed fetch whose type cannot be read, leaves the counter unchanged.
     - ``test-cmd``, where a directed sweep retires a SEM_SIGNAL as SW_ABORT in 21 runs and checks its counter after every run, and the random runs check every counter at the end. Passes.
   * - D14
     - An abort while a job's first GEMM is storing and its second is running marks the finished one SW_ABORT and the running one SKIPPED.
     - medium
     - The case cannot arise. A context's next GEMM is dispatched only after ``mar_cmd`` has the previous one's done, which comes after its last store, so two GEMMs of one context are never in flight together.
     - Not covered by a test of its own.
   * - D15
     - RESUME stays valid after the suspended descriptor retires through an abort or a DMA error.
     - medium
     - ``mar_cmd`` clears the resume point when the descriptor holding it retires for any reason, and RESUME reads invalid once its record is written.
     - ``test-cmd`` (RESUME invalid within 64 cycles of the record of every resumed GEMM retired with DMA_ERROR or SW_ABORT, 34 to 52 per seed), ``test-regs`` and the top-level case ``abort_suspended``, which pass.
   * - D16
     - A descriptor fetch or record write that gets DECERR leaves the end of the job undefined.
     - medium
     - A failed fetch retires the descriptor as DMA_ERROR with END_OF_JOB and IRQ. A failed record write is not repeated, advances CONSUMER and leaves DMA_ERROR in STATUS and ERR_STATUS[2]. The specification states both.
     - ``test-cmd`` (fetch and record errors on every seed, 99 to 119 failed records, STATUS checked at every retirement). Passes.
   * - D17
     - A discipline or priority write inside the lead time makes a periodic context a preemptor too late for its prefetch.
     - medium
     - None yet.
     - Not covered by a case of its own.
   * - D18
     - A switch that still acknowledges an old request after an engine reset could be reused before it has powered down.
     - medium
     - The specification states the four-phase handshake, and a quadrant requests power after reset only once pwr_ack has been seen low.
     - ``test-pwr`` and the top-level power-switch model, which checks every edge of the handshake.
   * - D19
     - RESUME_TILE cannot hold the tile count of a large chunked job.
     - low
     - The register holds the count modulo 2^16 and is for observation.
     - Specification only.
   * - D20
     - A job streamed one descriptor at a time that fails after its first descriptor makes the next job SKIPPED.
     - low
     - The specification states that skipping runs to the next END_OF_JOB, including descriptors that become pending after the failure.
     - Specification only.
   * - E1
     - A preemption drops a tile whose post command ``mar_post`` has already taken. With INT8 tiles of K = 1,024 the post unit is idle, so its loader takes the next tile's command about 1,000 cycles before that tile starts, and a job's first tile can be dropped during its 20-cycle block fetch. ``mar_post`` then waits for drain rows that never come, and the job never suspends. ``mar_seq`` cannot hold post commands back until the start, because none of its ports tells it when a tile starts.
     - high
     - ``mar_feed`` pulses the tag of each tile whose first k-step issues, and ``mar_seq`` sends a post command only after that pulse. ``mar_post`` still receives the command at least 64 cycles before the first drain row, because the drain timer alone takes 63. This adds a port from ``mar_feed`` to ``mar_seq``.
     - ``test-seq`` (a copy that sends post commands before the start fails) and ``test-feed``. The top-level case ``review_e1_preempt_queued_post`` was not written, and the preemption cases pass their data checks.
   * - E2
     - A tile that has been read into a transposer buffer but has not started has already reported its feed done (INT8, K = 32, INT32 output, the running tile waiting for a drain credit). When the flush drops it, either ``mar_seq`` counts it twice and its count of tiles in flight goes below zero, or the resume point lands one tile late and the tile is never computed, so stale output lines are stored with status OK.
     - high
     - ``mar_feed`` reports done only once the tile's first k-step has issued, so a dropped tile has no done. Strips are then freed later by the time a tile waits in the transposer, and by nothing else.
     - ``test-feed`` (a copy whose done does not wait for the start fails) and ``test-seq``.
   * - E3
     - The feed can hold six accepted tiles that have not started: two complete blocks in the transposer behind a tile waiting for a credit, one tile being fetched, one staged and two queued. The plan gives ``flush_dropped`` as 0 to 4 and sizes the resume position FIFO of ``mar_seq`` for four, so only the depth of the sequencer's post queue keeps the count in range.
     - medium
     - The feed holds at most seven accepted tiles that have not started, and ``flush_dropped`` (three bits) counts up to seven. ``mar_seq`` keeps the started tiles in queues that can drop their youngest entries.
     - ``test-feed`` dropped up to five tiles in one flush. Six and seven were not reached.
   * - E4
     - The preempting GEMM misses the 64-cycle start even with its operands loaded and its quadrants on, because the scheduler dispatches only on ``seq_idle``. With the running GEMM at K = 1,024 and INT8 output, its last tile's post-processing ends about 105 cycles after the tile end. The dispatch (4 cycles), the ``mar_cmd`` dispatch read (6 to 8), setup (21) and the tile hand-off with a k-major block fill (about 25) then put the first tile near 165 cycles, and near 270 with INT32 or FP32 output. Strip loads already issued (32 KiB each at K = 1,024) and the store of a finished block are waited for as well, which adds several hundred to over a thousand cycles. A release during the last tile waits for the last block's store in the same way.
     - high
     - ``mar_seq_dual`` holds three ``mar_seq`` instances. The next job is dispatched once the running one starts its last tile or has been flushed, and a standby job is loaded ahead of its dispatch.
     - Measured by ``make test-top`` on an earlier RTL of this release. Every start came within 44 cycles of the last of its conditions, and every start whose release the lead time covers within 64 cycles of the tile end, except one resumption in ``review_c1_int8_by_fp8_and_half``, which passes on the current RTL (see Preemption start bound in ``doc/known_issues.rst``).
   * - E5
     - A periodic job of one GEMM with END_OF_JOB (PRIORITY 4, PERIOD 20,000 ticks, DEADLINE 10,000) is preempted after 500 cycles by a job of PRIORITY 1. ``mar_cmd`` pulses ``ctx_issue_eoj`` at the dispatch, which clears the released bit, so the suspended job is not ready until its next release and misses its deadline. The release queue also holds the next release by then, so standby can pick a context that holds a suspended descriptor.
     - high
     - For a GEMM, ``ctx_issue_eoj`` pulses when the descriptor retires for any reason other than a suspend, not at its dispatch, and no descriptor of the next job issues before that pulse. Local descriptors keep the present rule.
     - ``test-cmd`` and the top-level case ``review_e5_periodic_resume``, which passes. Its DEADLINE was raised to 19,000 ticks because the job's strips alone take longer than the earlier 10,000, and a job left waiting for its next release still misses it.
   * - E6
     - An ABORT write 1 to 7 cycles after the context's dispatch handshake, or an overrun with OVERRUN_ABORT in the same cycles (BUDGET of 4 or less, or a resumed job whose saved count equals BUDGET), arrives while the job is still on its way to ``mar_seq``, which takes 6 to 8 cycles. ``mar_top`` forwards it as a one-cycle pulse gated by ``ctx_running``, ``mar_seq`` is idle and ignores it, and the GEMM completes with OK. The overrun abort is lost for the rest of the job.
     - high
     - ``mar_top`` holds the abort request to ``mar_seq`` from the abort or overrun until the job's done, and ``mar_cmd`` records the job as SW_ABORT whatever its done reports.
     - ``test-cmd`` and the top-level cases ``review_e6_abort_at_dispatch_d0``, ``_d2``, ``_d4`` and ``review_e6_overrun_at_resume``, which pass. A budget now counts from the job's first tile start, so the overrun comes inside the first tile after a resumption, never on the way to ``mar_seq``.
   * - E7
     - A standby load gets SLVERR while another context runs. The error path of ``mar_seq`` retires the running job as DMA_ERROR. If the standby done is kept apart, the plan still sets ``ctx_preloaded`` on the error done, and the standby context later skips the load and computes on lines that kept their old contents, with status OK. The four tag streams already use ``tag[7:6]``, so standby loads have no tag of their own.
     - high
     - In ``mar_seq``, standby loads of an instance never touch a running job's state, because a standby is held only by an idle instance. A failed standby load still raises ``pre_loaded``, and the job is retired as DMA_ERROR without a tile when it is dispatched. The specification states this.
     - ``test-seq`` (standby load errors) passes. ``review_e7_standby_slverr`` retires the job correctly and meets the start bound of the job after it.
   * - E8
     - The first periodic context in release order within LEAD_TIME has a head that ``mar_cmd`` will not present, such as a SEM_WAIT before its GEMM or a GEMM that fails decode. Its ``ctx_preloaded`` bit never rises, so ``standby_ctx`` stays on it until its release, and a second periodic context due 10 ticks later is not loaded and misses the 64-cycle start.
     - medium
     - ``mar_cmd`` gives the scheduler a bit per context for a head that is a decoded GEMM, and the standby selection passes over contexts without it.
     - Not covered. ``test-sched`` and ``test-cmd``.
   * - E9
     - An ABORT of the standby context arrives while its strip loads are in flight. ``mar_cmd`` retires the waiting descriptor at once as SW_ABORT and drives the DMA abort only for a running context, so the record is written while loads of the descriptor still write its window. The context's next job can then be dispatched and load its first strips into the same lines, and because reads on different IDs may return in any order, a late fill of the aborted descriptor can overwrite them, which gives a wrong result with status OK.
     - high
     - In ``mar_seq``, a dropped standby stops its loads and goes idle only once the loads in flight have landed, so the instance takes no job of that context before. A wrapper with two instances must also send every job of the standby's context to that instance.
     - ``test-seq`` (drops in every phase followed by a job of the same context and window, with the dropped loads returned late) passes. ``mar_seq_dual`` holds a job of a context whose standby is being dropped until the drop has completed, and ``test-seq-dual`` checks that no tile reads a strip its own run did not load. The top-level case ``review_e9_abort_standby`` has exact data and records but fails on a late record with DEADLINE_MISS, listed in the known issues.
   * - E10
     - The running job is half shape, and Q2 and Q3 are off. A full-shape periodic preemptor's loads finish just before its release, with LEAD_TIME covering the fetch and the loads as the specification says is enough. The plan raises ``quad_want`` only once the context is preloaded, so the power-up handshake starts then and the first tile waits for it.
     - medium
     - ``mar_seq`` raises ``quad_want`` at the end of a standby job's setup, and the specification counts the power-up of the quadrants that the running job does not use in LEAD_TIME.
     - ``test-seq`` passes, and ``review_e10_half_to_full`` passes at the top level.
   * - E11
     - A standby strip waits behind the running job's strip load. ``mar_dma`` splits one ``lo`` read command at a time and accepts the next only after the split ends, so at K = 1,024 a standby load waits about 700 cycles for a 32 KiB strip to issue its last burst, and its data then follows the rest of that strip. The standby tile is loaded about 1,000 cycles later than the lead time that the specification calls enough.
     - medium
     - ``mar_dma`` serves urgent ``lo`` loads ahead of every plain ``lo`` command that has not issued a read burst, and plain loads leave two reads and a command slot free for them (DMA engine, section Urgent loads). The specification counts the data of the running job's read bursts already issued in LEAD_TIME.
     - ``test-dma`` (urgent phases) passes. ``mar_seq_dual`` sets ``urgent`` on the loads of a standby that would preempt, which ``test-seq-dual`` checks, and ``review_c1_fp8_by_fp8`` meets the start bound at the top level.
   * - E12
     - RESUME reads valid while the resumed descriptor runs. The plan clears it when the descriptor completes, and the specification clears it when the descriptor resumes.
     - low
     - The specification now clears RESUME when the descriptor's record is written, also after an abort, which is what ``mar_cmd`` does.
     - ``test-regs`` and ``test-cmd``.
   * - E13
     - ``mar_pwr`` receives ``release_armed`` but no release time, so the policy that keeps quadrants on while a release is due within a hold-off cannot be built. With any periodic context armed, only the idle-cycle rule powers a quadrant down.
     - low
     - The policy uses ``release_armed`` and a 4,096-cycle idle limit, and the cost is listed in the known issues.
     - ``test-pwr``.
   * - E14
     - An ABORT reaches a periodic context whose head is the END_OF_JOB GEMM of a job that is not released yet. The plan does not say whether the direct retirement issues END_OF_JOB. Without it, the release chain keeps the aborted job's release, so every later job of the context is released one period early. If the retirement goes through the local issue path instead, the SW_ABORT record waits for the release.
     - medium
     - A descriptor with END_OF_JOB that ``mar_cmd`` retires directly after an abort pulses ``ctx_issue_eoj`` in that cycle, whatever its release.
     - ``test-cmd`` and the top-level case ``review_e14_abort_unreleased``, which passes.
   * - E15
     - The standby job of context S stays presented on ``pre_valid`` while ``mar_seq`` is still loading another standby context, and S is dispatched meanwhile. ``pre_valid`` cannot drop before the transfer, so ``mar_seq`` takes S's job later and loads its first strips while S's own job runs. With K chunks the A half of visit 0 is used again by visit 2, so a late standby fill overwrites a strip of the running job, and ``ctx_preloaded`` is set for a job that has already started.
     - medium
     - ``mar_seq_dual`` takes a presented standby job of a context that an instance holds or runs, or that is no longer the standby, and discards it without loading, so ``mar_cmd`` offers it again later.
     - ``test-seq-dual`` (a GEMM loads only after the previous GEMM of its context has no store in flight). ``review_e15_standby_dispatched`` is listed in the known issues.
   * - S1
     - With two instances the standby is lost at an ordinary change of job. A runs on X, periodic C (better than A) is standby on Y, and B (worse) is ready. A's last tile starts, B is dispatched onto Y and C is dropped. C releases while X still finishes A's block store, finds no instance and starts over 1,500 cycles after B's tile end.
     - high
     - Three instances (front, finishing and standby), where an instance that holds a would-be preemptor never takes a plain next job.
     - ``test-seq-dual`` counts plain jobs dispatched while a preemptor is held. ``pool_s1_standby_kept`` passes since a dispatched standby is kept while the next standby is named.
   * - S2
     - Handing over at the last tile's issue. A (K = 1,024) issues its last tile while the one before computes, B becomes running, then C (better than both) releases. Keeping A's queued tile delays C by about 1,000 cycles, and dropping it loses A's tile with no resume point.
     - high
     - Handover at the start of the last tile, with the instance in the feed tag so that a flush drops only the front instance's tiles.
     - ``pool_s2_release_before_last_start`` passes, with its preemption 43 cycles after the running tile's end.
   * - S3
     - The array section still said format and shape change only with the array empty, which gives a 97 to 193-cycle start for an FP8 or half-shape preemptor.
     - high
     - Format and shape travel with the wavefront, and every cell captures a finished tile's sums in one of two drain registers (review C1).
     - ``test-array``, whose feed and array test now mixes shapes, and the cases ``review_c1_fp8_by_fp8`` and ``review_c1_int8_by_fp8_and_half``, which pass with the start bound checked.
   * - S4
     - The budget is charged to the wrong job. C, with a 2,000-cycle budget and abort on overrun, is dispatched just after a B tile of K = 4,096 starts, and is retired as BUDGET_ABORT before its first tile while B is not charged.
     - high
     - A job's budget count and deadline check begin at its first tile start, which ``mar_top`` reports to ``mar_sched`` from the first tile that starts after the dispatch.
     - ``test-sched`` (a first tile 20 cycles after the dispatch) passes. ``pool_s4_budget_from_first_tile``, in which the second job is better and is dispatched 68 cycles after the tile of K = 4,096 starts, passes.
   * - S5
     - Dropped tiles are counted nowhere. A preemption or abort drops a tile that the feed held. A quadrant's in-flight count never returns to zero, the quadrants stay on and the Q-channel refuses forever, and the resume point lies past the dropped tile.
     - high
     - ``mar_seq`` resumes at the first dropped tile. The feed reports the quadrants of every tile it accepts and drains, and with ``flush_done`` the number of dropped tiles per quadrant. ``mar_pwr`` counts each quadrant's tiles up at acceptance and down at the drain or the drop, and keeps a quadrant on while it is wanted, busy in the array or holding a tile. Assertions check that the count never underflows or passes 10 and is zero once the engine has settled.
     - ``test-feed`` (quadrants of every accepted, drained and dropped tile, and flushes that drop only the front instance's tiles), ``test-pwr`` (a quadrant with a tile in flight stays on, and a drop lets it power down), ``formal-pwr`` (a quadrant holding a tile is on), ``test-seq`` (resume at the first dropped tile) and ``pool_s5_dropped_tiles_idle`` (preemptions and aborts with dropped tiles, then idle with every quadrant off and a Q-channel request accepted), which passes.
