Known issues
============

This list holds every failing test, missed target and feature not yet built, one line each with its reason.
Failing top-level cases are also listed by name in ``dv/xfail.txt``, where they print XFAIL and do not fail ``make test``.
A failing unit-test seed is listed in its ``test.mk`` and prints XFAIL.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Reason
   * - ``test-cmd`` seed 2
     - A context stays blocked on a SEM_WAIT until the cycle limit, with 106 of 120 records written. It is believed to be the semaphore wake-up race below, which the wider decode mix of the test now reaches. The seed prints XFAIL.
   * - ``budget_overrun_abort``, ``sw_abort_mid_dma``
     - The engine retires the overrun or aborted GEMM as BUDGET_ABORT or SW_ABORT and the rest of its job as SKIPPED, but the reference model does not model aborts and expects OK. ``sw_abort_mid_dma`` also needs preemption.
   * - ``kchunk_int8``, ``kchunk_fp8``
     - An assertion in ``mar_post`` fires: a final-chunk tile with bias or scale arrives whose lane registers were never loaded, because the earlier partial-sum tiles of the N tile do not load them.
   * - ``fmt_switch_one_ctx``, ``fmt_switch_ctx``
     - The gap between the last k-step of one GEMM and the first of the next is 313 to 744 cycles against 64, because a GEMM is dispatched after the previous record and then waits for its own loads. Within a GEMM, tiles of any format follow with a gap of 1 or 3 cycles (``test-array``).
   * - ``multi_ctx_fp``, ``periodic_4ctx_fp``, ``periodic_4ctx_rm``, ``periodic_4ctx_edf``, ``preempt_doorbell_k1024``, ``preempt_release_k1024``, ``review_c1_fp8_by_fp8``, ``review_c1_int8_by_fp8_and_half``, ``review_c5_equal_keys_resume``, ``review_c6_two_preemptors``, ``sched_discipline_switch``, ``sched_edf_periodic_wrap``
     - Preemption and standby prefetch are not built, so the discipline model sees a tile of the running job start after a better context is decided, or a deadline passes while a worse job runs and raises irq_err.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - Preemption start bound
     - Not measured. Preemption is not built, so a better context waits for the running descriptor to end. When it is built, drain-limited short-K tiles will delay the preemptor past 64 cycles (review D1).
   * - Tile gap between separate jobs
     - A GEMM that follows another GEMM is dispatched after the previous record, and its first tile then waits for its loads, 313 to 744 cycles in the cases ``fmt_switch_one_ctx`` and ``fmt_switch_ctx``.
   * - ``formal-sched-prove``
     - The unbounded scheduler proof was undecided within its 480 s limit before the release queue was added, and it was not run since. No strengthening invariants have been added. Only the bounded proofs (depth 10, and 7 for EDF, counting the reset step) run in ``make formal``.
   * - ``formal-cmd``, bounded task
     - The properties that the consumer index never passes the producer index and that records name submitted descriptors are proved to depth 24 only, and the first record appears near step 22.
   * - Mutant M21
     - Survives its unit test and is waived. It is believed equivalent (an out-of-range loop iteration), but its eqy proof did not run to completion.
   * - Coverage
     - ``make coverage`` was not run on this release, so the 90% line and branch figures are not known for the new FP8, INT4, shape, K-chunk, release-queue and register logic.
   * - Power at full size
     - ``make power`` was last run on an 8x8 array of the integer-only cell, and gave 35.0%. It was not run on the current cell, and its testbench still waits for the accumulator credit on a tile's first k-step, which the array no longer uses. The 32x32 array was not measured because its gate-level simulation is too slow.
   * - Timing closure
     - Only single units were synthesized and timed, at the slow corner before placement with ideal clocks. ``make synth`` exists and keeps ``mar_cell`` as one module, but its run did not finish. ``mar_post`` was timed only for its FP lane (+319 ps register to register, and paths from its inputs miss by 134 ps under the unit constraints). ``mar_cmd`` and ``mar_sched`` were not synthesized again after their last changes.
   * - Register arrays over 4,096 bits
     - The feed transposers (2 x 8,192 bits with 64 read ports) and the post row buffer remain flops, so ``syn/top/config.mk`` raises the flow's memory limit to 16,384 bits, with the reason written there.
   * - Layout
     - Not run. A synthesis of the small top level gave 299,169 cells, most of them flops of register arrays, which cannot be placed on this machine in one run.
   * - EDF decision latency
     - The 2-cycle decision after ``ctx_pending`` holds for up to two jobs of running release chains arriving in one cycle and while a free arrival group remains. Three or more such arrivals in one cycle, which only the unit test makes, hold back EDF decisions until they are inserted.
   * - Configuration write before a doorbell
     - A PRIORITY, PERIOD or DEADLINE write to a context within three cycles before that context's own doorbell delays the doorbell's decision by up to two cycles.
   * - Release after an overrun
     - A release that falls within four cycles of the end-of-job issue that set it is seen up to NUM_CTX cycles later, so the 4-cycle bound is not guaranteed for it.
   * - Semaphore wake-up race
     - A semaphore change during the poll of a blocked SEM_WAIT can leave the wait blocked. ``test-cmd`` seed 2 ends with such a context blocked.
   * - Quadrant power between jobs
     - Quadrants are powered down after every GEMM, even when the next GEMM of the same shape follows at once, so each job pays the power-up handshake, and the idle state with quadrants powered and clock-gated does not occur.
   * - INT4 x INT4 in the direct layout
     - Two reads per k-step use the whole bandwidth of that operand's two feed ports, so a refused read is a lost k-step, and one cycle is lost per tile change.
   * - Post-processing mode change
     - Switching from an FP tile to an integer tile in ``mar_post`` costs up to 17 cycles.
   * - Full-shape edge tiles
     - ``mar_post`` merges a one-byte row of 16 columns or less by read-modify-write in every shape, so a full-shape edge tile that narrow costs a read per row. The bytes written are the same.
   * - FEATURES register
     - The FEATURES constant still reports the INT8 path only.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Preemption at tile boundaries and the resume point
     - Not built. ``preempt_req`` is held low, a started descriptor runs to its end, and RESUME stays invalid. ``mar_seq`` can stop at a tile boundary and resume from saved counters, and ``test-seq`` checks it, but ``mar_sched`` and ``mar_cmd`` do not use it. Reviews D6, D7, D8, D14, D15 and D17 apply to it.
   * - Standby prefetch
     - Not built. LEAD_TIME is stored and has no effect.
   * - Software abort of a context that is not running
     - An ABORT write to a context whose descriptor is not running, or is waiting on a semaphore, has no effect. The DMA abort of a context's commands is not driven. Reviews D13 and D14 apply.
   * - Budget abort of a non-GEMM descriptor
     - An overrun with OVERRUN_ABORT stops only a running GEMM.
   * - Periodic release restart
     - A periodic job that becomes pending long after its release time keeps its old release and deadline (review D9).
   * - Descriptor fetch and record errors
     - A failed descriptor fetch or record write leaves the end of the job as the specification does not yet state it (review D16).
   * - Non-GEMM descriptors behind a GEMM
     - A NOP or SEM_SIGNAL waits for its context to be dispatched, so a waiter on another context can stay blocked behind a long job (reviews D7 and D8).
