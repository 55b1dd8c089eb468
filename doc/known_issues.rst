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
   * - ``abort_in_dispatch_cycle``
     - Its ABORTs land while a record of the same context is being written: at cycle 232 the SKIPPED END_OF_JOB record of descriptor 1, and at cycle 10,270 the record of descriptor 2. The specification (Concurrent requests on one resource) now says that a GEMM dispatched in the cycle of the ABORT or earlier is hit, as the case expects, and ``mar_cmd`` follows that rule (``test-cmd``), but the case has not been run on it. The third ABORT also lands on another descriptor than the case meant. Not diagnosed further.
   * - ``test-cmd`` seed 3
     - Every check passes, but the random runs reach no abort of a suspended GEMM, which the test requires, since aborts of GEMMs dispatched behind an END_OF_JOB record now hit them and the random sequence differs. Seeds 1 and 2 reach it (3 and 1). The seed prints XFAIL.
   * - ``preempt_release_k1024``, ``review_c1_fp8_by_fp8``, ``review_c1_int8_by_fp8_and_half``, ``review_c5_equal_keys_resume``, ``review_c6_two_preemptors``
     - Preemption works and the resumed results are exact, but standby loads are not connected at the top level and the next job is dispatched only once the sequencer is idle, so the preempting job's first tile starts hundreds to thousands of cycles after the running tile's end against 64 (see Missed targets).
   * - ``review_e7_standby_slverr``, ``review_e9_abort_standby``, ``review_e10_half_to_full``, ``review_e15_standby_dispatched``
     - The standby cases need standby loads at the top level, which this release does not connect, so their preempting first tiles start 459 to 25,514 cycles after the running tile's end or the release decision against 64, and in ``review_e15_standby_dispatched`` the first job passes its deadline.
   * - ``abort_during_record``, ``sched_edf_three_arrivals``, ``sched_edf_bursts_1``, ``sched_edf_bursts_2``, ``sched_edf_bursts_3``, ``periodic_restart_fp``, ``periodic_restart_edf``, ``aperiodic_head_deadline``, ``release_window_fp``, ``release_window_rm``, ``release_window_edf``, ``review_d7_d8_nongemm_order``
     - Not run on this version, because the top-level simulator build did not finish on the shared machine. They are written for the scheduler and command corrections (the abort rule for a dispatched GEMM, EDF decisions with three or more arrivals in one cycle, the periodic release restart, the head-job deadline, the released bit at END_OF_JOB, and NOP, SEM_SIGNAL and SEM_WAIT retiring beside another context's GEMM), which this version's engine does not have, so they are expected to fail on it. The discipline model's new checks (abort rule, release window, head-job deadline, release restart) were not run on the traces of the other cases either.
   * - ``pool_*`` (ten cases)
     - Not run on this version, because the top-level simulator build was terminated after 70 minutes while the machine was out of memory. They need the sequencer pool, which this release does not hold. The start check of every change of job, and the quadrant check that follows a dispatched job from its first tile, were not run on any case either, and only ``make test-model`` covers them.
   * - ``fmt_switch_one_ctx``, ``fmt_switch_ctx``
     - The gap between the last k-step of one GEMM and the first of the next is 706 and 744 cycles against 64, because a GEMM is dispatched only when the sequencer is idle and then waits for its own loads.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Preemption start bound
     - Measured by ``make test-top`` in all 61 preemptions of the suite: the preempting first tile starts 33 cycles after the last of its data, decode, power and the running tile's end, within 64. From the running tile's end alone it takes 281 to 1,839 cycles, because standby loads are not connected and the scheduler dispatches only once the sequencer is idle, after the drain, post-processing, stores and issued loads of the preempted job (review E4). A two-instance sequencer that dispatches at the running job's stop was built, but with it the first preempting tile still started 433 and 444 cycles after the tile end in ``preempt_release_k1024`` and ``review_c1_fp8_by_fp8``, because its standby loads waited behind the running job's 32 KiB strip loads. A change that holds those loads back was made and was not run at the top level. That version is not part of this release (see Features not built).
   * - Tile gap between separate jobs
     - 706 and 744 cycles in ``fmt_switch_one_ctx`` and ``fmt_switch_ctx``, for the same reason. The gaps in ``next_job_overlap`` are 2,725 and 1,389 cycles.
   * - ``formal-sched-prove``
     - After the EDF decision was rebuilt without its sorted array and arrival groups, and with the running and standby invariants added, ``make formal-sched-prove`` (PDR) timed out at its 480 s limit with 38 property outputs proved, having reached frame 8 on a heavily loaded machine. A second attempt, ``make formal-sched-induct``, was stopped before it finished and gave no result. The bounded tasks pass at depth 10 for fixed priority and rate monotonic on this version, and the EDF task was stopped at step 5 without a failure, so the EDF depth proved on this version is 5 steps, counting the reset step.
   * - Coverage
     - ``make coverage`` was run on this release without the top-level cases and only on the units it does not change (``make coverage COVERAGE_TOP=0``), so the total and the plan points are not known, and sched, cmd, seq, post and top were not measured. Every measured unit is above 90% for lines and branches except the common wrappers, at 73.0% of lines and 85.7% of branches, because ``mar_sync`` and ``mar_reset_sync`` are instantiated only in ``mar_top`` and no unit test reaches them. Never reached: those two modules, the read-back of DISCIPLINE, STATUS, IRQ_ENABLE and ERR_ENABLE and two default arms in ``mar_regs``, the default arms of a state ``case`` in ``mar_feed``, ``mar_feed_fetch`` and ``mar_pwr``, and the age-limit ``else`` arm in ``mar_spad``.
   * - Timing closure
     - ``make synth-sched`` met the slow corner with +39.75 ps (total negative slack 0) on the version before the drain bits. The unit has not been synthesized since its EDF decision was rebuilt: the run on the split unit was stopped before it finished, so there is no figure for it. ``make synth-seq`` gives +280 ps on the unit with its standby logic, on the compare of the whole job against the held standby job. ``mar_cmd`` was not synthesized on its own after this release's changes. The full-size ``make synth`` did not finish on this machine in two attempts in the previous release and was not run again, so there is no full-size slack or cell count.
     - On this release ``make synth-regs`` meets the slow corner with +563.68 ps at 77,619 cells and ``make synth-seq`` with +215.25 ps at 34,910 cells. ``make synth-sched`` gave +39.75 ps on the version before the drain bits, and ``mar_cmd`` +1 ps in the previous release. Every other unit has a ``synth-<unit>`` target that has not yet given a figure on this release, and the whole-engine ``make synth``, now hierarchical with the array cell timed from its Liberty model, has not run to completion. There is therefore no full-size slack or cell count, and no path between units or at the array edge has been timed.
   * - Layout
     - Only ``mar_cell`` and ``mar_pwr`` have been laid out. ``make pnr-seq``, run on the previous release's ``mar_seq``, stopped in clock-tree synthesis when hold repair reached the flow's buffer limit after 6,908 buffers, with a worst hold slack of -81 ps on paths from the ``job`` inputs straight into the job registers. Those inputs were timed from the bare clock port with a 37.5 ps minimum input delay, so they looked early by the whole insertion delay of the tree. ``syn/constraint.sdc`` now takes the port delays from the clock pin of one register of the unit, which models the engine's driving flop on the same tree, and ``make pnr-seq`` has no result with it yet. ``make pnr-cmd`` stopped after synthesis in two attempts: 440,705 cells with the descriptor buffer in flops, then 72,830 cells with it on eight ``fakeregfile_128x64`` macros, over the 40,000-cell limit above which a unit is laid out at reduced size. No reduced-size layout of ``mar_cmd`` was made.
   * - Netlist simulation
     - The gate testbench now checks valids, readies and other control outputs in every cycle from reset on, and each AXI4 and AXI4-Lite payload only while its valid is high, as the AXI rules require. With that check ``make gate-rtl`` passes all ten of its cases on the RTL of ``mar_top_small``. ``gate-sim`` was not run on this version, because the netlist synthesis (``make gate-synth``) did not finish on this machine in the time available. On the previous netlist ``gemm_31x31x31`` matched and every control output was known, and only the payloads that the old check also tested without their valid were unknown. The full-size netlist has not been simulated.
   * - Mutant M21
     - Survives its unit test and is waived. It is believed equivalent (an out-of-range loop iteration), but its eqy proof did not run to completion.
   * - Power at full size
     - ``make power`` gives 38.1% lower array power at 50% zero INT8 activations on an 8x8 array of the current cell (gate-level activity, all pins annotated). This is the best figure, and the 32x32 array was not measured. Linking its netlist in OpenSTA alone took 8.4 GB and 14 minutes, and the 32x32 Verilator build of ``make power-full`` did not finish in 45 minutes. A Verilator build with the cell as a hierarchical block would build the cell once, but Verilator 5.052 writes no net inside such a block into the SAIF, as a two-instance example showed, so it cannot give the cell activity. ``make power-full`` at 8x8 annotates only 1.7% of pins from the RTL activity and gives 48.6%, so it is no substitute.
   * - Register arrays over 4,096 bits
     - The feed transposers (2 x 8,192 bits with 64 read ports) remain flops, so ``syn/top/config.mk`` raises the flow's memory limit to 16,384 bits, with the reason written there.
   * - Configuration write before a doorbell
     - Under fixed priority and rate monotonic, a PRIORITY or PERIOD write to a context within three cycles before that context's own doorbell delays the doorbell's decision by up to two cycles.
   * - INT4 x INT4 in the direct layout
     - Two reads per k-step use the whole bandwidth of that operand's two feed ports, so a refused read is a lost k-step.
   * - Post-processing mode change
     - Switching from an FP tile to an integer tile in ``mar_post`` costs 11 cycles (``test-post``).
   * - Full-shape edge tiles
     - ``mar_post`` merges a one-byte row of 16 columns or less by read-modify-write in every shape, so a full-shape edge tile that narrow costs a read per row. The bytes written are the same.
   * - Idle quadrants with a release armed
     - ``mar_pwr`` sees only that a release is armed, not when it is due, so an armed release keeps an idle quadrant powered (and clock-gated) for the full 4,096 cycles before it is switched off (review E13).
   * - Q-channel with a stuck switch
     - A power switch that never lowers ``pwr_ack`` holds a Q-channel request, and ``axil_hold`` with it, until reset.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Semaphore wait re-arm
     - A copy of ``mar_cmd`` without the re-arm of a blocked SEM_WAIT after a missed poll passed ``test-cmd`` seeds 1 and 2, so the unit test does not reach that race.
   * - DMA abort of command-port work
     - A copy of ``mar_dma`` whose abort also cancels descriptor fetches and records passed ``test-dma``. Only an assertion in ``mar_dma`` catches it.
   * - Quadrant state across jobs
     - A quadrant found idle by the next GEMM is not reset again. The array holds no state across tiles, and the top-level cases pass, but no test targets it.
   * - Module size
     - ``mar_sched.sv`` (1,270 lines), ``mar_seq.sv`` (996 lines) and ``mar_seq_issue.sv`` (793 lines) are over the 600-line guide and are not split. ``mar_cmd.sv`` is split into ``mar_cmd.sv`` (721 lines), ``mar_cmd_port.sv`` and ``mar_cmd_sem.sv``.
   * - Synthesized netlist
     - Only the small configuration's netlist has been simulated (see Missed targets).
   * - Standby in the sequencer
     - ``mar_seq``'s standby handshake and ``front`` are tested only in ``test-seq``. No test drops a resumed standby while it passes over finished tiles.
   * - Abort test coverage in ``test-cmd``
     - The testbench skips an ABORT when the dispatched job's descriptor is still unknown behind an unresolved earlier abort. ``mar_seq`` learns of an abort a cycle after ``mar_cmd`` decides it.
   * - Post sub-modules
     - The type parameters of ``mar_post_load`` and ``mar_post_intake`` default to ``logic``, so they cannot be used without ``mar_post`` supplying its structs, and ``mar_post_intake`` takes a ``line_count`` input that only its assertion reads.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Standby prefetch
     - ``mar_sched`` names the standby context, ``mar_cmd`` presents its decoded GEMM, and ``mar_seq`` can take it, load its first tile and hold it until its dispatch (``test-seq``), but ``mar_seq_dual`` holds one instance and does not connect the handshake, so LEAD_TIME has no effect on loads. Reviews E7 to E11 and E15 apply.
   * - Next job while the sequencer finishes
     - ``mar_seq_dual`` holds one ``mar_seq``, so a preempting or following job waits for the previous job's drain, post-processing, stores and issued loads (review E4). A two-instance version was built and passed its unit test, but in ``make test-top`` it tripped the ``mar_cell`` drain assertion in ``decode_formats_window``, its dispatch at the running job's stop broke the RESUME read-backs of ``abort_suspended`` and the ``kchunk_preempt`` cases, and ``budget_overrun_abort`` and ``abort_in_dispatch_cycle`` failed. None of these was diagnosed, so it is not part of this release.
   * - Non-GEMM descriptors behind a GEMM
     - A NOP or SEM_SIGNAL waits for its context's GEMM to complete, so a waiter on another context can stay blocked behind a long job (reviews D7 and D8).

