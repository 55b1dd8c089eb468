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
   * - ``abort_during_record``
     - An ABORT written while the record of an END_OF_JOB descriptor is being written should be ignored, because that job has no descriptor left. The engine instead retires the next job's first descriptor as SW_ABORT. Whether the write lands before or after the record response in this case has not been traced.
   * - ``preempt_release_k1024``, ``review_c1_fp8_by_fp8``, ``review_c1_int8_by_fp8_and_half``, ``review_c5_equal_keys_resume``, ``review_c6_two_preemptors``
     - Preemption works and the resumed results are exact, but standby loads are not built, so the preempting job's first tile starts 535 to 3,304 cycles after the running tile's end against 64 (see Missed targets).
   * - ``review_e5_periodic_resume``, ``sched_edf_periodic_wrap``
     - A deadline passes (ERR_STATUS[1] and irq_err) that the reference model does not predict. It is believed to come from the preemption delay after the tile end, and was not diagnosed further.
   * - ``periodic_4ctx_fp``
     - A deadline passes at cycle 3,749 that the model does not predict, and from cycle 12,166 on the discipline model finds decisions naming a context other than the best ready one. Not diagnosed. A scheduler fault is not ruled out.
   * - ``fmt_switch_one_ctx``, ``fmt_switch_ctx``
     - The gap between the last k-step of one GEMM and the first of the next is 706 and 744 cycles against 64, because a GEMM is dispatched only when the sequencer is idle and then waits for its own loads. Within a GEMM, tiles of any format follow with a gap of 1 or 3 cycles (``test-array``).

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Preemption start bound
     - Measured by ``make test-top`` in every preemption case: the preempting first tile starts 27 to 33 cycles after the last of its data, decode, power and the running tile's end, within 64. From the running tile's end alone it takes 187 to 3,304 cycles, because standby loads are not built and the scheduler dispatches only once ``mar_seq`` is idle, after the drain, post-processing, stores and issued loads of the preempted job (review E4).
   * - Tile gap between separate jobs
     - 706 and 744 cycles in ``fmt_switch_one_ctx`` and ``fmt_switch_ctx``, for the same reason.
   * - ``formal-sched-prove``
     - Run once on this version with no strengthening invariants. Undecided at its 480 s limit with 27 property outputs proved. The bounded tasks (depth 10, and 7 for EDF, counting the reset step) reach a dispatch, but the first raised ``preempt_req`` appears only in step 10, so its rise and hold are checked in simulation only.
   * - ``formal-cmd``, bounded task
     - Proved to depth 24 only, and the first record appears near step 22. On a loaded machine the task ran out of time at step 23 inside ``make formal-cmd``, which then failed. Run alone with ``sby``, it passed to depth 24 in 17 minutes.
   * - Mutant M21
     - Survives its unit test and is waived. It is believed equivalent (an out-of-range loop iteration), but its eqy proof did not run to completion.
   * - Coverage
     - ``make coverage`` was not run on this release, so the 90% line and branch figures are not known.
   * - Power at full size
     - ``make power`` gives 38.1% lower array power at 50% zero INT8 activations on an 8x8 array of the current cell (gate-level activity, all pins annotated). The 32x32 array was not measured: linking its netlist in OpenSTA alone took 8.4 GB and 14 minutes, and the 32x32 Verilator build of ``make power-full`` did not finish in 45 minutes on this machine. ``make power-full`` at 8x8 annotates only 1.7% of pins from the RTL activity and gives 48.6%, so it is no substitute.
   * - Timing closure
     - ``make synth-sched`` misses the slow corner by 63 ps (total negative slack -110 ps) on the find-first over the EDF array head from ``ctx_pending``. ``mar_cmd`` was not synthesized after this release's changes. The full-size ``make synth`` did not finish on this machine in two attempts. The second ran for over three hours and was still mapping the feed transposers, the largest register arrays, when it was stopped, so there is no full-size slack or cell count. Only ``mar_cell`` and ``mar_pwr`` were laid out (``make pnr``).
   * - Register arrays over 4,096 bits
     - The feed transposers (2 x 8,192 bits with 64 read ports) remain flops, so ``syn/top/config.mk`` raises the flow's memory limit to 16,384 bits, with the reason written there.
   * - EDF decision latency
     - The 2-cycle decision after ``ctx_pending`` holds for up to two jobs of running release chains arriving in one cycle and while a free arrival group remains. Three or more such arrivals in one cycle, which only the unit test makes, hold back EDF decisions until they are inserted.
   * - Configuration write before a doorbell
     - A PRIORITY, PERIOD or DEADLINE write to a context within three cycles before that context's own doorbell delays the doorbell's decision by up to two cycles.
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
   * - Feed flush depth
     - The feed can hold up to seven accepted tiles that have not started. ``test-feed`` dropped at most five in one flush.
   * - Quadrant state across jobs
     - A quadrant found idle by the next GEMM is not reset again. The array holds no state across tiles, and the top-level cases pass, but no test targets it.
   * - Module size
     - ``mar_sched.sv`` (about 1,000 lines of logic), ``mar_post.sv`` (845 lines) and ``mar_cmd.sv`` (about 560 lines of logic plus declarations) are at or over the 600-line guide and are not split.
   * - Abort in the dispatch cycle
     - ``mar_top`` holds the abort request for a job from the cycle after its dispatch handshake. An ABORT of that context in the handshake cycle itself is recorded as SW_ABORT by ``mar_cmd``, but ``mar_seq`` is not told, so the GEMM runs all its tiles first. Found by reading the logic. No test lands a write in that cycle.
   * - Synthesized netlist checks
     - The synthesized netlist has not been run through a top-level test or started from X in Icarus.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Standby prefetch
     - ``mar_sched`` names the standby context on ``standby_valid`` and ``standby_ctx``, and ``mar_cmd`` presents its decoded GEMM to ``mar_seq``, but ``mar_seq`` does not load it (``pre_ready`` and ``ctx_preloaded`` are held low), so LEAD_TIME has no effect on loads. Reviews E7 to E11 and E15 apply when it is built.
   * - Next job while the sequencer finishes
     - The scheduler dispatches only when ``mar_seq`` is idle, so a preempting or following job waits for the previous job's drain, post-processing, stores and issued loads (review E4).
   * - Periodic release restart
     - A periodic job that becomes pending long after its release time keeps its old release and deadline (review D9).
   * - Descriptor fetch and record errors
     - A failed descriptor fetch or record write leaves the end of the job as the specification does not yet state it (review D16).
   * - Non-GEMM descriptors behind a GEMM
     - A NOP or SEM_SIGNAL waits for its context's GEMM to complete, so a waiter on another context can stay blocked behind a long job (reviews D7 and D8).
