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
     - Quadrants the sequencer needs for the running or next job.
   * - ``quad_on``
     - out
     - The quadrant is powered, out of reset, clocked and not isolated.
   * - ``quad_busy``
     - in
     - The quadrant holds live accumulators or an operand in flight.
   * - ``quad_rst_n``, ``quad_iso``, ``quad_clk_en``
     - out
     - Quadrant reset, isolation and clock enable, each straight from a flop.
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
     - ``PWR_UP_ACK`` when wanted, ``pwr_ack`` is low and power-up is allowed
   * - ``PWR_UP_ACK``
     - 1
     - 0
     - 0
     - 1
     - ``PWR_UP_RESET`` when ``pwr_ack`` is high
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
     - ``PWR_DOWN_ISO`` when neither wanted nor busy
   * - ``PWR_DOWN_ISO``
     - 1
     - 1
     - 1
     - 1
     - ``PWR_DOWN_CLOCK``
   * - ``PWR_DOWN_CLOCK``
     - 1
     - 1
     - 0
     - 1
     - ``PWR_DOWN_RESET``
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
     - ``PWR_OFF`` when ``pwr_ack`` is low

``quad_on`` is high in ``PWR_ON`` only, three cycles after the synchronized ``pwr_ack`` rises.
A sequence always runs to its end, so a quadrant that is wanted again during a power-down first reaches ``PWR_OFF`` and then starts up.
The quadrant's flops are reset during the whole time it is unpowered, and its reset is released before its clock starts.

Power-up is allowed in ``Q_RUN``, ``Q_DENIED`` and ``Q_CONTINUE`` only.
A quadrant is never powered down while ``quad_busy`` is high, and ``quad_busy`` may only rise while the quadrant is on, which holds because the sequencer issues a tile only into quadrants with ``quad_on`` set.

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
     - ``Q_STOPPED`` when quiescent, otherwise ``Q_DENIED``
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

The engine is quiescent when no work is pending, no release is armed, the DMA and the command unit are idle, every quadrant is in ``PWR_OFF`` and the AXI4-Lite slave has no open transaction.
The decision is taken in the first cycle of ``Q_REQUEST``, so a request is answered two cycles after ``qreq_n`` falls at the unit.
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

The proof assumes that reset is asserted in the first cycle, that ``quad_busy`` rises only while the quadrant is on, and that while ``axil_hold`` is high none of ``work_pending``, ``release_armed`` and ``axil_busy`` rises and ``dma_idle`` does not fall.
``pwr_ack``, ``qreq_n`` and ``quad_want`` are unconstrained.

Verification
------------

``make test-pwr`` drives the unit for 200,000 cycles against a power switch model with an acknowledge delay of 1 to 6 cycles, a Q-channel controller that follows the protocol, random wants and busy periods, and a reset in mid-traffic.
It checks the order of every switch step, ``quad_on``, the bound on power-up and power-down time, the holds and ``qactive``.
With seed 5 it sees 117 accepts, 6,542 denies and 12,916 power-ups.
