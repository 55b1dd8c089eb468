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
   * - none
     - Every top-level case and unit test passes on the design as it stands. ``dv/xfail.txt`` is empty.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
   * - ``formal-sched-prove``
     - The unbounded scheduler proof (abc pdr) was undecided within its 480 s limit before the release chains were added, and it was not run on the design with them. No strengthening invariants have been added. Only the bounded proofs (depth 10, and 7 for EDF, counting the reset step) run in ``make formal``. The EDF depth of seven steps predates the input registers, and which scenarios it now reaches was not examined.
   * - ``formal-cmd``, bounded task
     - The properties that the consumer index never passes the producer index and that records name submitted descriptors are proved to depth 24 only, and the first record appears near step 22.
   * - Mutants M20 and M21
     - Both survive their unit tests and are waived, the two waivers allowed. Each is believed equivalent (a reset value that is only read after a load, an out-of-range loop iteration), but the eqy proofs in ``dv/mutants/eqy`` did not run to completion.
   * - Power at full size
     - The 35.0% reduction was measured on an 8x8 array before placement. The 32x32 array was not measured, because its gate-level simulation is too slow.
   * - Timing closure
     - Only single units were synthesized and timed, at the slow corner before placement with ideal clocks. ``mar_cmd`` has 1 ps of slack. Full-size synthesis and layout were not run.
   * - ``mar_sched`` timing
     - ``make synth-sched`` met 1.876 ns with 82 ps of slack before the last three scheduler changes, which were not synthesized again (see ``uarch_sched.rst``). The unit is timed alone, before placement, with ideal clocks.
   * - EDF decision latency
     - The 2-cycle decision after ``ctx_pending`` holds for up to two jobs of running release chains arriving in one cycle and while a free arrival group remains. Three or more such arrivals in one cycle, which only the unit test makes, hold back EDF decisions until they are inserted.
   * - Configuration write before a doorbell
     - A PRIORITY, PERIOD or DEADLINE write to a context within three cycles before that context's own doorbell delays the doorbell's decision by up to two cycles, because the scheduler registers its configuration inputs and applies the new keys first. Writes to other contexts do not delay it, and an ENABLE write is selected early enough.
   * - Release after an overrun
     - A release that falls within four cycles of the end-of-job issue that set it (a job that ended after its next release time) is seen once its release queue entry is inserted, up to NUM_CTX cycles later, so the 4-cycle bound is not guaranteed for it.
   * - Feed after a short K block
     - A K-major tile whose last 32-k block is shorter than 20 steps loses up to 19 cycles before the next block, and a direct-layout block under 5 steps up to 4 cycles.
   * - Store error strobes
     - After a write error, up to two W beats that were already presented keep their strobes, because AXI forbids changing a presented beat. The specification asks for zero strobes on owed beats.
   * - Semaphore wake-up race
     - The ``mar_cmd`` unit test now lands a semaphore change during the poll of a blocked SEM_WAIT about a thousand times per seed and checks that a wait whose counter has reached its target wakes within two polls. A copy of ``mar_cmd`` that drops the re-arm still passes all three seeds, because a later change of any semaphore re-polls the wait within that time.
   * - Idle toggle activity
     - Not measured. Array flops sit behind quadrant and row-group clock gates that close while no wavefront or drain is in them, and post-processing registers load only with valid data, but no test counts toggles while the engine is idle.
   * - Q-channel at the top level
     - The top-level test of ``qreq_n`` falling with a split AW/W or with RREADY held low is not built. The rule is covered by ``formal-pwr`` and ``test-pwr`` at unit level.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - FP8 (E4M3, E5M2) with FP32 accumulation
     - Not built. The feed, cell and post unit carry no FP8 path, and such a descriptor is retired as DECODE_ERROR.
   * - INT8 x INT4 and INT4 x INT4
     - The cell multiplies INT4 operands, but the feed does not unpack INT4, so such a descriptor is retired as DECODE_ERROR.
   * - Half and quarter shapes
     - The array and power control gate unused quadrants, but the sequencer and post unit run the full shape only, so other shapes are retired as DECODE_ERROR.
   * - K chunks with partial sums (0 < Kc < K)
     - Not built. Retired as DECODE_ERROR.
   * - FP32 and FP8 outputs
     - Not built. Retired as DECODE_ERROR.
   * - Preemption at tile boundaries and the resume point
     - Not built. ``preempt_req`` is held low, a started descriptor runs to its end, and RESUME stays invalid.
   * - Standby prefetch
     - Not built. LEAD_TIME has no effect. Periodic release and the release queue are built.
   * - Overrun abort (BUDGET_ABORT)
     - Overruns are detected and raise ERR_STATUS[0], but no descriptor is aborted.
   * - Software abort (SW_ABORT)
     - Not built. The DMA can abort one context's commands, but nothing drives it, and the ABORT register has no effect.
   * - Power measurement of zero-operand gating
     - See the power entry under missed targets.
   * - RAM macro mapping of ``mar_ram_1r1w``
     - Only ``mar_ram_sp`` maps to ``fakeram7_256x256``. The 64 Kbit descriptor buffer of ``mar_cmd`` synthesizes to flops.
   * - Full-size synthesis (``make synth``) and layout (``make pnr``)
     - Not run. Single units were synthesized and timed at the slow corner before placement (see the README).
