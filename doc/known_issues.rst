Known issues
============

This list holds every failing test, missed target and feature not yet built, one line each with its reason.
Failing top-level cases are also listed by name in ``dv/xfail.txt``, where they print XFAIL and do not fail ``make test``.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``pool_s1_standby_kept``
     - The first-tile strips of the standby preemptor (context 5) are read again after context 12 is dispatched while context 11 finishes, so the standby is not kept for its release. Its first tile still starts 43 cycles after the release decision.
   * - ``pool_standby_kept_over_next_job``
     - The strips of the standby preemptor are read again after a plain next job is dispatched, and its first tile starts 747 cycles after the release decision against 64.
   * - ``preempt_release_k1024``, ``review_c1_int8_by_fp8_and_half``, ``review_e7_standby_slverr``, ``pool_standby_load_behind_running_strip``
     - A preempting first tile starts 730 to 5,754 cycles after the running tile's end or the release decision against 64 (1,853 in ``preempt_release_k1024``, 730 and 2,401 in ``review_c1_int8_by_fp8_and_half``, 1,779 in ``review_e7_standby_slverr``, 5,754 in ``pool_standby_load_behind_running_strip``), although the release is covered by the lead time. In each case the standby's strips get no read burst while another job's B strip of one-beat rows is read in full, the running job's in most cases and the plain standby's in ``review_c1_int8_by_fp8_and_half``, and they are then read twice. In ``review_c1_int8_by_fp8_and_half`` the second miss also has a lead of only 253 cycles after the previous GEMM of context 4, so the strict bound there is questionable.
   * - ``review_c6_two_preemptors``, ``review_e9_abort_standby``, ``review_e15_standby_dispatched``, ``pool_dispatched_standby_starts``
     - ``irq_err`` rises where the case expects no error (cycles 8,139, 40,426, 5,013 and 8,106). ERR_STATUS[1] is set because a periodic job runs past its deadline, and its record has DEADLINE_MISS. In ``review_c6_two_preemptors`` and ``pool_dispatched_standby_starts`` a job dispatched with its first-tile strips already read starts no tile until a later job preempts it, and its strips are read three times. In ``review_e9_abort_standby`` and ``review_e15_standby_dispatched`` the preemptor's strips get no read burst until the running job's B strip has been read in full.
   * - ``fmt_switch_ctx``, ``pool_next_job_uses_standby_strips``
     - The gaps between the last k-step of one GEMM and the first of the next GEMM of another context are 201 to 678 cycles against 64 in ``fmt_switch_ctx``. Each next context is dispatched only when the finishing GEMM issues its record, which the specification requires while the finishing context is the best ready one, and every context here is better than those after it. Its first tile then follows the dispatch by 160 to 246 cycles (198 in ``pool_next_job_uses_standby_strips``), because its standby strips are read again after the dispatch. The 64-cycle gap of ``fmt_switch_ctx`` cannot be met under the decision rule of the specification.
   * - ``rand_101``, ``rand_115``, ``rand_105``, ``rand_22``, ``rand_106``, ``rand_25``, ``rand_29``, ``rand_109``, ``rand_114``, ``rand_110``, ``rand_33``
     - Random seeds outside the CI list, run with ``make regress`` on the RTL before this release's scheduler and sequencer changes and not run again. The first record of a job queued behind a job that missed its deadline carries DEADLINE_MISS while the rest of that job does not (101, 115). A dispatched GEMM that started no tile is replaced by a context with an equal key (109, 114). The running GEMM starts a tile after a decision for a context with a strictly lower key (105, 22). A decision names a worse context one cycle before the best one, next to a record of the better context (106, 25, 29). A decision names no context while one is ready (110, 33).
   * - ``pool_s1_standby_kept``, ``pool_third_preempts_second``
     - No preemption is resumed where the case expects one. Both cases expect context 12 (PRIORITY 6) to be dispatched at the last tile start of context 11 (PRIORITY 4) and then to be preempted by context 5. The specification keeps a context ready while its GEMM finishes and dispatches nothing worse than it meanwhile (Scheduling, section Decisions), and the engine does that. The decisions after the last tile start of context 11 name context 11 (cycles 12,133 and 9,547), context 5 runs while context 11 finishes and starts 1 cycle after the running tile's end in ``pool_s1_standby_kept``, and context 12 is dispatched only after the record of context 11 (cycles 16,060 and 13,477), when nothing preempts it. The expectation of the cases conflicts with the specification, and the cases are unchanged.
   * - ``preempt_release_k1024``, ``review_c1_int8_by_fp8_and_half``, ``review_e7_standby_slverr``
     - A preempting first tile starts 730 to 2,401 cycles after the running tile's end against 64 (1,853 in ``preempt_release_k1024``, 730 and 2,401 in ``review_c1_int8_by_fp8_and_half``, 1,779 in ``review_e7_standby_slverr``), although the release is covered by the lead time, so its standby loads were not in place at the tile end. Not diagnosed.
   * - ``review_c6_two_preemptors``, ``review_e15_standby_dispatched``
     - Records of the periodic jobs carry DEADLINE_MISS where the cases expect none (context 2 descriptor 0, and context 5 descriptors 0 and 1), because the jobs start late in the sequencer pool, which is not diagnosed. In ``review_c6_two_preemptors`` context 2 is dispatched at cycle 3,161 with its first-tile operands in place by 3,347, starts no tile until it is preempted at 5,145, and starts its only tile at 7,749 against a deadline at 8,133. In ``review_e15_standby_dispatched`` the first-tile loads of context 5 get no read burst until the running job's B strip (1,024 one-beat reads) has been read. ``irq_err`` no longer rises, because these deadlines pass while the one-tile jobs finish after their tile start, and the deadline check of ERR_STATUS[1] ends at the job's stop.
   * - ``review_e9_abort_standby``
     - ``irq_err`` rises at cycle 69,560 from ERR_STATUS[1], because the third job of context 5 starts its first tile after its deadline. It is dispatched at cycle 35,878 and starts its tile at 69,557, while the first-tile B strip of context 11 (1,024 one-beat reads at 400 cycles latency) is read. The second job of context 5 is dispatched at 4,985 and aborted, and its SW_ABORT record waits until 35,873 for its loads. The engine is wrong by the standby rules of the specification, and the cause lies in the sequencer pool, which is not diagnosed further. On the RTL before the dispatch hold after a chain's END_OF_JOB, context 11 was dispatched in that window instead, and ``irq_err`` rose at 40,426.
   * - ``fmt_switch_ctx``
     - The gaps between the last k-step of one GEMM and the first of the next GEMM of another context are 201 to 678 cycles against 64. Not diagnosed.
   * - ``rand_25``
     - A random seed outside the CI list, under earliest deadline first. A job queued behind another one whose first descriptor became pending a period or more after its release time keeps that release in the scheduler, which restarts a chain only for a job rung into an idle context, while the specification restarts it at the time the job became pending. Periodic context 4 is then keyed earlier than the discipline model keys it, and is dispatched at cycle 25,475 ahead of context 18, which the model finds better. Restarting such a job needs the time its first descriptor became pending, which ``mar_cmd`` does not keep.
   * - ``rand_1002``, ``rand_1018``, ``rand_1034``, ``rand_1054``, ``rand_1073``, ``rand_1097``, ``rand_1100``, ``rand_1104``, ``rand_1112``, ``rand_1117``, ``rand_1174``, ``rand_1176``, ``rand_1180``, ``rand_1182``, ``rand_1184``, ``rand_1455``, ``rand_1458``, ``rand_101``, ``rand_115``, ``wide_37``
     - A job whose first descriptor is a NOP or SEM_SIGNAL, queued behind a job of the same context that missed its deadline (aperiodic, and periodic in 1180, 1182, 1455 and 1458), gets DEADLINE_MISS on that first record, although its own deadline has not passed. The rest of the job is correct. Reproduced with one context, a late GEMM job and a NOP or SEM_SIGNAL job. Not diagnosed.
   * - ``rand_1012``, ``rand_25``
     - Under EDF a periodic job that becomes pending more than PERIOD after its release time keeps the old release instead of restarting it, and takes the array from a context with an earlier deadline. In ``rand_1012`` the context's previous GEMM, a 3x13x244 FP8 quarter-shape job, also reads its 134 operand lines 934 times over 11,000 cycles without starting a tile, and goes on issuing reads for 4,000 cycles after an ABORT of its context. Not diagnosed.
   * - ``rand_1021``
     - An ABORT write during the record write of a descriptor without END_OF_JOB, in a job that an earlier ABORT has already failed, retires the descriptor after the next one as SW_ABORT, where the abort rule names the next one. Not diagnosed.
   * - ``rand_109``
     - A GEMM that was dispatched and has started no tile is taken off the array for a context with an equal PRIORITY. Not diagnosed.


Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Preemption start bound
     - Measured by ``make test-top`` with the sequencer pool. Over every change of job between contexts in the suite (1,757 first tiles), 1 to 10,490 cycles from the running tile's end and 1 to 35 cycles from the last of the running tile's end, the decision, the last read of the job's descriptor and first-tile operands and its quadrants' power-up. Of the 99 preemptions that the discipline model measures, 17 start within 64 cycles of the running tile's end (41 to 4,623 cycles in all), and every one within 43 cycles of the last of its conditions. The cases whose release is covered by the lead time and that still miss the bound from the tile end are listed under Failing tests.
   * - DMA load streaming rate
     - The 32 KiB load of ``make test-dma`` writes 30.8 and 30.9 bytes per cycle from its first to its last line (seeds 1 and 2) against 32, because a plain low-port load holds at most 14 of the 16 reads and keeps two for urgent loads. It gave 32.0 before the urgent loads.
   * - ``formal-sched-prove``
     - After the EDF decision was rebuilt without its sorted array and arrival groups, and with the running and standby invariants added, ``make formal-sched-prove`` (PDR) timed out at its 480 s limit with 38 property outputs proved, having reached frame 8 on a heavily loaded machine. A second attempt, ``make formal-sched-induct``, was stopped before it finished and gave no result. The bounded tasks pass on the version with registered EDF keys at depth 10 for fixed priority and rate monotonic and at depth 7 for EDF, counting the reset step. The unbounded tasks were not run on that version.
   * - Coverage
     - ``make coverage`` was run on this release without the top-level cases and only on the units it does not change (``make coverage COVERAGE_TOP=0``), so the total and the plan points are not known, and sched, cmd, seq, post and top were not measured. Every measured unit is above 90% for lines and branches except the common wrappers, at 73.0% of lines and 85.7% of branches, because ``mar_sync`` and ``mar_reset_sync`` are instantiated only in ``mar_top`` and no unit test reaches them. Never reached: those two modules, the read-back of DISCIPLINE, STATUS, IRQ_ENABLE and ERR_ENABLE and two default arms in ``mar_regs``, the default arms of a state ``case`` in ``mar_feed``, ``mar_feed_fetch`` and ``mar_pwr``, and the age-limit ``else`` arm in ``mar_spad``.
   * - Timing closure
     - The whole engine misses the slow corner in ``make synth`` by 155.93 ps, with a total negative slack of -27,400.33 ps, at 7,520,628 cells and 78 macros. Its unit netlists come from the RTL of commit bea01dd (``make -k synth-sched synth-seq_dual synth-feed synth-dma synth-spad synth-cmd synth-regs synth-array synth-pwr`` and the cell model), except those of ``mar_post`` (``make synth-post`` on commit 0d9b3c3) and ``mar_dma`` (``make synth-dma`` on commit 1c76813), and the top-level netlist, which was built again on 0d9b3c3, where the top level holds both units as black boxes and has the RTL of bea01dd. Because 1c76813 changes ``mar_pkg``, after which ``make synth`` would synthesize every unit again, ``syn/top/sta.tcl`` and ``syn/top/cell_count.py`` were run by hand on these netlists with the inputs of the ``synth`` recipe. Two path groups miss, and both paths pass through ``mar_cmd`` between other units. The ``u_sched`` group misses by 155.93 ps from the owed-done register of the sequencer pool (``u_seq/owed_q[0]``) through the pool's ``done`` output, the completion logic of ``mar_cmd`` to ``ctx_issue_eoj[25]`` and the key logic of ``mar_sched_decide`` into ``u_decide.rm_key_q[19]`` (271 ps in the pool, 779 ps in ``mar_cmd`` and 962 ps in the scheduler). The ``u_seq`` group misses by 114.84 ps from the scheduler's ``dispatch_ctx[0]`` register through ``dispatch_ready`` of ``mar_cmd``, the abort-pending logic of ``mar_top`` (``seq_abort_pend``) and the ``abort_pend`` input of the pool into ``done`` of its first instance (355 ps in the scheduler's buffers, 460 ps in ``mar_cmd``, 233 ps in ``mar_top`` and 909 ps in the pool). Every other group meets: ``u_post`` +53.80 ps, ``u_feed`` +62.42 ps, ``u_cmd`` +101.75 ps, the top-level glue +408.08 ps, ``u_dma`` +492.75 ps, ``u_regs`` +681.77 ps, ``u_pwr`` +805.00 ps, ``u_spad`` +855.82 ps and ``u_array`` +1,030.60 ps. The ``u_feed`` path is the chain of the ``u_seq`` miss from ``dispatch_ctx[1]`` through the pool into ``flush_state_q[2]`` of the feed. The chain from a scratchpad requestor through the arbiter to ``spad_req_ready`` of port B0 and through the B fetch into ``need_q`` of a transposer now has +271.25 ps, from the read-data queue of the DMA write engine (``u_wr.u_rd_fifo.rd_ptr_q``). The worst path into the array cells has +1,190.27 ps (from an isolation register of ``mar_pwr`` to ``a_in_mode`` of a cell) and the worst out of them +1,445.11 ps. Every hold check of the run meets, the closest with +44.18 ps. Two earlier linked runs gave the same worst slack. In the first, with ``mar_post`` of commit d2efa72 (total -39,852.86 ps), ``u_feed`` missed by 119.65 ps on the scratchpad chain from the read pointer of the writer's operation queue in ``mar_post``, whose write request passed a six-way select. That run was stopped by the machine's memory limit at 6.1 GB after its path group reports, so its paths into and out of each unit were not reported. In the second, with ``mar_post`` of 0d9b3c3 (total -27,400.33 ps), the chain had +29.47 ps from the read pointer of the DMA read engine's fill buffer. The write requests of both now leave a head register. Alone, the units give these figures on bea01dd: ``make synth-sched`` +64.74 ps at 264,328 cells, ``make synth-feed`` +528.60 ps at 431,699 cells, ``make synth-dma`` +385.19 ps at 91,190 cells (from ``hi_cmd_valid`` to ``lo_cmd_ready``, and +434.01 ps at 91,227 cells on 1c76813 on the same path), ``make synth-spad`` +58.90 ps at 123,998 cells and 64 macros (from a request input through the bank arbiter to ``req_ready``), ``make synth-regs`` +564.47 ps at 77,992 cells, ``make synth-pwr`` +658.67 ps at 1,268 cells, ``make synth-array`` +486.03 ps at 31,613 cells (30,589 cells and the 1,024 cell instances, from the ``a_valid[16]`` input to the ``busy`` output), and the cell model +626.64 ps inside ``mar_cell`` at 5,545 cells. ``make synth-seq_dual`` misses by 248.69 ps at 105,660 cells, on a path without a register from the ``job[390]`` input through the standby and job placement compares to the ``pre_ready`` output. In the engine the worst path out of the pool is the ``u_sched`` path above. ``make synth-cmd`` misses by 124.01 ps at 73,095 cells and 8 macros, from the ``prod_idx`` input through the compare with each context's fetch index and the fetch arbiter of ``mar_cmd_port`` into ``fetch_idx_q``. Registering that compare was tried once and gave -155.69 ps, because synthesis merged the increment into the registered compare and put the arbiter ahead of it again, so that change was taken back. ``make synth-post`` on commit 0d9b3c3 meets with +53.80 ps at 641,942 cells and 6 macros (640,686 cells on d2efa72), from a control register of the intake through the scale set select into the FP32 multiplier of a lane. Its 32 integer and 32 FP32 lanes are synthesized once each from ``syn/post_lane`` and ``syn/post_fp_lane`` and appended to the unit's netlist, and the run takes about 8 minutes, where the lanes kept as modules of their own had it stopped after 58 minutes with 60 modules mapped. Every unit run but those of the scheduler, the pool and the DMA reports a removal check of -5.32 ps from the ``rst_n`` input straight into an edge register, and the linked run leaves recovery and removal to layout, where the reset tree is buffered. In the cell model every cell's ``rst_n`` pin loads 27.7 fF and has no recovery arc, so the reset net of an array row (443 fF, an ``AND3x1`` output with a slew of 6.2 ns) is not timed before placement and must be buffered there. The first linked run of ``make synth``, on commit a6059a7, gave -185,420.39 ps from the reset synchronizer of ``mar_top`` into the clock gate enables of the array, which now take a register of the reset. A single Yosys run over the whole engine was stopped after an hour, before cell mapping, at over 5 GB, so every unit is synthesized on its own and ``syn/feed/canonicalize.tcl`` merges the copies of the buffer select that the frontend builds for every byte a transposer reads.
   * - Layout
     - Only ``mar_cell`` and ``mar_pwr`` have been laid out. ``make pnr-seq``, run on the previous release's ``mar_seq``, stopped in clock-tree synthesis when hold repair reached the flow's buffer limit after 6,908 buffers, with a worst hold slack of -81 ps on paths from the ``job`` inputs straight into the job registers. Those inputs were timed from the bare clock port with a 37.5 ps minimum input delay, so they looked early by the whole insertion delay of the tree. ``syn/constraint.sdc`` now takes the port delays from the clock pin of one register of the unit, which models the engine's driving flop on the same tree, and ``make pnr-seq`` was run again with it on the sequencer before its split into stages. Clock-tree synthesis then finished with no hold violation. After global routing the worst setup slack was -62.06 ps (total -62.06 ps) with no hold violation, and detailed routing was stopped at 30% with 6,716 violations. A second attempt ran ``make pnr-seq JOBS=2`` on the sequencer split into stages (34,951 cells, 4,930 µm² at 42% utilization). Clock-tree synthesis and global routing both ended with a worst setup slack of +1.45 ps, no negative slack and no hold violation. The first pass of detailed routing took 48 minutes and ended with 8,667 violations at 10.5 GB, and the run was stopped at the start of the first repair pass because the machine had no memory left for other work. The layout of ``mar_seq`` stays a miss after two attempts, with +1.45 ps after global routing as its best figure and no routed result. ``make pnr-cmd`` stopped after synthesis in two attempts: 440,705 cells with the descriptor buffer in flops, then 72,830 cells with it on eight ``fakeregfile_128x64`` macros, over the 40,000-cell limit above which a unit is laid out at reduced size. No reduced-size layout of ``mar_cmd`` was made.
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
     - A two-core clean-clone ``.ci/run`` (``taskset -c 0,1``, so ``make jobs`` printed 2) of commit 0be28cd was stopped after 90 minutes with 103 of the 197 top-level cases run and everything else finished, and from the case times of the six-core run it needed about 120 minutes in all. The six-core run of this release used 14,169 seconds of processor time, which alone means at least 118 minutes on two cores. Both are over the 90-minute aim and at the 120-minute limit of a two-core CI run. The largest parts are the top-level cases (about 5,600 s), the mutants (3,898 s) and the top-level build (2,794 s). This release's eight-core clean-clone run (commit 2e83528) used 8,573 seconds of processor time, which alone means at least 71 minutes on two cores, and a two-core run of this release on this shared machine (load average 13 to 31) was stopped unfinished after 93 minutes with one top-level case ended, so the 90-minute aim is not shown to be met.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Background operations of the top-level testbench
     - A fork inside a task that several threads run at once must use only variables declared in its own branch. Verilator 5.052 keeps the task arguments that a fork uses in one object per call site, and each call replaces it. The deferred doorbell in ``perform`` used ``addr`` and ``data`` that way, so a background read still waiting for its data took the address and expected value of the next background operation, which made ``review_d7_d8_nongemm_order`` check a STATUS read against the CONSUMER value. The doorbell now uses copies, and ``review_d7_d8_reads_same_cycle`` starts two reads in one cycle. A Verilator example with the same task, fork and call structure mixed the operands without the copies and kept them apart with them, and ``review_d7_d8_reads_same_cycle`` passes on the top-level testbench with the fix. The 34 cases with more than one background operation were run on main's simulator, and their traces place only two operations of ``review_d7_d8_nongemm_order`` in flight together, both STATUS reads with the same mask and value, so no earlier result rests on mixed operands.
   * - Quadrant state across jobs
     - A quadrant found idle by the next GEMM is not reset again. The array holds no state across tiles, and the top-level cases pass, but no test targets it.
   * - Module size
     - ``mar_sched.sv`` is split into ``mar_sched.sv`` (751 lines with its ports and declarations), ``mar_sched_order.sv``, ``mar_sched_decide.sv`` and ``mar_sched_budget.sv``, and ``mar_cmd.sv`` into ``mar_cmd.sv`` (729 lines), ``mar_cmd_port.sv`` and ``mar_cmd_sem.sv``.
   * - Synthesized netlist
     - Only the small configuration's netlist has been simulated (see Missed targets).
   * - Synthesis of this release's changes
     - Every unit of this release was synthesized on commit bea01dd (see Timing closure). ``mar_sched`` with the moving-key slots meets alone with +64.74 ps, and ``mar_pwr`` with the power switch timeout with +658.67 ps. The three-instance ``mar_seq_dual`` misses alone by 248.69 ps, and in the engine the groups of the scheduler and the pool miss on paths through ``mar_cmd``.
   * - Abort test coverage in ``test-cmd``
     - The testbench skips an ABORT when the dispatched job's descriptor is still unknown behind an unresolved earlier abort. ``mar_seq`` learns of an abort a cycle after ``mar_cmd`` decides it.
   * - Post sub-modules
     - The type parameters of ``mar_post_load`` and ``mar_post_intake`` default to ``logic``, so they cannot be used without ``mar_post`` supplying its structs, and ``mar_post_intake`` takes a ``line_count`` input that only its assertion reads.
   * - EDF without a sorted array
     - Under EDF the ready queue is no longer a sorted shift array. Every context's deadline is registered in the first cycle, and in the second every pair of registered deadlines is compared and the ready context that beats every other ready one is chosen, so no arrival pattern holds a decision back. Fixed priority and rate monotonic keep their sorted arrays. This departs from the sorted ready queue of the reference scheduler ("Configurable Hardware Scheduler for Real-Time Systems") for one discipline, and the registered-key form meets the slow corner in ``make synth-sched``.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Non-GEMM descriptors behind a GEMM
     - The specification states that a NOP, SEM_SIGNAL or SEM_WAIT waits only on its own context, its FENCE and its release, and ``mar_cmd`` executes them on its own issue path (reviews D7 and D8). The top-level cases ``review_d7_d8_nongemm_order`` and ``review_d8_signal_after_last_tile`` pass.

