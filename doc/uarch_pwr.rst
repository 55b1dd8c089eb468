Power control
=============

``mar_pwr`` sequences the power switch of each array quadrant and answers the AMBA Q-channel of the SoC power controller.
Each quadrant has its own sequencer, and one Q-channel state machine covers the whole engine.
``qreq_n`` and ``pwr_ack`` are synchronized in ``mar_top`` before they reach the unit.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``qreq_n``
     - in
     - Q-channel request, synchronized.
   * - ``qaccept_n``, ``qdeny``
     - out
     - Q-channel answers, each straight from a flop.
   * - ``qactive``
     - out
     - Work pending, a release armed, an AXI4-Lite transaction open, or any AXI4-Lite valid.
   * - ``pwr_req``, ``pwr_ack``
     - out, in
     - Power switch handshake per quadrant.
   * - ``quad_want``
     - in
     - Quadrants the sequencer needs for the running job.
   * - ``quad_on``
     - out
     - The quadrant is powered, out of reset, clocked and not isolated.
   * - ``quad_busy``
     - in
     - The quadrant holds live accumulators or an operand in flight.
   * - ``quad_rst_n``, ``quad_iso``, ``quad_clk_en``
     - out
     - Quadrant reset, isolation and clock enable, each straight from a flop.
   * - ``tile_take``
     - in
     - Quadrants of a tile accepted by the feed in this cycle (``tile_quads`` of ``mar_feed``).
   * - ``tile_drain``
     - in
     - Quadrants of a tile whose drain ended in this cycle (``drain_quads`` of ``mar_feed``).
   * - ``drop_valid``, ``tile_drop``
     - in
     - End of a feed flush (``flush_done``), with the number of dropped tiles per quadrant (``flush_quads``).
   * - ``ack_limit``
     - in
     - Acknowledge timeout in units of 16 cycles, from PWR_TIMEOUT. 0 acts as 1.
   * - ``quad_failed``
     - out
     - The quadrant is in ``PWR_FAILED``.
   * - ``fail_clear``
     - in
     - One-cycle pulse per quadrant from a PWR_FAILED write, already masked with ``quad_failed``.
   * - ``work_pending``, ``release_armed``, ``dma_idle``, ``axil_busy``, ``axil_valid_any``
     - in
     - Quiescence of the rest of the engine.
   * - ``axil_hold``
     - out
     - No new AXI4-Lite handshake may be taken.
   * - ``dispatch_hold``
     - out
     - No job may be dispatched.

Quadrant sequence
-----------------

After reset every quadrant is off, with ``pwr_req`` low, the reset asserted, the clock disabled and the outputs isolated.
The sequencer moves one step per cycle.

.. list-table::
   :header-rows: 1

   * - State
     - ``pwr_req``
     - ``quad_rst_n``
     - ``quad_clk_en``
     - ``quad_iso``
     - Next
   * - ``PWR_OFF``
     - 0
     - 0
     - 0
     - 1
     - ``PWR_UP_ACK`` when wanted, ``pwr_ack`` is low and power-up is allowed, ``PWR_FAILED`` when the acknowledge wait expires
   * - ``PWR_UP_ACK``
     - 1
     - 0
     - 0
     - 1
     - ``PWR_UP_RESET`` when ``pwr_ack`` is high, ``PWR_FAILED`` when the acknowledge wait expires
   * - ``PWR_UP_RESET``
     - 1
     - 1
     - 0
     - 1
     - ``PWR_UP_CLOCK``
   * - ``PWR_UP_CLOCK``
     - 1
     - 1
     - 1
     - 1
     - ``PWR_ON``
   * - ``PWR_ON``
     - 1
     - 1
     - 1
     - 0
     - ``PWR_DOWN_ISO`` when not wanted, not busy and holding no tile
   * - ``PWR_DOWN_ISO``
     - 1
     - 1
     - 1
     - 1
     - ``PWR_IDLE``
   * - ``PWR_IDLE``
     - 1
     - 1
     - 0
     - 1
     - ``PWR_UP_CLOCK`` when wanted and power-up is allowed, otherwise ``PWR_DOWN_RESET`` when not wanted and either nothing is due or the idle time is up
   * - ``PWR_DOWN_RESET``
     - 1
     - 0
     - 0
     - 1
     - ``PWR_DOWN_ACK``
   * - ``PWR_DOWN_ACK``
     - 0
     - 0
     - 0
     - 1
     - ``PWR_OFF`` when ``pwr_ack`` is low, ``PWR_FAILED`` when the acknowledge wait expires
   * - ``PWR_FAILED``
     - 0
     - 0
     - 0
     - 1
     - ``PWR_OFF`` on ``fail_clear``

``quad_on`` is high in ``PWR_ON`` only, three cycles after the synchronized ``pwr_ack`` rises.
The quadrant's flops are reset during the whole time it is unpowered, and its reset is released before its clock starts.

Tiles in flight
---------------

Each quadrant counts its tiles in flight in a four-bit counter.
The count rises when the feed accepts a tile whose shape uses the quadrant and falls when that tile's drain ends or when a flush drops it, so every accepted tile is counted down exactly once.
The quadrant holds a tile while its count is not zero.

A quadrant leaves ``PWR_ON`` only when it is not wanted, ``quad_busy`` is low and it holds no tile.
The array's busy is kept as a second condition, because ``drain_done`` comes with the last shift of a drain while ``quad_busy`` stays high for two more cycles.
The count covers the tiles that the array has not seen yet, from acceptance until the first k-step enters the quadrant, and a flush returns the count of dropped tiles at once.

The count stays within 10, which is seven tiles accepted and not started, the tile being issued and two tiles waiting for their drain.
A tile is accepted only into quadrants that are on, because the sequencer issues a tile only once its quadrants are on, and the count keeps them on.

Idle quadrants
--------------

A quadrant that is neither wanted nor busy and holds no tile leaves ``PWR_ON`` through ``PWR_DOWN_ISO`` into ``PWR_IDLE``.
There it stays powered and out of reset, with its clock enable low and its outputs isolated, so none of its flops toggle and its neighbours see it exactly as if it were off.
Nothing is due when ``work_pending`` and ``release_armed`` are both low.
``work_pending`` is the OR of ``ctx_pending`` of every context and the sequencer's busy state, so it stays high between two GEMMs of one job or of one context, and also for a disabled context with pending descriptors. It falls once the record response of the last descriptor has arrived.

.. list-table::
   :header-rows: 1

   * - Case in ``PWR_IDLE``
     - Action
   * - Wanted, power-up allowed
     - Wake through ``PWR_UP_CLOCK``. ``quad_on`` rises two cycles after ``quad_want``, with no switch handshake and no reset.
   * - Not wanted, nothing due
     - Power down at once through ``PWR_DOWN_RESET``.
   * - Not wanted, work due, 4,096th cycle in ``PWR_IDLE``
     - Power down through ``PWR_DOWN_RESET``.
   * - Otherwise
     - Stay.

A 12-bit counter per quadrant counts the cycles in ``PWR_IDLE`` and clears in every other state.
The limit (``IdleCycles``, 4,096 cycles, 7.7 us at 533 MHz) bounds the leakage of a quadrant that a long run of smaller-shape GEMMs leaves unused, and it is long against the gap between two GEMMs, which is a few hundred cycles of descriptor decode and operand loads.
``release_armed`` carries no release time, so an armed release holds an idle quadrant for up to the full limit, however far off the release is.

A sequence always runs to its end.
A quadrant wanted again during ``PWR_DOWN_ISO`` passes through ``PWR_IDLE`` and wakes from there, and one wanted again during ``PWR_DOWN_RESET`` or ``PWR_DOWN_ACK`` first reaches ``PWR_OFF`` and then starts up.
An unused quadrant is clocked for at most three cycles, the ``PWR_UP_CLOCK``, ``PWR_ON`` and ``PWR_DOWN_ISO`` of a power-up that ran to its end after the want fell.

Power-up and the wake from ``PWR_IDLE`` are allowed in ``Q_RUN``, ``Q_DENIED`` and ``Q_CONTINUE`` only.
A quadrant is never powered down while ``quad_busy`` is high or it holds a tile, and ``quad_busy`` may only rise while the quadrant is on, which holds because the sequencer issues a tile only into quadrants with ``quad_on`` set.

Acknowledge timeout
-------------------

Each quadrant counts the cycles it waits for its switch in a 20-bit counter (``ack_count_q``), which clears in every cycle that does not continue a wait.
The quadrant waits in these cases:

.. list-table::
   :header-rows: 1

   * - State
     - Waits for
   * - ``PWR_UP_ACK``
     - ``pwr_ack`` high
   * - ``PWR_DOWN_ACK``
     - ``pwr_ack`` low
   * - ``PWR_OFF``, wanted, power-up allowed
     - ``pwr_ack`` low, left high by an earlier request

The wait expires in a cycle whose count has its low four bits all ones and its upper 16 bits at or above ``ack_limit`` - 1, with a limit of 0 taken as 1.
An unchanged limit therefore ends the wait after exactly 16 x ``ack_limit`` cycles, and a limit lowered below the time already waited ends it at the next 16-cycle step.
The counter never passes 16 x 65,535 - 1, so it cannot wrap.
The comparison uses ``ack_limit`` - 1, computed once for all quadrants, against the upper counter bits, which keeps the path to 16 bits.

On expiry the quadrant enters ``PWR_FAILED``, whose switch controls are those of ``PWR_OFF``.
Because the controls come from flops loaded with the next state, a failed power-up drops ``pwr_req`` at the same edge at which ``quad_failed`` rises, 16 x ``ack_limit`` cycles after ``pwr_req`` rose.
The request is dropped so that a switch that finishes late powers back down instead of leaving an isolated quadrant powered.
The quadrant ignores ``quad_want`` and ``pwr_ack`` in ``PWR_FAILED``, and leaves only on ``fail_clear``, to ``PWR_OFF``, from where a new power-up once more waits for ``pwr_ack`` to be low.
The wait on an old acknowledge in ``PWR_OFF`` is only counted while power-up is allowed, so a stopped engine, whose quadrants are all off, never has a quadrant fail.

``mar_regs`` holds the limit in PWR_TIMEOUT (reset value ``0x400``, 16,384 cycles), reads ``quad_failed`` as PWR_FAILED and sets ERR_STATUS[4] on every rising bit of ``quad_failed``, which it detects against a registered copy.
A PWR_FAILED write is masked with ``quad_failed`` in its own cycle and sent as a one-cycle ``fail_clear``, so a write that races a failure never clears it.

``mar_top`` retires the job that needs a failed quadrant through the existing abort path.
``abort_power_now`` is the running context (``ctx_running``) in every cycle in which ``quad_want`` and ``quad_failed`` share a bit.
It is ORed with the overrun and software aborts into ``seq_abort_pend``, where, with ``seq_abort_budget`` clear, it stops the sequencer job as a software abort.
The job starts no tile, because its first tile waits for every wanted quadrant to be on, and it is retired as SW_ABORT once its issued loads have completed. ``mar_cmd`` then retires the rest of the job as SKIPPED.
``quad_want`` holds the needs of the job in the sequencer, which is the running context's job while a single sequencer runs one job at a time.
A job that has started a tile cannot meet a failure, because its quadrants are all on and stay on while wanted.

Q-channel
---------

.. list-table::
   :header-rows: 1

   * - State
     - ``qaccept_n``
     - ``qdeny``
     - Holds
     - Next
   * - ``Q_RUN``
     - 1
     - 0
     -
     - ``Q_REQUEST`` when ``qreq_n`` is low
   * - ``Q_REQUEST``
     - 1
     - 0
     - ``axil_hold``
     - ``Q_STOPPED`` when quiescent, ``Q_DENIED`` when settled is low or a quadrant is wanted, holds a tile or has failed, otherwise stay
   * - ``Q_STOPPED``
     - 0
     - 0
     - ``axil_hold``, ``dispatch_hold``
     - ``Q_EXIT`` when ``qreq_n`` is high
   * - ``Q_EXIT``
     - 0
     - 0
     -
     - ``Q_RUN``
   * - ``Q_DENIED``
     - 1
     - 1
     -
     - ``Q_CONTINUE`` when ``qreq_n`` is high
   * - ``Q_CONTINUE``
     - 1
     - 1
     -
     - ``Q_RUN``

The engine is settled when no work is pending, no release is armed, the DMA and the command unit are idle and the AXI4-Lite slave has no open transaction.
It is quiescent when it is settled and every quadrant is in ``PWR_OFF``.
A settled engine with no quadrant wanted has every powered quadrant on its way down, because nothing is due, so ``Q_REQUEST`` waits for them instead of denying.
A settled engine holds no tile, which an assertion checks. A tile count left behind would therefore deny the request rather than hold the register slave.
The wait ends with an accept, unless work or a want appears first, and it is bounded by the drain of a busy quadrant, the power-down steps and the acknowledge timeout.
A switch that never drops ``pwr_ack`` fails its quadrant when the timeout expires, and the request is denied in the next cycle, which also releases ``axil_hold``.
With the largest PWR_TIMEOUT the register slave can therefore be held for 1,048,560 cycles (2.0 ms at 533 MHz).
A failed quadrant is not in ``PWR_OFF``, so the engine is never quiescent while one exists and every later request is denied.
With every quadrant already off, the decision is taken in the first cycle of ``Q_REQUEST``, so the request is answered two cycles after ``qreq_n`` falls at the unit.
Because ``axil_hold`` is already high in that cycle, no register access can start between the decision and the stop.
An AXI4-Lite valid that arrives while stopped waits until ``qreq_n`` rises, and it raises ``qactive`` without a flop in the path so that the controller can restart the clock.

Properties
----------

Every property is written as concurrent SVA at the end of ``mar_pwr`` and is checked in simulation.
The same properties are proved on ``mar_pwr`` by SymbiYosys with ``abc pdr``, an unbounded proof (``make formal-pwr``).

.. list-table::
   :header-rows: 1

   * - Property
     - Proof
   * - ``qaccept_n`` falls only after a cycle in which the engine was quiescent.
     - Proved
   * - While ``qaccept_n`` and ``qreq_n`` are both low, the engine is quiescent.
     - Proved
   * - ``qaccept_n`` low and ``qdeny`` high never occur together.
     - Proved
   * - A busy quadrant is powered, out of reset and clocked.
     - Proved
   * - ``pwr_req`` falls only while the quadrant is isolated with its clock off.
     - Proved
   * - ``quad_clk_en`` is high only while the quadrant is powered and out of reset.
     - Proved
   * - Isolation is removed only while the quadrant is on.
     - Proved
   * - While ``qaccept_n`` and ``qreq_n`` are both low, no work is pending.
     - Proved
   * - A quadrant that is neither wanted nor busy and holds no tile is clocked for at most three cycles in a row.
     - Proved
   * - A quadrant that holds a tile is on.
     - Proved
   * - ``quad_rst_n`` falls only after a cycle in which the quadrant was not wanted.
     - Proved
   * - ``quad_rst_n`` falls only after a cycle in which nothing was due or the idle time was up.
     - Simulation only
   * - A failed quadrant has ``pwr_req`` low, is isolated, in reset, unclocked and not on.
     - Proved
   * - ``pwr_req`` is low in the cycle after a cycle in ``PWR_FAILED``.
     - Proved
   * - A quadrant fails only after a cycle in which ``pwr_ack`` differed from ``pwr_req``.
     - Proved
   * - ``qaccept_n`` is never low while a quadrant is failed.
     - Proved
   * - The acknowledge counter stays below 16 x 65,535.
     - Simulation only
   * - A tile is accepted only into a quadrant that is on.
     - Simulation only
   * - The tile count never falls below zero and never passes 10.
     - Simulation only
   * - A settled engine holds no tile.
     - Simulation only

The proof assumes that reset is asserted in the first cycle, that ``quad_busy`` rises only while the quadrant is on, that a tile is taken only into a quadrant that is on and wanted, that the reports never take the count below zero or above 10 (the wrapper keeps its own copy of the count from the same reports), and that while ``axil_hold`` is high none of ``work_pending``, ``release_armed`` and ``axil_busy`` rises and ``dma_idle`` does not fall.
``pwr_ack``, ``qreq_n``, ``quad_want``, ``ack_limit`` and ``fail_clear`` are unconstrained, so the properties hold for every limit, for a limit that changes at any time and for a clear in any cycle.

Verification
------------

``make test-pwr`` drives the unit for 200,000 cycles against a power switch model with an acknowledge delay of 1 to 6 cycles, a Q-channel controller that follows the protocol, random wants and busy periods, and a reset in mid-traffic.
Epochs of 25,000 cycles alternate between fast random traffic and steady traffic, in which work stays pending and wants change about every 3,000 cycles, so that idle quadrants reach the time limit.
Tiles are taken into quadrants that are on and wanted in the shapes of full, half and quarter tiles, drained oldest first and dropped youngest first by random flushes of one to seven tiles, and work stays pending while a tile is in flight.
The testbench keeps its own model of the idle policy and checks the order of every switch step, that a quadrant holding a tile stays on, ``quad_on``, that an unused quadrant stops its clock at once, that an idle quadrant powers down exactly when the policy says and wakes when wanted, that a request is denied only for pending work, a transfer or a wanted quadrant, the bound on the answer time, the holds and ``qactive``.
The random part runs with ``ack_limit`` at 2 (32 cycles) and fails if any quadrant fails.

Directed cases follow, each after a reset, with one switch of the model stuck.

.. list-table::
   :header-rows: 1

   * - Case
     - ``ack_limit``
     - Checks
   * - Acknowledge stuck low on power-up
     - 0, 1, 37, 65,535
     - The want and the work go away and a Q-channel request arrives during the stall. The request stays unanswered with ``axil_hold`` high, ``pwr_req`` falls and ``quad_failed`` rises exactly 16 x limit cycles after ``pwr_req`` rose, and ``qdeny`` rises and ``axil_hold`` falls one cycle later. While failed, the quadrant is not requested when wanted and a new request is denied. After the switch is repaired and the clear, the quadrant powers up, runs, powers down and a request is accepted.
   * - Acknowledge stuck high on power-down
     - 0, 1, 200, 65,535
     - As above from the fall of ``pwr_req``. Then a clear with the switch still stuck and a want fail the quadrant again from ``PWR_OFF`` without raising ``pwr_req``. After the repair and a second clear, normal operation as above.
   * - Limit lowered during a wait
     - 1,000, then 10
     - The quadrant fails within 16 cycles of the change.
   * - Clear of working quadrants
     - 2
     - A clear of every quadrant while one is on changes nothing.
   * - Dropped tiles
     - 2
     - Four tiles (two full, one half, one quarter) keep every quadrant on for 50 cycles with nothing wanted or busy. One full tile drains, the quadrants stay on and a request is denied. A flush drops the other three, and every quadrant then powers down and a request is accepted.

Every directed cycle checks that a failed quadrant is off and isolated and that the engine never accepts with a failed quadrant.

.. list-table::
   :header-rows: 1

   * - Seed 5
     - Count
   * - Accepts (of them after a power-down)
     - 181 (123)
   * - Denies
     - 3,058
   * - Power-ups
     - 4,860
   * - Wakes from ``PWR_IDLE``
     - 1,481
   * - Idle time-outs with work pending
     - 10
   * - Tiles taken, and dropped by flushes
     - 2,967, 136
   * - Quadrant cycles on only because of a tile
     - 15,290
   * - Switch failures in the directed cases
     - 13

With the quadrant leaving ``PWR_ON`` on want and busy alone, as before the count was added, ``make test-pwr`` fails at cycle 179 on a quadrant that is not on with five tiles in flight, and ``make formal-pwr`` finds a counterexample at step 12 to the property that a quadrant holding a tile is on.
