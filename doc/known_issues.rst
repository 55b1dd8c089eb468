Known issues
============

This list holds every failing test, missed target and weakness, one line each with its reason.
Failing top-level cases are also listed in ``dv/xfail.txt`` with the symptoms they fail with, and print XFAIL and do not fail ``make test`` only while every failure they report matches a listed symptom.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``review_e15_standby_dispatched``, ``review_e9_abort_standby``
     - Both records carry DEADLINE_MISS because the loads of a job of context 5 wait in the DMA's low-port read split behind a B strip of context 11 of 1,024 one-beat bursts, which has issued its first burst and so runs to its end, and behind the next strip load of context 11. In ``review_e9_abort_standby`` context 11 is preempted at cycle 4,098 before its first tile, while its B strip runs from cycle 3,388 to 33,846 at the 400-cycle read latency. Context 5's third job, which was not loaded ahead as a standby, is dispatched at cycle 8,089, and its loads follow the B strip and an A strip load that context 11 still issues after its stop (33,861 to 35,138), so its first tile starts at cycle 36,587 and ERR_STATUS[1] is set at 36,590. In ``review_e15_standby_dispatched`` context 5's first job, dispatched at cycle 2,073, loads from cycle 4,886, after context 11's B strip (1,490 to 3,810) and its A strip load after the stop (3,814 to 4,873), and ERR_STATUS[1] is set at cycle 5,313. Its second job, dispatched at cycle 6,525, loads from 8,575, after the B strip of context 11's plain standby (6,393 to 8,574), which the pool granted while no job held the tile channel. Cancelling the loads of a job preempted before its first tile that have issued no burst would remove only the A strip loads after the stop, since each B strip has issued its first burst and runs to its end, so the records would stay late. The read bursts of the running job's loads have to go ahead of the remaining bursts of a finishing job or a plain standby in the DMA, which is not built. Granting a plain load or a store only while its DMA split is free was tried and taken back, because ``review_c6_two_preemptors`` then saw one resumed preemption where it expects two.
   * - ``restart_behind_head_fifth_doorbell``
     - The command unit keeps four pending marks per context, one per doorbell whose descriptors have not issued, and a further doorbell joins the newest mark. In this case jobs 3 and 4 are rung by the fifth such doorbell at time 6,500, behind the blocked SEM_WAIT of job 1, so they count as pending from the fourth doorbell at 1,100 and job 3 is not restarted. Job 4 is taken as released at 6,044 instead of 8,500 and is dispatched right after job 3, and its records have DEADLINE_MISS about 470 ticks before the deadline of 9,400 that "Releases and deadlines" gives.
   * - ``bench_256x256x1024_a_mk_b_kn``, ``bench_256x256x1024_a_km_b_kn``, ``bench_256x256x1024_a_km_b_nk``
     - Utilization below 0.90 (see Array utilization in other operand layouts under Missed targets).
   * - ``test-seq-dual`` seed 9
     - A seed outside the CI list (17, 1 and 2), run by hand. It fails only the reach check that some command of a dropped or aborted job is discarded at the port (0 discarded, 7 cancelled in the DMA), because none of its cancels meets a command waiting there. Its stimulus stalls the port for only half of the drops and aborts that find a command waiting.
   * - ``wide_68``
     - A random seed outside the CI list. Context 14, a loaded standby taken at the hand-over at cycle 4,661, starts its first tile at 4,925, 128 cycles after the running tile's end at 4,797 against 64. Its first tile has K = 1, so its only k-step is also its last and enters the array only with a free drain register. Both drain registers hold tiles of context 19 whose drain waits, because post-processing takes no drained rows (``drain_ready`` low from before cycle 4,283 to 4,794) while the output stores of contexts 3 and 19 complete at a write latency of 93 to 187 cycles. The register freed at 4,794 goes to context 19's last tile, and the next one, at 4,922, lets context 14's k-step enter. Every first tile of one k-step (K = 1, a K chunk of 1, or K of at most 2 in INT4 x INT4) can wait in this way. A third drain register, or a bound counted from the drain that frees one, is not built.
   * - ``rand_1243``
     - A random seed outside the CI list, run by hand. The simulation and the memory and record checks pass, but the discipline model reports tiles of context 14's descriptors 8 and 9 where descriptor 5 ran. Descriptor 5, a GEMM dispatched at cycle 2,262, is preempted before its first tile by context 4, whose SEM_WAIT is reached by context 14's SEM_SIGNAL (descriptor 4) at cycle 2,265, and context 14 is dispatched again at cycle 2,422, five cycles before the write response of descriptor 4's record. The model takes a dispatch for the same GEMM again only once every earlier record of the context has its response, so it assigns that dispatch to the next descriptor and every later tile to the wrong one. The specification does not hold a dispatch for those responses, so the fault is taken to be in the model, which is not changed in this release.
   * - ``wide_107``
     - A random seed outside the CI list, run by hand on the RTL of this release (it passed on the release before). The discipline model reports that context 13 was suspended for context 20, whose key is not strictly lower. Under EDF the decision at cycle 5,564 names context 20, whose deadline is earlier, while context 13 runs before its first tile, so the preemption request is raised. DISCIPLINE is written with 3 (fixed priority) at cycle 5,583, the next decision names context 2, which ties with context 13 on PRIORITY 0 and has the lower number, and context 2 is dispatched at 5,588. The model judges the preemption with the keys of the discipline in force at that dispatch, not of the decision that requested it, so the fault is taken to be in the model, which is not changed in this release.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Preemption start bound
     - Measured by ``make test-top`` on the RTL of this release. Over every change of job between contexts in the suite (1,874 first tiles), 1 to 13,817 cycles from the running tile's end and 1 to 44 cycles from the last of the running tile's end, the decision, the last read of the job's descriptor and first-tile operands and its quadrants' power-up. Of the 105 preemptions that the discipline model measures, 32 start within 64 cycles of the running tile's end (37 to 9,185 cycles in all), and every one within 44 cycles of the last of its conditions. The testbench holds a start to 64 cycles from the tile end where the lead time covers its release, and all 6 such starts take 42 cycles. ``wide_68``, a random seed outside the CI list, misses the bound by a first tile of one k-step that waits for a drain register (see Failing tests).
   * - Array utilization in other operand layouts
     - The 256x256x1024 INT8 GEMM at 200-cycle read and write latency meets 0.90 only with A stored M x K and B stored N x K (``bench_256x256x1024``, 0.929, 70,558 cycles). Measured by the bench cases on the RTL of this release with Mb 1 and Nb 8, A stored M x K with B stored K x N (TRANS_A and TRANS_B clear) reaches 0.854 (76,718 cycles against 65,536 ideal), A stored K x M with B stored K x N 0.473 (138,575 cycles) and A stored K x M with B stored N x K 0.472 (138,801 cycles). The B panel stored K x N is read in packed rows of 1 KiB, but a tile is sent only once its whole strips are loaded, and every strip of that panel spans all 256 KiB of B, so the first tile waits at least 8,192 beats plus the read latency. The target allows 72,817 cycles, only 7,281 beyond the compute, so that wait alone keeps this layout below 0.90. Starting a tile on the k rows already loaded is not built. An A strip stored K x M is 1,024 reads of 32 bytes, at least 12,800 cycles at 16 reads in flight against 8,192 cycles of compute per M tile, and its strips are neither interleaved nor loaded in groups, which with Mb of 1 would not help. These are the best figures after two attempts at this target (the first, without the cap of 1 KiB on packed rows and with standby B strips still read a row at a time, delayed a preemptor's first tile in ``review_c6_two_preemptors`` to 220 cycles and was taken back), so the miss is listed.
   * - DMA load streaming rate
     - The 32 KiB load of ``make test-dma`` writes 30.8 and 30.9 bytes per cycle from its first to its last line (seeds 1 and 2) against 32, because a plain low-port load holds at most 14 of the 16 reads and keeps two for urgent loads. It gave 32.0 before the urgent loads.
   * - ``formal-sched-prove``
     - ``make formal-sched-prove`` (PDR) times out at its 480 s limit with 61 of its 82 property outputs proved, on the release-chain rule of this release and a harness that allows one stop per dispatched job. A second attempt, ``make formal-sched-induct``, was stopped before it finished and gave no result. The bounded tasks pass at depth 10 for fixed priority and rate monotonic and at depth 7 for EDF, counting the reset step.
   * - Coverage
     - ``make coverage`` was run on this release without the top-level cases and only on the units it does not change (``make coverage COVERAGE_TOP=0``), so the total and the plan points are not known, and sched, cmd, seq, post and top were not measured. Every measured unit is above 90% for lines and branches except the common wrappers, at 73.0% of lines and 85.7% of branches, because ``mar_sync`` and ``mar_reset_sync`` are instantiated only in ``mar_top`` and no unit test reaches them. Never reached: those two modules, the read-back of DISCIPLINE, STATUS, IRQ_ENABLE and ERR_ENABLE and two default arms in ``mar_regs``, the default arms of a state ``case`` in ``mar_feed``, ``mar_feed_fetch`` and ``mar_pwr``, and the age-limit ``else`` arm in ``mar_spad``.
   * - Timing closure
     - ``make synth`` passes on the RTL of this release with +16.35 ps at 7,538,484 cells and 78 macros, the worst path inside ``mar_sched`` from the time base into the EDF head key, so the scheduler has little margin left for placement; it is laid out only at the small configuration. Every hold check meets (closest +44.18 ps). Every unit run alone reports a removal check of -5.32 ps from the ``rst_n`` input straight into an edge register, and recovery and removal are left to layout, where the reset tree is buffered. In the cell model every cell's ``rst_n`` pin loads 27.7 fF and has no recovery arc, so the reset net of an array row (443 fF) is not timed before placement and must be buffered there. ``make synth-feed``, ``-spad``, ``-regs``, ``-pwr``, ``-array``, ``-dma`` and ``-post`` were last run alone on earlier commits (see the README); their netlists of this release are timed only in the linked run. A single Yosys run over the whole engine was stopped after an hour before cell mapping at over 5 GB, so every unit is synthesized on its own and ``syn/feed/canonicalize.tcl`` merges the copies of the buffer select that the frontend builds for every byte a transposer reads.
   * - Layout
     - ``make pnr`` has no passing run. It lays out every unit of ``mar_top`` (see the README for how each is laid out), and these layouts pass ``syn/pnr/check.tcl`` on the RTL of this release: ``mar_cell`` as a block (setup +236.0 ps WC, +607.0 ps BC; hold +26.2 ps WC, +28.5 ps BC), ``mar_array`` at the small configuration around 16 cell macros (+380.4 ps, +583.7 ps; +28.9 ps, +17.9 ps), ``mar_seq`` at full size (+250.5 ps, +631.7 ps; +51.8 ps, +37.1 ps, from ``make pnr`` on commit 25d0f2c) and ``mar_pwr`` (+503.7 ps, +677.2 ps; +27.1 ps, +31.0 ps). ``make pnr-seq_dual`` and ``make pnr-feed`` stop at the 40,000-cell limit. The pool is 112,689 cells at the small configuration, and laying it out around three ``mar_seq`` blocks is not built, because its three instances differ in their ``INST`` parameter and would need one abstract each. The feed is 98,841 cells at the small configuration, of which each transposer is about 44,600, so even a transposer is past the limit: its storage of three buffers of 32 lines of 256 bits does not shrink with the array. A storage module per buffer, to lay out the feed around six blocks of 13,953 cells, was tried and taken back, because at full size it grew each transposer from 181,517 to 218,177 cells. The other layouts have no result: ``mar_regs`` at the small configuration (13,188 cells) was stopped in its first pass of detailed routing after 70 minutes on two shared cores, with 1,938 violations at 80% of that pass, to free memory; the DMA blocks ``mar_dma_rd`` (30,252 cells) and ``mar_dma_wr`` (30,398) were stopped before routing ended; ``mar_sched`` (30,943 cells before this release's timing change), ``mar_cmd`` (21,709), ``mar_spad`` (24,778 and its macros), the DMA unit around its blocks, and the post-processor blocks and the unit around them (28,119 cells and its block macros after synthesis) were not run.
   * - Netlist simulation
     - ``make gate`` passes ``gemm_31x31x31`` on the synthesized netlist of ``mar_top_small`` from unknown state. Every control output is known from the eighth clock of reset on, every AXI4 and AXI4-Lite payload is known while its valid is high, and the case ends in 4,116 cycles with all 100 expected lines matching, as on the RTL. ``small_vectors_int8`` (several N tiles per block, bias and scale) passes on the netlist in the same way, in 8,356 cycles with 247 lines matching. The other cases of ``GATE_RTL_CASES`` pass on the RTL of ``mar_top_small`` only, because Icarus runs the netlist at 0.45 to 0.56 s per cycle and they take 9,116 to 153,116 cycles. No case with K chunks has been run on the netlist, and a run of ``post_int32_bias_scale`` was stopped past its reset check. The full-size netlist has not been simulated.
   * - Mutant M21
     - Survives its unit test and is waived. It is believed equivalent (an out-of-range loop iteration), but its eqy proof did not run to completion.
   * - Power at full size
     - ``make power`` gives 38.1% lower array power at 50% zero INT8 activations on an 8x8 array of the current cell (gate-level activity, all pins annotated). This is the best figure, and the 32x32 array was not measured. Linking its netlist in OpenSTA alone took 8.4 GB and 14 minutes, and the 32x32 Verilator build of ``make power-full`` did not finish in 45 minutes. A Verilator build with the cell as a hierarchical block would build the cell once, but Verilator 5.052 writes no net inside such a block into the SAIF, as a two-instance example showed, so it cannot give the cell activity. ``make power-full`` at 8x8 annotates only 1.7% of pins from the RTL activity and gives 48.6%, so it is no substitute. A second attempt measured the cells one at a time: a 32x32 RTL run with the cell as a hierarchical block recorded every cell's ports, the cell netlist replayed each cell, and OpenSTA read each cell's power from its replay. It was not kept. Both of its 32x32 builds (flat, and with the hierarchical cell) were stopped unfinished after 23 and 40 minutes on a machine without free memory, OpenSTA needed about 6 seconds per cell (about 3.5 hours for both cases), and at 8x8 it gave about 0.58 mW per cell where ``make power`` gives 0.40 mW, a difference that was not explained. The miss stands after two attempts, with the 8x8 figure as the best.
   * - Register arrays over 4,096 bits
     - The feed transposers (three buffers of 32 lines of 256 bits each, with 64 read ports) are built from flops and are not inferred as memories. The memory report of ``make synth-feed`` lists no inferred memory over 448 bits (the row delays of the skews), and ``syn/feed/config.mk`` keeps the flow's limit at 16,384 bits.
   * - INT4 x INT4 in the direct layout
     - Two reads per k-step use the whole bandwidth of that operand's two feed ports, so a refused read is a lost k-step.
   * - Post-processing mode change
     - Switching from an FP tile to an integer tile in ``mar_post`` costs 11 cycles (``test-post``).
   * - Full-shape edge tiles
     - ``mar_post`` merges a one-byte row of 16 columns or less by read-modify-write in every shape, so a full-shape edge tile that narrow costs a read per row. The bytes written are the same.
   * - Idle quadrants with a release armed
     - ``mar_pwr`` sees only that a release is armed, not when it is due, so an armed release keeps an idle quadrant powered (and clock-gated) for the full 4,096 cycles before it is switched off (review E13).
   * - Test command on two cores
     - The clean-clone ``.ci/run`` of commit 68645e8 on two cores (``taskset -c 6,7``, so ``make jobs`` printed 2) passed in 93 minutes 33 seconds, of which 5,607 s for the test command, against the 90-minute aim of a two-core CI run, and within the 120-minute limit. A six-core run of the same commit used the other cores for the first 34 minutes. The run of commit b86a873, before this release, took 94 minutes 50 seconds on two cores while the machine ran other builds.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Pending marks
     - ``mar_cmd_mark`` keeps four marks per context, one for each doorbell whose descriptors have not all issued. A further doorbell joins the newest mark, so its descriptors count as pending from that mark's earlier time. When the first descriptor of a periodic job is among them, the restart of its release is judged from that earlier time and can be missed or placed early, and the later releases of the chain follow from it (``restart_behind_head_fifth_doorbell``). No random seed rings a context more than twice.
   * - Held deadline behind a job of local descriptors
     - Found by reading the RTL, with no test. The held deadline of a job is taken from its context's ``start_q`` when the END_OF_JOB record of the job before it is written. A job made only of NOP, SEM_SIGNAL or reached SEM_WAIT descriptors can issue its END_OF_JOB while that record is still open, and when a third job is already pending it then arrives and replaces ``start_q`` before the record ends. The middle job's records would then carry DEADLINE_MISS by the third job's deadline.
   * - CONTROL write at a job hand-over
     - Found by reading the RTL, with no test. A write that clears PERIODIC or ENABLE in the cycle after an END_OF_JOB issue leaves in ``head_time_q`` the pending time of the next job's first descriptor rather than the time of the issue, so that job, now aperiodic, takes a deadline counted from the earlier time.
   * - Largest shapes at the top level
     - No top-level case has M or N above 256 or K above 4,096, although a descriptor takes 1 to 65,535 in each, and no case loads a group of more than 8 B strips stored K x N, although a group takes up to 16. Whether the unit tests of the sequencer reach them was not checked.
   * - Background operations of the top-level testbench
     - A fork inside a task that several threads run at once must use only variables declared in its own branch. Verilator 5.052 keeps the task arguments that a fork uses in one object per call site, and each call replaces it. The deferred doorbell in ``perform`` used ``addr`` and ``data`` that way, so a background read still waiting for its data took the address and expected value of the next background operation, which made ``review_d7_d8_nongemm_order`` check a STATUS read against the CONSUMER value. The doorbell now uses copies, and ``review_d7_d8_reads_same_cycle`` starts two reads in one cycle. A Verilator example with the same task, fork and call structure mixed the operands without the copies and kept them apart with them, and ``review_d7_d8_reads_same_cycle`` passes on the top-level testbench with the fix. The 34 cases with more than one background operation were run on main's simulator, and their traces place only two operations of ``review_d7_d8_nongemm_order`` in flight together, both STATUS reads with the same mask and value, so no earlier result rests on mixed operands.
   * - Quadrant state across jobs
     - A quadrant found idle by the next GEMM is not reset again. The array holds no state across tiles, and the top-level cases pass, but no test targets it.
   * - Module size
     - ``mar_sched.sv`` is split into ``mar_sched.sv`` (903 lines with its ports, declarations and assertions), ``mar_sched_release.sv``, ``mar_sched_order.sv``, ``mar_sched_decide.sv`` and ``mar_sched_budget.sv``, and ``mar_cmd.sv`` into ``mar_cmd.sv`` (930 lines with its ports, declarations and assertions), ``mar_cmd_issue.sv``, ``mar_cmd_port.sv``, ``mar_cmd_sem.sv``, ``mar_cmd_wait.sv`` and ``mar_cmd_mark.sv``.
   * - Synthesized netlist
     - Only the small configuration's netlist has been simulated (see Missed targets).
   * - Abort test coverage in ``test-cmd``
     - The testbench skips an ABORT when the dispatched job's descriptor is still unknown behind an unresolved earlier abort. ``mar_seq`` learns of an abort a cycle after ``mar_cmd`` decides it. The sweeps of an ABORT against a dispatch never reached a local issue that is dropped while the dispatch waits for ``dispatch_ready``, so that case rests on the assertion of ``mar_cmd`` and ``make formal-cmd`` alone.
   * - Offsets of ``abort_sweep_local_issue``
     - The case names for each point whether the ABORT reaches the head before it issues, from the issue timing measured on the RTL of this release. A change of that timing by one cycle fails the case at its first or last point of each kind, and the offsets must then be measured again.
   * - Random aborts of budgeted contexts
     - ``gen_random.py`` gives ABORT writes only to contexts of the abort role and a BUDGET only to contexts of the budget role, so no random seed aborts a job that is charged for a budget. The end of a charge at the retirement of a suspended job is covered by directed cases and ``test-sched`` alone. In the 99 seeds run on this release, one suspended GEMM was retired without another dispatch (``rand_112``), in a context without a budget.
   * - Record end in the discipline model
     - The ABORT check of ``sched_model.py`` takes a record write as ended at its B handshake, while "Concurrent requests on one resource" ends it when CONSUMER moves, two or more cycles later. An ABORT written in the cycle after an END_OF_JOB record's B handshake is ignored by the engine, as specified, and reported as a fault by the model. No case of the test list places an ABORT there. A case run by hand with the ABORT swept around that handshake showed it.
   * - Two open records and an ABORT
     - A NOP or a reached SEM_WAIT of the next job can issue while the END_OF_JOB record of the job before it is still open. An ABORT in that window is ignored by the engine and by the model, but the table of "Concurrent requests on one resource" gives one row for an open END_OF_JOB record (ignored) and another for an open record without END_OF_JOB (applied to the next pending descriptor), and does not say which wins when both are open.
   * - Reads after an abort
     - The top-level check of reads after an abort covers the GEMMs retired as SW_ABORT or BUDGET_ABORT. Reads of the SKIPPED GEMMs behind them are not checked, and none of them is dispatched or offered as the standby in the cases run.
   * - Plain standby ahead of a resumption
     - The DMA accepts the first-tile loads of a plain standby while the running job has no command waiting, and serves plain loads in order, so a job resumed behind such a standby can wait for all of them. ``review_c1_int8_by_fp8_and_half`` once showed a resumed first tile 829 cycles after the running tile's end this way. On the RTL of this release the case no longer reaches that order and passes, but no limit on how much of a plain standby the DMA accepts ahead of the running job is built, and no case now covers it.
   * - Post sub-modules
     - The type parameters of ``mar_post_load`` and ``mar_post_intake`` default to ``logic``, so they cannot be used without ``mar_post`` supplying its structs, and ``mar_post_intake`` takes a ``line_count`` input that only its assertion reads.
   * - EDF without a sorted array
     - Under EDF the ready queue is no longer a sorted shift array. Every context's deadline is registered in the first cycle, and in the second every pair of registered deadlines is compared and the ready context that beats every other ready one is chosen, so no arrival pattern holds a decision back. Fixed priority and rate monotonic keep their sorted arrays. This departs from the sorted ready queue of the reference scheduler ("Configurable Hardware Scheduler for Real-Time Systems") for one discipline, and the registered-key form meets the slow corner in ``make synth-sched``.
