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
XFAIL_ROWS

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Reason
MISSED_ROWS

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
     - Not built. A started descriptor runs to its end, and RESUME stays invalid.
   * - Periodic release, release queue and standby prefetch
     - Not built. PERIODIC is stored but has no effect.
   * - Overrun abort (BUDGET_ABORT)
     - Overruns are detected and raise ERR_STATUS[0], but no descriptor is aborted.
   * - Software abort (SW_ABORT)
     - Not built. The DMA can abort one context's commands, but nothing drives it.
   * - Power measurement of zero-operand gating
     - See the power entry under missed targets.
   * - RAM macro mapping of ``mar_ram_1r1w``
     - Only ``mar_ram_sp`` maps to ``fakeram7_256x256``. The 64 Kbit descriptor buffer of ``mar_cmd`` synthesizes to flops.
   * - Full-size synthesis (``make synth``) and layout (``make pnr``)
     - Not run. Single units were synthesized and timed at the slow corner before placement (see the README).
