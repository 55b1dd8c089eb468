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
   * - ``pool_s1_standby_kept``, ``pool_third_preempts_second``
     - No preemption is resumed where the case expects one. Not diagnosed.
   * - ``preempt_release_k1024``, ``review_c1_int8_by_fp8_and_half``, ``review_e7_standby_slverr``
     - A preempting first tile starts 730 to 2,401 cycles after the running tile's end against 64 (1,853 in ``preempt_release_k1024``, 730 and 2,401 in ``review_c1_int8_by_fp8_and_half``, 1,779 in ``review_e7_standby_slverr``), although the release is covered by the lead time, so its standby loads were not in place at the tile end. Not diagnosed.
   * - ``review_c6_two_preemptors``, ``review_e9_abort_standby``, ``review_e15_standby_dispatched``
     - ``irq_err`` rises where the case expects no error (cycles 8,139, 40,426 and 5,013). Not diagnosed. On the one-instance sequencer the cause was a periodic job dispatched after its deadline.
   * - ``fmt_switch_ctx``
     - The gaps between the last k-step of one GEMM and the first of the next GEMM of another context are 201 to 678 cycles against 64. Not diagnosed.
   * - ``rand_113``
     - A random seed of the CI list. The decision at cycle 14,747 names context 31 while the discipline model finds only context 22 ready. The seed passes with the scheduler of this release and one sequencer instance, so the fault lies in how the pool and the scheduler meet. Not diagnosed.
   * - ``rand_101``, ``rand_115``, ``rand_105``, ``rand_22``, ``rand_106``, ``rand_25``, ``rand_29``, ``rand_109``, ``rand_114``, ``rand_110``, ``rand_33``
     - Random seeds outside the CI list, run with ``make regress`` on the RTL before this release's scheduler and sequencer changes and not run again. The first record of a job queued behind a job that missed its deadline carries DEADLINE_MISS while the rest of that job does not (101, 115). A dispatched GEMM that started no tile is replaced by a context with an equal key (109, 114). The running GEMM starts a tile after a decision for a context with a strictly lower key (105, 22). A decision names a worse context one cycle before the best one, next to a record of the better context (106, 25, 29). A decision names no context while one is ready (110, 33).
   * - ``test-seq-dual`` (check "stop late after the last tile start")
     - ``stop_valid`` of the pool rises two cycles after the start pulse of the front job's last tile, and the test allows one. The plan hands over in the cycle the last tile starts. The start bound is not affected by these cycles, and the run prints XFAIL while no other check fails.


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
   * - Tile gap between separate jobs
     - 201 to 678 cycles in ``fmt_switch_ctx``, against 64.
   * - ``formal-sched-prove``
     - After the EDF decision was rebuilt without its sorted array and arrival groups, and with the running and standby invariants added, ``make formal-sched-prove`` (PDR) timed out at its 480 s limit with 38 property outputs proved, having reached frame 8 on a heavily loaded machine. A second attempt, ``make formal-sched-induct``, was stopped before it finished and gave no result. The bounded tasks pass on the version with registered EDF keys at depth 10 for fixed priority and rate monotonic and at depth 7 for EDF, counting the reset step. The unbounded tasks were not run on that version.
   * - Coverage
     - ``make coverage`` was run on this release without the top-level cases and only on the units it does not change (``make coverage COVERAGE_TOP=0``), so the total and the plan points are not known, and sched, cmd, seq, post and top were not measured. Every measured unit is above 90% for lines and branches except the common wrappers, at 73.0% of lines and 85.7% of branches, because ``mar_sync`` and ``mar_reset_sync`` are instantiated only in ``mar_top`` and no unit test reaches them. Never reached: those two modules, the read-back of DISCIPLINE, STATUS, IRQ_ENABLE and ERR_ENABLE and two default arms in ``mar_regs``, the default arms of a state ``case`` in ``mar_feed``, ``mar_feed_fetch`` and ``mar_pwr``, and the age-limit ``else`` arm in ``mar_spad``.
   * - Timing closure
     - ``make synth-spad`` meets the slow corner with +58.90 ps at 123,998 cells and 64 macros. Its worst path runs from a request input through the bank arbiter to ``req_ready`` without a register, so in the engine it joins the requestor logic on both sides and must be timed by ``make synth``. ``make synth-pwr`` meets it with +624.01 ps at 454 cells, and the cell model of ``mar_cell`` has +528.43 ps inside the cell. ``make synth-seq`` meets it with +259.51 ps at 34,951 cells on the sequencer split into stages, and ``make synth-regs`` gave +563.68 ps at 77,619 cells in an earlier run. ``make synth-sched`` met it with +39.75 ps on the version before the drain bits, and the rebuilt scheduler, whose EDF choice formed every key inside the compares of its first stage, missed it by 471.45 ps at 240,926 cells (``make synth-sched``), on a path from a context's period register (``period[215]``) through 48 gates of key arithmetic and compares into the first-stage candidate register (``u_decide.cand_base_q``). The EDF keys are now summed into registers in the first stage and every pair of them is compared in the second. On that version ``make synth-sched`` meets the slow corner with +75.31 ps at 254,267 cells, and its worst path runs from the ``ctx_pending`` input through the ``live`` mask of the release queue into its entry registers (``u_release.u_release_queue.id_q``). ``make synth-cmd`` on the split ``mar_cmd`` gave 73,093 cells (8 macros) and missed the slow corner by 124.01 ps, on a path from the ``prod_idx`` input through the compare with each context's fetch index, the fetch arbiter of ``mar_cmd_port`` and the increment of ``fetch_idx_q``. Registering the compare was tried once and gave -155.69 ps at 73,700 cells, because synthesis merged the increment into the registered compare and put the arbiter ahead of it again, so that change was taken back. The second attempt registers a work bit per context, computed from ``prod_idx`` against both the fetch index and the fetch index plus one, with the grant selecting between them. On the RTL of commit b27fae8, ``make synth-cmd`` gives 73,702 cells (8 macros) and misses by 106.03 ps, with a total negative slack of -607.43 ps against -4,571.88 ps before. Synthesis again shared the increment of ``fetch_idx_q`` with the compare, so the worst path runs from a context's enable bit (``ctx_cfg[711]``) through the fetch arbiter and the increment into ``fetch_work_q``. After two attempts the miss stands at -106.03 ps. ``make synth-seq_dual`` on the pool as first built gave 105,660 cells and missed by 248.69 ps, on a path from the ``job`` input through the compare with a held standby job and the job placement of ``mar_seq_dual`` to ``pre_ready`` (``job_ready`` -74.87 ps). With the compare registered in ``mar_seq``, ``make synth-seq_dual`` on the RTL of commit cfce20b gives 105,418 cells and misses by 6.50 ps, on a combinational path from the ``abort_budget[3]`` input through the abort routing of ``mar_seq_dual`` and an instance's flush request to ``feed_flush_req``, which had +42.89 ps in the earlier run. The path from ``job`` to ``pre_ready`` now has +44.71 ps. Commit b27fae8 changes only drop terms that end in registers and was not synthesized again. On the RTL of commit a6059a7, ``make synth-feed`` meets the slow corner with +512.92 ps at 431,440 cells. Its worst path starts at the ``spad_req_ready`` input of port B0 and passes the B fetch's line take and buffer claim into ``need_q`` of a transposer, so in the engine it follows the scratchpad's arbiter path to ``req_ready``. ``make synth-dma`` meets it with +385.19 ps at 91,190 cells, on the combinational path from ``hi_cmd_valid`` to ``lo_cmd_ready``. Before the split state of urgent loads it gave +517.70 ps at 90,030 cells, from ``hi_cmd_valid`` into the burst split register of the read engine. ``make synth-post`` was stopped after 58 minutes with 60 of its modules mapped, because every lane's FP32 adders, multiplier and converter are mapped as modules of their own, so ``mar_post`` has no figure. ``make synth-array`` meets the slow corner with +529.71 ps at 31,585 cells (the array without its cells), on the version whose clock gates open during reset from a register of the reset. The version before that change gave +485.78 ps at 31,595 cells. The worst path is combinational from the ``a_valid[16]`` input through five gates to the ``busy`` output. The worst path into the cells has +1,364.79 ps, from a drain select register through its inverter (8 cells, 19.7 fF, 281 ps slew) and the ``drain_slot`` to ``drain_out`` arc of one cell into the next cell up. It replaces -2,523.48 ps at 30,507 cells on the previous structure, in which one drain select register drove a whole row group of cells through an unbuffered inverter of 4,030 ps and each quadrant reset drove every cell of the quadrant, with -23,773 ps on reset recovery. The drain shift and select now pass a register per half row of a quadrant (8 cells), and every row of a quadrant has its own reset synchronizer (16 cells). The first run, with one select register per whole row, gave the same +485.78 ps at 31,308 cells, but the inverter after each register drove 39.3 fF with a slew of 558 ps, over the 320 ps limit of the cell pins. In the cell model every cell's ``rst_n`` pin loads 27.7 fF and has no recovery arc, so the reset net of a row (443 fF, an ``AND3x1`` output with a slew of 6.2 ns) is not timed before placement. These 64 nets are the only capacitance and slew violations of the run, and placement must buffer them. A removal check of -5.32 ps remains at the slow corner from the ``rst_n`` input straight into an edge register. The whole engine has no complete figure. ``make synth`` built every unit netlist but that of ``mar_post`` on the RTL of commit a6059a7, and the timing of ``syn/top/sta.tcl``, run by hand with ``mar_post`` as a black box, gives -185,420.39 ps and a total negative slack of -95,277,648 ps. The worst path starts at the reset synchronizer of ``mar_top``, whose output drives 32,478 loads through one unbuffered inverter (146 ns), and ends at the enable of the clock gate of array row group 0, which takes the reset as data, so the set false path on asynchronous pins does not cover it. The array's clock gates now take a register of the reset instead of ``rst_n``, so that path no longer exists, but the linked timing was not run again and the engine has no new figure. Paths into and out of ``mar_post`` are not timed. Of the paths that end in ``mar_feed``, ``mar_dma``, ``mar_cmd``, ``mar_seq``, ``mar_spad``, ``mar_regs`` and ``mar_pwr`` every one meets. The closest between units is +50.01 ps, from the DMA read output queue pointer through the scratchpad arbiter to ``spad_req_ready`` of port B0 and through the B fetch into ``need_q`` of a feed transposer, so this chain has little margin left for placement. Into the array cells the worst path was the drain select miss of ``make synth-array`` before its fix, and out of them +1,445.16 ps. Paths from other units into ``mar_array`` and ``mar_sched`` lie behind the misses inside those units and are not known. The reports of ``syn/top/sta.tcl`` through the pins of each unit do not give the worst such path, because the report out of ``mar_dma`` gave +1,014.78 ps although the +50.01 ps path above leaves it, so the worst path of each unit is taken from its path group. The README lists them. A single Yosys run over the whole engine was stopped after an hour, before cell mapping, at over 5 GB. Its first check pass alone took 15 minutes on the feed transposers, whose reads the frontend elaborates as one copy of the whole buffer select per byte (1.7 million wire bits in one module). ``make synth`` now synthesizes every unit on its own, the top level with the units as black boxes, and times the linked netlists, and ``syn/feed/canonicalize.tcl`` merges the transposer copies first.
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
     - A two-core clean-clone ``.ci/run`` (``taskset -c 0,1``, so ``make jobs`` printed 2) of commit 0be28cd was stopped after 90 minutes with 103 of the 197 top-level cases run and everything else finished, and from the case times of the six-core run it needed about 120 minutes in all. The six-core run of this release used 14,169 seconds of processor time, which alone means at least 118 minutes on two cores. Both are over the 90-minute aim and at the 120-minute limit of a two-core CI run. The largest parts are the top-level cases (about 5,600 s), the mutants (3,898 s) and the top-level build (2,794 s). This release's eight-core clean-clone run (commit 2e83528) used 8,573 seconds of processor time, which alone means at least 71 minutes on two cores, and its two-core time was not measured, so the 90-minute aim is not shown to be met.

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
   * - Standby in the sequencer pool
     - In ``test-seq-dual`` at seeds 1 and 2 (not the CI seed), a standby taken while no instance was idle appears to start loading about 300 cycles after an ABORT of its context dropped it, and the run then stalls with no job taken. Whether the pool or the testbench's scheduler model is at fault is not known. A held standby whose context is disabled while no job runs is never dropped, so the pool does not report idle until the context is enabled or aborted. The Verilator build of the top level reports a combinational loop (UNOPTFLAT) through the DMA grant logic of ``mar_seq_dual``, which the RTL does not have as a loop in hardware terms but which was not examined further.
   * - Synthesis of this release's changes
     - The moving-key slots of ``mar_sched_decide`` and ``mar_sched_order``, and the power switch timeout of ``mar_pwr`` have not been synthesized. ``make synth-dma`` was run on the urgent loads (see Timing closure).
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

