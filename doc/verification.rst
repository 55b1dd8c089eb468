Marinette-MXU verification
==========================
The top-level testbench drives ``mar_top`` in its shipped configuration through its ports only.
A second build of the same testbench drives ``mar_top_small`` (see `Small configuration`_).
Expected results come from a transaction-level reference model in Python that is written from the interface specification and never from the design.
Every case is run from random initial state (``+verilator+rand+reset+2`` with ``--x-initial unique``), with a fixed seed derived from the case name and with assertions enabled.

Testbench
---------

The testbench is plain SystemVerilog on Verilator, with modules and tasks and no class library.

.. list-table::
   :header-rows: 1

   * - Component
     - File
     - Function
   * - Testbench top
     - ``dv/top/mar_tb_top.sv``
     - Clock, reset, the AXI4-Lite master, the monitors, the scoreboard and the measurement of targets.
   * - AXI4 memory
     - ``dv/top/mar_tb_axi_mem.sv``
     - Sparse memory slave with read and write-response latency, random stalls on every channel, out-of-order return between IDs, interleaved read beats and SLVERR or DECERR on chosen address ranges. It checks the master's protocol.
   * - Power and Q-channel
     - ``dv/top/mar_tb_pwr.sv``
     - Each ``pwr_ack`` follows its ``pwr_req`` after a delay drawn for every request between two settings, not aligned to the clock. A switch can be made to stop answering at a chosen power-up or power-down request of its quadrant, after which its acknowledge never changes again. It checks the device side of the Q-channel and the power switch handshake. ``qreq_n`` is driven by the testbench.
   * - Software driver
     - ``dv/top/mar_tb_driver.c``
     - Builds descriptors and programs contexts with the offsets and field macros of ``sw/mar_regs.h``, called through DPI-C.
   * - Reference model
     - ``dv/model/mar_model.py``
     - Descriptor decode and checks, SKIPPED propagation, semaphores, and the GEMM in every mode, output format, shape and K chunk, with post-processing.
   * - Discipline model
     - ``dv/model/sched_model.py``
     - Checks every decision, dispatch, tile and record of a recorded trace against the ready set, the periodic releases, the preemption rules and the deadlines, and counts value changes in the idle dump.
   * - Case expansion
     - ``dv/model/mar_case.py``
     - Turns a case description into the driver's stimulus, the initial memory image and the expected memory and registers.
   * - Scheduling case generator
     - ``dv/model/gen_sched_cases.py``
     - Writes the scheduling, preemption, power and Q-channel cases from fixed seeds.

Verilator cannot suspend an exported DPI task, so the driver does not call the bus itself.
It returns one operation at a time (register write, doorbell, read with an expected value, poll, wait, reset, check), and the testbench performs it with its own AXI4-Lite tasks.
Descriptors are written into the memory model through an exported function.

Flow of a case
~~~~~~~~~~~~~~

A case is a small JSON description in ``dv/tests/cases``, written by ``dv/model/gen_cases.py`` from fixed seeds.
``mar_case.py`` places operands, bias and scale vectors at the requested alignment and strides, fills every output region and a 64-byte guard band around it with random bytes, and assigns each enabled context its own scratchpad window sized for its largest GEMM.
The model then runs the rings and writes ``expect.hex``, which holds for every line the expected bytes, a compare mask and a mask of the bytes the engine may write.

The testbench loads the initial image, resets the engine, runs the driver's program, polls each context's CONSUMER until the model's final index, and then checks registers, interrupt lines and memory.
``dv/top/run_cases.py`` expands each case, runs the simulator once per case, runs the discipline model on the trace where the case asks for it, and prints one line per case.
The discipline model also writes ``sched.txt`` beside the trace, with one line per preemption, resumption, release and idle window.

Timed stimulus
~~~~~~~~~~~~~~

A case can place these commands in its ``prologue``, ahead of the program that ``mar_case.py`` writes, or in its ``epilogue``, which runs after the final checks.
An event is ``cycle``, ``time``, ``tile_start``, ``tile_end``, ``dispatch``, ``record``, ``record_issue``, ``decision`` or ``doorbell``, with a context number or ``any`` and a count.
``record`` counts the write response of a completion record and ``record_issue`` its AW handshake.
Events are counted from the point where ``after`` is read, and for ``defer_doorbell`` from the point where the held doorbell is reached.
Each background operation runs in a thread of its own, so several can fire in the same cycle and then take the AXI4-Lite master in turn.
For ``time`` the count is the time base value, as estimated by the testbench from reset and from its own writes of PRESCALER and TIME_LO.

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``after <event> <ctx> <count> <delay> <command>``
     - Runs the one-operation command in the background, ``delay`` cycles after the event count is reached. Background operations share the AXI4-Lite master with the program and take it in turn.
   * - ``defer_doorbell <ctx> <event> <ctx> <count> <delay>``
     - Holds back the next doorbell of the context until the event, while the program goes on.
   * - ``abort <ctx>``
     - Writes 1 to the context's ABORT register.
   * - ``sample_ctx <ctx> <register>``
     - Reads RESUME, RESUME_TILE or STATUS of the context and writes the value to the trace, where the discipline model checks it.
   * - ``qreq <accept|deny|either> <cycles>``
     - Drives ``qreq_n`` low with the AXI4-Lite master idle, checks the answer, stays stopped for the given cycles after an accept, and returns the channel to run.
   * - ``q_split_write <addr> <data> <gap>``
     - Gives AW alone, drives ``qreq_n`` low, gives W ``gap`` cycles later, takes B, and then waits for either answer.
   * - ``q_held_read <addr> <gap>``
     - Gives AR, drives ``qreq_n`` low, keeps RREADY low for ``gap`` cycles, takes R, and then waits for either answer.
   * - ``idle_window <cycles> <quiet>``
     - Dumps the array and post-processing for the given cycles. With ``quiet`` set no value may change, and otherwise some value must change. Verilator keeps dumping after the window, so the window should close the case's activity, and the dump is deleted once counted.
   * - ``sched standby <ctx>``
     - Preemptions by the context must start within 64 cycles of the running tile's end, because its first tile is staged within the lead time.
   * - ``sched expect_status <ctx> <index> <code>``
     - The record of that descriptor must carry the status code.
   * - ``sched idle_powered <mask>``
     - The quadrants that must stay powered through every idle window of the case.
   * - ``sched preemptions <n>``
     - Exactly this many suspended descriptors must be dispatched again, so that a case cannot pass without the preemptions it is written for.
   * - ``abort_at_dispatch <ctx> <count> <offset>``
     - Gives the AW of a write of 1 to the context's ABORT register, and then W in the cycle of the count-th dispatch of the context after the AW, plus ``offset`` cycles (0 to 7). For offset 0 the W valid follows ``trace.dispatch_valid`` in the same cycle. The W handshake is written to the trace, and the discipline model fails the case when it does not fall on that dispatch plus the offset.
   * - ``sched expect_tiles <ctx> <index> <n>``
     - The descriptor must start exactly this many tiles, counted across its resumptions.
   * - ``sched loads_in_flight <ctx> <index>``
     - The first ABORT write to the context must fall between two read beats of the descriptor's first-tile operand lines, so that a case cannot pass when its abort misses the loads it is written for.
   * - ``sched abort_in_record <ctx> <index>``
     - The first ABORT write to the context must fall between the AW handshake of the descriptor's record and its write response.
   * - ``sched overrun_window <ctx> <index> <draining|suspended>``
     - The budget of the descriptor's job, with OVERRUN_ABORT, must pass at least 20 cycles inside a window taken from the trace, or the case fails. The overrun is taken as BUDGET cycles after the job's first tile start. The window opens at the later of the decision for a strictly better context while the descriptor ran and the end of its last tile before the next job's first tile, and it closes at that first tile, where the count ends. For ``draining`` it closes no later than the write latency after that tile's end, before the store of the tile's block can have its response, and the GEMM must store a block at every tile (Mb = Nb = 1 and no K chunks). For ``suspended`` it opens no earlier than 720 cycles after that tile's end, the longest time the specification gives from a last tile's end to the next GEMM of a context at 4-cycle latencies, with any write latency above 4 cycles added, and after the last read beat of the job's operands. The latencies are read from ``tb.cfg``, and ``suspended`` needs a memory without stalls.
   * - ``sched abort_window <ctx> <index> <draining|suspended>``
     - The first ABORT write to the context after the descriptor's first tile must fall at least 20 cycles inside the window that ``overrun_window`` gives for the phase, or the case fails. For ``suspended`` the window also opens no earlier than the first dispatch of another context after the decision that stopped the descriptor, which suspends it.
   * - ``sched within_budget <ctx> <index> <retired|arrival>``
     - Written by ``mar_case.py`` for each job that the case names in ``within_budget``. The job must be charged at least 20 cycles less than its BUDGET, counting each run from its first tile to the next job's first tile or to the record AW of the job's last descriptor, whichever comes first. BUDGET is the value of the last write before the doorbell that made the job pending, and a BUDGET write while the job is pending fails the case. The point names the wrong charge that the case is written against, which must pass BUDGET by 20 cycles. For ``retired`` the job's record AW comes before the next job's first tile, and a count up to that tile passes. For ``arrival`` the job is rung after the record AW of its context's previous job and before the next job's first tile after that job, and a count that also charged it from the doorbell to that tile stays below BUDGET there and passes it before the job's last tile starts.
   * - ``write_before_doorbell <ctx> <addr> <data> <idle>``
     - Places a register write ahead of the next doorbell of the context. Both take the AXI4-Lite master together. The write is given with AW and W in one cycle, B is taken at once, and the doorbell's AW and W are given ``idle`` cycles after the write's B handshake. Both transfers must be taken at the first edge they are offered, or the case fails, so the distance between the two W handshakes is fixed by ``idle``. It is printed as ``write_before_doorbell ... w_to_w=<n>``.
   * - ``sched named_at_doorbell <ctx>``
     - A decision naming the context must come within 4 cycles of the W handshake of its placed doorbell.
   * - ``q_read_during <accept|deny|either> <addr> <mask> <value> <delay>``
     - Drives ``qreq_n`` low with the AXI4-Lite master idle, and offers a read ``delay`` cycles later while the request waits. The read must not be taken before the answer, and must end within 8 cycles of it. Its data is compared under the mask. Only a denial can meet the 8 cycles.
   * - ``sched power_abort <ctx> <index>``
     - The descriptor may be retired as SW_ABORT without an ABORT write, because its shape needs a failed quadrant.
   * - ``sample <register>``, ``sample_sem <s>``
     - Reads a global register or a semaphore and writes the value to the trace.
   * - ``dump_mem``
     - Writes every line that the engine wrote to ``memdump.hex``, with its final data and the mask of the bytes written.
   * - ``sched start_bound report``
     - Preemption starts are written to ``sched.txt`` and do not fail the case.
   * - ``sched standby_kept <ctx>``
     - A preempting first tile of the context must find each line of its first-tile operands read only once, so that a standby given up and loaded again fails even when the reload meets the bound. The case's operands must share no line between rows.
   * - ``sched decisions_name <ctx> <event> <ctx> <count> <event> <ctx> <count>``
     - Every decision from the cycle of the first event up to the cycle of the second, that cycle excluded, must name the context, and at least one decision must fall there. This finds a context that leaves the ready set for fewer cycles than the decision check allows. An event is ``doorbell``, ``dispatch``, ``decision``, ``record_issue`` or ``record`` of a context or of ``any``, or ``tile_start`` or ``tile_end`` of ``any``, and it is the count-th such line of the trace. A decision is counted under the context it names.
   * - ``expect_qactive <cycles>``
     - For the given cycles, ``qactive`` must be high in every cycle in which a descriptor has been pending for 3 cycles or more, counted from the testbench's doorbells and record write responses. A window without such a cycle fails.

Further keys of a case feed the model.
``aborts`` lists the descriptors that the stimulus aborts, each as a context, an index and ``sw``, ``budget`` or ``quadrant_failed``. A descriptor given as ``quadrant_failed`` is retired as SW_ABORT with its output left unwritten, because it starts no tile.
``within_budget`` lists jobs, each as a context, the index of one of its descriptors and a point (see ``sched within_budget``), that are charged below their BUDGET, so that the model knows them not to set ERR_STATUS[0].
``budget_write`` of a context gives a descriptor index and a value. The value is written to the context's BUDGET right before the held doorbell of its first ``late_doorbell`` entry, which must start at that index (``write_before_doorbell`` with no idle cycle), and the model applies it from that descriptor on.
``deadline_miss`` of a descriptor gives the DEADLINE_MISS bit of its record, in place of the value of its context, as ``true``, ``false`` or ``either``.
``sem_writes`` gives semaphore values that the prologue writes, which the model applies after the rings have run as far as they can, so that blocked waiters then complete.
``pwr_stuck`` lists broken switches, each as ``rise`` or ``fall``, a quadrant and the number of that quadrant's requests in that direction at which its switch stops answering (1 is the first).
``err_clear`` is the value written to ERR_STATUS after the final checks (``0xf`` by default).
``late_doorbell`` of a context gives a descriptor index and an event. The descriptors before that index are rung as usual, and the rest by a second doorbell that is held until the event, as with ``defer_doorbell``. A list of such entries, in ring order, rings the context with one held doorbell per entry.
``doorbell_at`` of a context holds its first doorbell for the given number of cycles.
``poll_after`` holds the CONSUMER polls back for the given number of cycles after the program, so that the AXI4-Lite master is free for the writes that the prologue places.
``enable_after`` of a context programs it with CONTROL.ENABLE clear and places the given stimulus lines after its first doorbell, followed by the write of its CONTROL value. The model runs the context as enabled.
``config`` set to ``small`` expands the case for the small configuration (see `Small configuration`_).
``reset_in_traffic`` makes the reset of ``reset_after`` come while the first run of the rings is still in traffic, instead of after it has completed, and ``reset_keep_memory`` keeps the memory that the first run left instead of reloading the initial image (``reset_mid <cycles> keep`` in the stimulus).
``start_operands`` set to ``first_read`` makes the start check count the operands of a descriptor that has started no tile from the first read of each line, because only the context's own loads write its window, so a read repeated after the dispatch does not move the condition.
``observe`` and ``start_bound`` are described under `Random regression`_.
The memory settings of a case are ``read_latency``, ``write_latency``, ``backpressure`` (percent of cycles with a stall on each channel), ``reorder`` and ``interleave``, and also ``read_latency_max`` and ``write_latency_max``, which draw each burst's latency between the fixed value and the upper end, and ``axil_stall``, which holds RREADY and BREADY of the AXI4-Lite master back by up to that many cycles.

Reference model
---------------

The model executes each context's descriptors in ring order until no context can progress, so the final state does not depend on how the engine interleaves contexts.
Integer results are exact: the product is taken in int64 and wrapped to INT32, bias wraps modulo 2^32, the scale product is exact, and ``round_shift`` rounds ties toward positive infinity before ReLU, clamp and saturation.
A descriptor that fails a decode check is retired as DECODE_ERROR, and the rest of its job as SKIPPED, where a skipped SEM_SIGNAL still increments its semaphore.
A GEMM whose operand, vector or output range meets an injected error range is retired as DMA_ERROR, and its output bytes are then writable but not compared.

The FP8 path follows the order of the specification one binary32 operation at a time.
Each product is formed exactly, a product of a zero and a finite operand is skipped, the even and odd k of each chunk accumulate from +0, and the chunk sums are added in chunk order before bias, scale, ReLU and clamp.
FP8 codes are decoded from their fields.
FP8 outputs are rounded to nearest even by the model's own conversion, which saturates at 448 (E4M3) or 57,344 (E5M2) and writes NaN as 0x7f or 0x7e, because the E5M2 conversion of ml-dtypes overflows to infinity.
INT4 operands are unpacked low nibble first, and the pad nibble of an odd row is dropped.
Integer results do not depend on the K chunk, and the window rule adds the partial-sum lines when 0 < Kc < K.

An abort cannot be timed by the model, so the case names the aborted descriptor, and the records in the trace and in memory show whether the engine aborted the same one.
The named descriptor is retired as SW_ABORT or BUDGET_ABORT, and the rest of its job as SKIPPED, with the same semaphore and interrupt effects as after a decode error.
A descriptor named as ``sw`` in a job that has already failed is retired as SW_ABORT in place of SKIPPED.
A budget overrun is certain when the job's k-steps alone pass BUDGET, counting one cycle per k-step of every tile and chunk (two k per k-step for INT4 x INT4).
The model then sets ERR_STATUS[0], and with OVERRUN_ABORT it retires the GEMM as BUDGET_ABORT.
It does so only for the first GEMM of a job, because an earlier one could have used up the budget at an unknown time, and only when the k-steps of every tile but the last pass BUDGET, because a last tile that has started completes normally.
Other overruns with OVERRUN_ABORT stop the expansion of the case.
A job whose k-steps stay within BUDGET is taken to finish within it, and a case with such a job leaves ERR_STATUS[0] out of its compared bits unless another job sets it or the case names the job in ``within_budget``.
A GEMM aborted by software in a context with a budget is charged until it is retired, which the model cannot time either, so it is treated in the same way.
An aborted GEMM may have written part of its output, and every byte it wrote holds its final value.
Each of its output bytes must therefore either keep its value from before the job or hold the uninterrupted result.
These bytes are listed in ``either.hex``, and the scoreboard accepts either value for them.
Output of other contexts, and of the skipped GEMMs, is compared exactly.
No resume point is left after an abort, so RESUME reads as not valid once the aborted record is written.

The clamp is modelled as ``x < CLAMP_MIN`` and ``x > CLAMP_MAX`` compares, so -0 passes a bound of +0 unchanged.
The specification does not order the two zeros, so no case uses a zero clamp bound with FP8.

Checks
------

.. list-table::
   :header-rows: 1

   * - Check
     - Where
     - Rule
   * - Output memory
     - scoreboard
     - Every compared byte equals the model. Every byte the engine wrote with a strobe lies in an output element or a completion record.
   * - Completion records
     - scoreboard and monitor
     - Status, DEADLINE_MISS and index match the model. Records of a context arrive in ring order, one at a time, and a GEMM's record is issued only after every write to its output has its response.
   * - Consumer index
     - driver
     - CONSUMER reaches the model's value, and a read never shows an index whose record has no write response yet.
   * - Registers
     - driver
     - IRQ_STATUS, ERR_STATUS, the last status code in each context's STATUS, each context's JOBS and the semaphores match the model. ERR_CAPTURE matches the first DECODE_ERROR, DMA_ERROR or BUDGET_ABORT when all of them come from one context, and reads as not valid when there is none.
   * - Resume point
     - discipline model
     - A ``sample_ctx`` read of a suspended context finds RESUME valid with the suspended descriptor's index, RESUME_TILE equal to the tiles it started (chunks included), and STATUS in state SUSPENDED at that index. RESUME keeps the index while the descriptor runs again, until its record is written, and is not valid otherwise. STATUS is SUSPENDED only while a descriptor is suspended. A read within 40 cycles of a dispatch, tile start or record of the context cannot be decided and fails.
   * - Interrupt lines
     - monitor and scoreboard
     - ``irq[g]`` never rises before a record with the IRQ flag of group g has its response, and at the end equals the model's pending and enabled bits. Both lines fall after the status registers are cleared.
   * - AXI4 master
     - memory model
     - Stable payload while stalled, size 5, INCR, no 4 KiB crossing, no strobe below an unaligned start, WLAST on beat AWLEN, no read ID reused while outstanding, at most 16 reads and 8 writes outstanding, ``cache`` and ``prot`` values, no valid during reset.
   * - Reset
     - testbench
     - After each reset a read of ID and a write are presented in the first cycle. No ready or valid may be high at the first two edges, the read completes with the ID value before the write is accepted, and the write completes. The edge at which the read is accepted is printed as ``reset_probe``.
   * - Power
     - power model
     - ``pwr_req`` is low during reset, and the Q-channel stays in run while ``qreq_n`` is high.
   * - Scheduling
     - discipline model
     - Each decision names a best ready context of some state in the 8 cycles before it, under the wrap-safe 48-bit compare with ties to the lower context. A dispatch never goes to a context that is not ready, nor passes over a strictly better context that has been ready for 2,000 cycles.
   * - Tiles
     - discipline model
     - Tiles are counted per descriptor from ``tile_start`` after its dispatch. A descriptor never starts more tiles than it has (output tiles times K chunks), and one that completes with OK has started every tile once, across its resumptions.
   * - Preemption
     - discipline model
     - A dispatch while the running GEMM has tiles left suspends it, unless the GEMM's record is issued before its context is dispatched again, as after an overrun or a failed load. The key of the context that stopped it must be strictly lower, and the suspended descriptor must be dispatched again before its record. That context is the last one decided with a strictly lower key while the GEMM ran, which may have run only local descriptors, or else the context dispatched. Once a decision names a strictly more urgent context, the running GEMM starts no tile more than 2 cycles later. The preempting first tile starts within 64 cycles of the latest of the running tile's end, the first decision since the last dispatch that named the context with a key strictly lower than the running context's, the last read beat of its descriptor and first-tile operands, and the acknowledge of its quadrants, and within 64 cycles of the tile end alone for a ``standby`` context.
   * - Start of the next job
     - testbench (``run_cases.py``), every case
     - Each first tile of a job that follows another job's tile is checked. Tiles belong to the last job dispatched before the cycle of their ``tile_start``, and the descriptor is the context's first GEMM whose record has not been issued at that first tile and that has tiles left. When the previous tile was of another context, the first tile starts within 64 cycles of the latest of the running tile's end, the first of the unbroken run of decisions naming the context before its dispatch, the last read beat of its descriptor slot and first-tile operands (all operand lines for a resumed job), and the acknowledge of its quadrants. A GEMM dispatched after the running tile that started no tile held the engine until it ended, which is one more condition. It ends at the first read beat that carries an error response to a burst of its operands or vectors when its record is DMA_ERROR, and at the discipline model's preempting decision when it was preempted. The model's preempting decision is also a condition of every other preemption. For a ``standby`` context whose decision came before the running tile ended, it starts within 64 cycles of the tile end and decision alone. Within one context the next GEMM's loads follow the previous GEMM's store responses, so its first tile is held to 64 cycles from the last of its own conditions only, and the figure from the tile end is reported.
   * - Reads after an abort
     - testbench (``run_cases.py``), every case
     - After the AW handshake of the record of a GEMM retired as SW_ABORT or BUDGET_ABORT, no read burst is issued that touches a memory line of that GEMM's A or B operand or of its enabled bias or scale vector. The testbench writes each AR handshake to the trace with its cycle, address and length, a trace with read beats and no AR handshake fails the check, and a reset starts the check again for the next run.
   * - Abort
     - discipline model
     - A descriptor retired as SW_ABORT starts no tile more than 4 cycles after the last ABORT write to its context before its record. Each ABORT write hits the descriptor that the abort rule below names, and every SW_ABORT record is explained by some ABORT write.
   * - Releases
     - discipline model
     - A periodic job is released at r(n+1) = r(n) + PERIOD from the release of the first job, at the doorbell of its first descriptor. A job whose first descriptor becomes pending at or after r(n) + PERIOD is released at that doorbell instead, and the chain continues from it. A decision follows within 4 cycles of the latest cycle at which the release can have come due. From the cycle after the AW handshake of a periodic context's END_OF_JOB record until its write response, no decision names that context while its next job is pending and surely not released.
   * - Deadline miss
     - discipline model
     - DEADLINE_MISS in each record matches the record's time stamp against the job's held deadline, wherever the time base estimate decides it.
   * - Quadrants
     - testbench and power model
     - No k-step enters while a quadrant of its descriptor's shape is not both requested and acknowledged. A dispatched descriptor's shape applies from its first ``tile_start``, because the k-steps of a tile the previous job started still enter after the dispatch. ``pwr_req`` changes only after ``pwr_ack`` has followed its last change. The one exception is a broken switch that never acknowledged a power-up, whose ``pwr_req`` must fall exactly 16 x LIMIT cycles after it rose, with LIMIT from the last PWR_TIMEOUT write (0x400 after reset).
   * - Q-channel
     - testbench and power model
     - The device answers only a request, never with accept and deny together, and leaves an answer only after ``qreq_n`` rises. It never accepts while an AXI4-Lite transaction is open or a job has been pending for 3 cycles. While stopped, no AXI4 valid is high, no k-step enters, and after an accept every quadrant is off by the end of the stopped time. ``qactive`` is checked in the windows that a case opens with ``expect_qactive``.
   * - Idle activity
     - discipline model
     - In a quiet window every signal dumped under ``u_array`` and ``u_post`` keeps its value, apart from the ungated ``clk`` ports. A window with no dumped signal fails.
   * - Watchdog
     - testbench
     - A case that runs past its cycle limit, or a poll that does not converge, fails.

Output values in reset are checked from the second clock edge of a reset on.
From random initial state an internal synchronized reset can start low, and the simulator then sees no falling edge, so flops with an asynchronous reset clear only at the first clock edge.

The discipline model keys each context from the register writes in the trace, with the register offsets read from ``sw/mar_regs.h``.
The testbench writes a register write or a doorbell to the trace when its B handshake returns, stamped with its W handshake, so the model moves each back to its W handshake before it reads the trace. A decision that a doorbell gives within 4 cycles can come before the doorbell's B handshake, and the rung context's job, and with it its EDF key, starts at the doorbell.
An EDF key is known as an interval, because the time base can lag a write by a few cycles, and a context is only counted as surely worse when its whole interval is later.
A dispatch ends the time on the array of the previous descriptor.
A context that was dispatched and has no record yet may count as ready or not, because the specification does not say when a finished descriptor stops being pending, and a decision is accepted when it matches either reading.
For the same reason a decision is also accepted against a state that follows it within 600 cycles through records and record issues alone, since the engine knows a descriptor is finished before its record's AW handshake or response reaches the memory.
A context whose next descriptor is a SEM_WAIT may count as ready or not, because the model does not see when the wait is fetched.
The dispatched descriptor is the suspended one of the context if there is one, else the next GEMM that is not retired at decode, and its tiles are counted from its dispatch.
A GEMM whose record has been issued is never dispatched again. A GEMM that another context's dispatch finds with tiles left is taken as suspended, unless its record is then issued as BUDGET_ABORT or DMA_ERROR without a resumption, because an overrun at the tile boundary wins over the preemption and a failed load ends the GEMM without a tile. Its context then counts as finishing, ready or not, until the record.
A GEMM retired as SW_ABORT whose ABORT write reached the context after its last dispatch and more than 4 cycles before this one is taken as retired without a dispatch.
The abort rule gives the descriptor that an ABORT write hits from the dispatches, record issues, record responses and doorbells of the context. A GEMM that has been dispatched in the cycle of the write or earlier and has no record issued takes the abort. Otherwise, while a record write is open, the abort passes to the next pending descriptor of the job, or is ignored when the record is of an END_OF_JOB descriptor. Otherwise the descriptor at the consumer index takes it, and a context with nothing pending ignores it. The trace shows a dispatch or a record issue up to a few cycles after the engine has made it, so the rule is applied at every cycle from one before the write to 4 after it, and any of the resulting descriptors is accepted.
The deadline of an aperiodic job queued behind another starts when it becomes the context's head job, which the model places anywhere between the AW handshake of the previous END_OF_JOB record and its write response.
A periodic release that the time base estimate cannot place before or after a decision may count either way, but releases are counted in release order, so a context released two cycles after another is never counted ready without it.
Where a case leaves DEADLINE_MISS to the discipline model (``deadline_miss`` of ``either`` on a context or a descriptor), the record byte that holds it is not compared in memory, and ERR_STATUS[1] is left out of the compared bits.
This is done where the strips that must be loaded ahead of a deadline exceed what the memory delivers in that time, so that whether the deadline passes depends on the engine's speed, which the specification does not bound (``periodic_4ctx_fp``, ``sched_edf_periodic_wrap``).
The time base is estimated from reset and from the PRESCALER and TIME_LO writes, with advances placed within 4 cycles either way and with both readings of whether a TIME_LO write restarts the prescaler count.

Measured targets
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - Measurement
   * - Utilization at least 0.90
     - ``bench_256x256x1024`` and the other three operand layouts, ``bench_256x256x1024_a_mk_b_kn``, ``bench_256x256x1024_a_km_b_kn`` and ``bench_256x256x1024_a_km_b_nk``
     - 65,536 ideal compute cycles over the cycles from the doorbell's W handshake to the B handshake of the completion record, with 200-cycle read and write-response latency and no stalls. Printed as ``util test=<name> value=<x.xxx> target=0.900``.
   * - Start of the next job within 64 cycles
     - every case with a change of job
     - Cycles from the running tile's end (and a later decision), and from the last of the next job's conditions, to its first ``tile_start`` (see Checks). Printed per start as ``job_start test=<name> ... kind=<ctx|one_ctx> strict=<0|1> from_tile_end=<n> from_last_condition=<n>``, and by ``make test-top`` over all cases run as ``start_bound kind=<ctx|one_ctx> starts=<n>`` with the minimum and maximum of both figures and the bound that applies to the kind. Preemptions are also written to ``sched.txt`` as ``gap_from_tile_end`` and ``gap_from_last_condition``.
   * - Gap between separate jobs, no target
     - ``next_job_overlap``
     - Cycles from the last ``tile_end`` of one job to the first ``tile_start`` of the next, in dispatch order, printed as ``tile_gap test=next_job_overlap`` with ``target=none``. The 64-cycle bound is checked on these changes of job by the start check. On the version before the two sequencer instances the gaps were 2,731 cycles (INT8 full shape to FP8 half shape) and 1,400 cycles (FP8 half shape to INT4 quarter shape).
   * - Decision within 4 cycles
     - every case with a doorbell
     - Cycles from the W handshake of each doorbell that makes a context ready to the next ``trace.decision_valid``, including 32 contexts rung back to back. Printed as ``decision_latency test=<name> max=<n> target=4``.

Test cases
----------

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Requirement
   * - ``gemm_1x1x1``, ``gemm_1x33x1``, ``gemm_33x1x65``, ``gemm_100x70x45``
     - One INT8 GEMM with ragged shapes, unaligned addresses and padded strides.
     - M, N or K of 1 and not multiples of 32.
   * - ``gemm_MxNxK`` for M, N and K in 31, 32 and 33
     - All 27 shapes, cycling through the four operand layouts, alignments and stride pads.
     - Tile edges in every position.
   * - ``gemm_trans_a``, ``gemm_trans_b``, ``gemm_trans_ab``
     - 45x37x70 in each transposed layout with random stride pads.
     - Operand layouts.
   * - ``gemm_high_addresses``
     - Operands and ring above 4 GiB.
     - Address bits [39:32].
   * - ``gemm_sparse_k1024``
     - Half of the operands zero, K of 1,024.
     - Zero-operand gating keeps results exact.
   * - ``post_int8_all``, ``post_int8_scale``, ``post_int32_bias_scale``, ``post_int32_saturate``, ``post_clamp_inverted``, ``post_int32_plain``
     - Bias, scale with every shift, ReLU, clamp (also with the minimum above the maximum), saturation of both output formats, extreme operands.
     - Post-processing bit-exact.
   * - ``multi_ctx_fp``
     - Four contexts of different priority post two jobs each at once.
     - Several contexts, in-order completion per context.
   * - ``sched_32ctx_fp``, ``sched_32ctx_rm``, ``sched_32ctx_edf``
     - 32 contexts rung back to back under each discipline, with tied keys.
     - Decisions within 4 cycles, best ready context, ties to the lower context.
   * - ``sched_edf_wrap``
     - EDF with the time base preset 6,000 ticks before the 48-bit wrap, deadlines on both sides of it and ties.
     - Wrap-safe deadline compare.
   * - ``decode_skip``
     - Every decode check (type, zero sizes and blocks, FP8, INT4, FP32 output, half shape, Kc below K, window too small, window past the half, semaphore index), with SKIPPED propagation to the end of the job and a following job that runs.
     - Decode checks and SKIPPED.
   * - ``semaphores``
     - A SEM_WAIT on one context released by a SEM_SIGNAL on another, and a counter wrapping from 0xffffffff.
     - Semaphores.
   * - ``dma_read_error``, ``dma_write_error``
     - SLVERR on A, DECERR on B and DECERR on C, each followed by a job that must run normally.
     - DMA error recovery.
   * - ``ring_wrap``
     - Five descriptors through a two-slot ring, reused once consumed.
     - Ring indexing.
   * - ``irq_groups``
     - IRQ flags on contexts in all four groups with only some enables set.
     - Interrupt lines.
   * - ``deadline_miss``
     - A GEMM with a relative deadline of one tick.
     - DEADLINE_MISS in the record.
   * - ``reset_mid_gemm``, ``reset_early``
     - Reset during the GEMM and during the descriptor fetch, then the memory is reset and the same program runs again.
     - Reset in mid-traffic, access in the first cycle after reset.
   * - ``latency_200_backpressure``, ``in_order_memory``
     - 200-cycle latency with half of all cycles stalled, and an in-order memory without stalls.
     - Memory behaviour.
   * - ``register_access``
     - ID and CONFIG values, SLVERR for an unmapped address, a write to a read-only register, the TIME_LO and TIME_HI latch.
     - Register map.
   * - ``bench_256x256x1024``
     - A stored M x K, B stored N x K, INT8 output, Mb 1, Nb 8, 200-cycle latencies, no stalls.
     - Throughput.
   * - ``bench_256x256x1024_a_mk_b_kn``, ``bench_256x256x1024_a_km_b_kn``, ``bench_256x256x1024_a_km_b_nk``
     - The same GEMM and memory with A stored M x K and B stored K x N (TRANS_A and TRANS_B clear), A stored K x M and B stored K x N, and A stored K x M and B stored N x K.
     - Throughput in the other operand layouts.
   * - ``review_r1_short_k``
     - Fourteen GEMMs of M = 96 and N = 32 on one context, K of 1, 2, 31, 32, 33, 64 and 96, each with INT8 and INT32 output.
     - Short-K tiles back to back never reuse an accumulator that is still draining (review R1).
   * - ``review_c2_skipped_signal``
     - Context 1 runs a GEMM that gets SLVERR, then a SEM_SIGNAL with END_OF_JOB. Context 0 waits on the semaphore for target 1, then runs a GEMM.
     - A skipped SEM_SIGNAL still increments its semaphore, so the waiting job completes (review C2).

Operand formats, shapes and K chunks
------------------------------------

These cases cover the modes, output formats, shapes and K chunks of the specification.
Each GEMM's operands are placed with random bytes between stored rows and in INT4 pad nibbles, so a byte outside the stored elements changes the result if the engine uses it.
FP8 operands are drawn from one of the kinds below, and special values are placed at chosen elements where a case needs them.

.. list-table::
   :header-rows: 1

   * - Kind
     - FP8 operand values
   * - ``random``
     - Every finite code with equal weight, so sums span the whole exponent range and rounding depends on the order.
   * - ``gauss``
     - Normal values with unit deviation, rounded to the format.
   * - ``sparse``
     - ``gauss`` with half of the elements +0 or -0.
   * - ``positive``
     - ``gauss`` without sign and without zeros.
   * - ``subnormal``
     - Exponent field 0 or 1, both signs.
   * - ``large``
     - The two largest finite exponents, both signs.
   * - ``special``
     - ``gauss`` with 1% of the elements replaced by NaN, infinities (E5M2), zeros of both signs, the largest value and the smallest subnormal.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Requirement
   * - ``fmt_int8x8_int32``, ``fmt_int8x4_int8``, ``fmt_int8x4_int32``, ``fmt_int4x4_int8``, ``fmt_int4x4_int32``
     - Five GEMMs each (1x1x1, 31x31x31, 32x32x32, 33x33x33 and 100x70x45) through the four operand layouts. The last one has bias and scale, and with INT8 output also ReLU and clamp.
     - Every integer mode with each of its output formats.
   * - ``fmt_<A>x<B>_<out>`` for A and B in ``e4m3`` and ``e5m2``, and out in ``fp32``, ``e4m3`` and ``e5m2``
     - The same five sizes in twelve cases. FP32 outputs alternate ``random`` and ``gauss`` data. The last GEMM has binary32 bias, scale and clamp, and ReLU with FP8 outputs.
     - FP8 accumulation order, post-processing and output rounding in every format pairing.
   * - ``shape_<shape>_<family>`` for shape in ``full``, ``half`` and ``quarter``, and family in ``int8``, ``int4`` and ``fp8``
     - Seven GEMMs each (M = N = K of 1, 15, 16, 17, 31 and 33, and 100x70x45 with Mb = Nb = 2) through the four layouts. The INT4 family alternates INT8 x INT4 and INT4 x INT4, and the FP8 family cycles through the format pairs and outputs.
     - The shape changes the schedule and never the result.
   * - ``review_r2_quarter_byte_out``
     - Quarter shape, M = 16, K = 64, with N = 32 and Nb = 2 and with N = 40 and Nb = 3, each with INT8, E4M3 and E5M2 outputs.
     - N-adjacent tiles keep their half of each output line (review R2).
   * - ``int4_odd_k``
     - INT8 x INT4 and INT4 x INT4 with K of 1, 7, 33 and 45 and odd M and N, in every layout, at unaligned addresses.
     - Pad nibbles are ignored and odd rows start on a byte.
   * - ``fp8_nan_e4m3_inf_e5m2``
     - E4M3 NaN of both signs in A against E5M2 infinities of both signs in B, with FP32, E4M3 and E5M2 outputs.
     - NaN and infinity products, the canonical NaN and the FP8 NaN codes.
   * - ``fp8_inf_times_zero``
     - +0 and -0 in A times infinities in B, in rows that otherwise give infinities.
     - Zero times infinity is NaN and is not skipped.
   * - ``fp8_inf_both_signs``
     - Positive A. Opposite infinities in the even and odd sums, within the even sum, in two chunks (Kc = 8), and equal infinities.
     - Infinities of both signs in one sum give NaN.
   * - ``fp8_subnormal_inputs``
     - ``subnormal`` operands in the four format pairs to FP32, and scaled into the subnormal range of E4M3 and E5M2 outputs.
     - Subnormal inputs are exact, and outputs round through the subnormal range.
   * - ``fp8_fp32_overflow``
     - ``large`` E5M2 operands with scales up to 1e30 of both signs, and biases near the binary32 maximum.
     - Overflow to infinity, and saturation of infinities at FP8 outputs.
   * - ``fp8_saturate_out``
     - Results beyond 448 and 57,344, and ``special`` operands that bring NaN and infinities to FP8 outputs.
     - FP8 output saturation with the value's sign.
   * - ``fp8_relu_clamp``
     - ReLU and clamp on ``special`` and ``sparse`` data, an inverted clamp and negative scales.
     - ReLU of -0 and of NaN, clamp order and NaN through the clamp.
   * - ``kchunk_int8``, ``kchunk_fp8``
     - M = 40, N = 36, K = 100 with Kc of 1, 32, 33 and 99 in every layout. The FP8 case uses ``random`` data to FP32, and adds an E4M3 output with bias and scale and a half-shape job.
     - Partial sums of K chunks, and the FP8 chunk order.
   * - ``review_r1_kchunk_int32``
     - M = 96, N = 32, INT32 outputs, K of 1, 2, 31, 32, 33, 64 and 96 with Kc of 1, 1, 16, 31, 32, 32 and 33, then three FP8 jobs with chunks.
     - Chunked short-K tiles back to back over several M tiles (review R1).
   * - ``decode_formats_window``
     - Three contexts whose windows hold exactly the lines that a full job with partial sums, a quarter job and a half job with partial sums need, and three with one line less followed by a NOP and a small job. Another context submits every pairing that is not a mode, every output that a mode does not allow, output codes 5 and 7 and shape 3.
     - Descriptor checks and the window rule at its boundary.
   * - ``fmt_switch_one_ctx``, ``fmt_switch_ctx``
     - Eleven 64x64x64 jobs that change between INT8, INT4 and FP8 formats and between shapes, FP8 after FP8 included, in one context and in eleven contexts of rising priority value, with a memory latency of 4 cycles and no stalls.
     - Between contexts, at most 64 cycles from the last k-step of one GEMM to the first k-step of the next (review C1). Within one context a GEMM's loads wait for the previous GEMM's store responses, so each first tile is held to 64 cycles from the last of its own conditions by the start check, and the gaps are reported without a target.
   * - ``bench_int4_256x256x1024``, ``bench_fp8_256x256x1024``
     - INT4 x INT4 to INT8 and E4M3 x E4M3 to E4M3, B stored N x K, Mb 1, Nb 8, 200-cycle latencies, no stalls.
     - Utilization, printed without a target.

``run_cases.py`` takes both measurements from ``trace.txt``.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Rule
     - Printed as
   * - Tile gap
     - Tiles are taken in order from the ``tile_start`` and ``tile_end`` events, and each GEMM owns ceil(M / TM) ceil(N / TN) ceil(K / Kc_eff) of them in dispatch order. The gap is the first tile start of a GEMM less the last tile end of the previous one. The case fails above ``max_tile_gap``, when the trace has no tile events, or when the tile count differs from the model's.
     - ``tile_gap test=<name> max=<n> target=64 gaps=<list>``
   * - Utilization
     - M N K divided by 2,048 (INT4 x INT4) or 1,024 (FP8) MACs per cycle, over the cycles from the first doorbell's W handshake to the last record's B handshake.
     - ``util test=<name> value=<x.xxx> target=none``

The tile gap is taken from the running tile's end alone, whether or not the next job's descriptor, first operands and quadrants were ready by then, so for jobs rung together it is the strict form of the start check.

``make test-model`` checks the model against independent references: integer results against Python integers in every integer mode, FP8 sums against a scalar loop with one binary32 rounding per operation, FP8 sums of small integers against exact float64 sums, FP8 decoding against the field definitions and ml-dtypes, and FP8 output rounding against a search over every code. It also runs the discipline model on short written traces, where the release restart, the head-job deadline, the abort rule, the release window, the overrun window and a span of decisions that must name one context must each accept a correct trace and report a wrong one.

Scheduling, preemption and power cases
--------------------------------------

These cases run the discipline model on their trace.
The long job is a full-shape INT8 GEMM of 128 x 64 x 1,024, which has eight tiles of 1,024 k-steps.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Requirement
   * - ``periodic_4ctx_fp``, ``periodic_4ctx_rm``, ``periodic_4ctx_edf``
     - Four periodic contexts with periods of 3,000 to 12,000 ticks and deadlines equal to the periods, all jobs of three hyperperiods posted at once. Priorities run against the rates.
     - Periodic release, and no deadline miss under rate monotonic and earliest deadline first.
   * - ``preempt_release_k1024``
     - A periodic context releases twice during the long job, with a lead time of 2,000 ticks.
     - Release preemption within 64 cycles of the tile end, bit-exact resumed result.
   * - ``preempt_doorbell_k1024``
     - A doorbell 300 cycles into the long job's fourth tile.
     - Doorbell preemption within 64 cycles of its data, reported from the tile end and from the data.
   * - ``preempt_last_tile``
     - A doorbell during the last tile of a two-tile K = 1,024 job.
     - The job completes with OK and nothing is suspended.
   * - ``review_c1_int8_by_fp8_and_half``, ``review_c1_fp8_by_fp8``
     - An FP8 and a half-shape periodic job preempt the long INT8 job, and an FP8 periodic job preempts an FP8 long job.
     - Preemption across formats and shapes within 64 cycles of the tile end (review C1).
   * - ``review_c5_equal_keys_resume``
     - Two contexts of equal priority post the long job with Kc = 256, and a periodic context suspends the first of them.
     - The suspended context resumes before the other, and both results are bit-exact with their partial sums (review C5).
   * - ``review_c6_two_preemptors``
     - Two periodic contexts release 5,000 and 8,000 ticks after their first jobs, so both lie within a 7,000-tick lead time during the first M block of the benchmark GEMM, run with Nb = 4 so that their windows fit, and 200-cycle latency.
     - Both preemptions within 64 cycles of the tile end (review C6).
   * - ``sched_edf_deadline_ties``
     - Six contexts rung within one tick of 4,096 cycles, in pairs of equal relative deadline.
     - Ties to the lower context.
   * - ``sched_edf_periodic_wrap``
     - Time preset 5,000 ticks before the 48-bit wrap, two periodic contexts and a long aperiodic job.
     - Releases and deadlines across the wrap.
   * - ``sched_discipline_switch``
     - Fixed priority, then rate monotonic and earliest deadline first written while the long job runs, each making a queued context strictly more urgent.
     - Discipline switch preempts at the next decision.
   * - ``budget_overrun_abort``
     - A budget of 3,000 cycles with OVERRUN_ABORT on a job of the long GEMM and a GEMM, then another job, and a second context.
     - BUDGET_ABORT, SKIPPED, ERR_STATUS[0], the next job runs.
   * - ``sw_abort_mid_dma``
     - ABORT written 40 cycles after the dispatch of the long GEMM, with two other contexts running.
     - SW_ABORT, SKIPPED, other results intact.
   * - ``abort_suspended``
     - A doorbell 300 cycles into the long job's second tile suspends it. RESUME, RESUME_TILE and STATUS are read while the preemptor runs, ABORT is written 600 cycles after its dispatch, and RESUME is read again.
     - Abort of a suspended context, resume point while suspended and cleared after the abort.
   * - ``abort_blocked_wait``
     - A SEM_WAIT that is never signalled, STATUS read as BLOCKED, then ABORT.
     - Abort of a blocked context, the semaphore keeps its value.
   * - ``abort_pending``
     - A context queued behind the long job of a better context, STATUS read as READY, then ABORT.
     - Abort of a context that was never dispatched.
   * - ``abort_during_record``
     - With 200-cycle write latency, ABORT is written after the AW of a record that is followed by a descriptor of the same job (context 3), after the AW of a record that ends its job while the next job waits 30,000 ticks for its release (context 6), and after the dispatch of the next job's GEMM while the END_OF_JOB record of the previous job is open (context 10).
     - The record stands. The abort applies to the next descriptor of the job, is ignored after an END_OF_JOB record, and hits a GEMM that has been dispatched.
   * - ``abort_preempt_decision_d*``, ``abort_preempt_tile_end_d*``
     - A 64 x 64 x 1,024 job is preempted by a doorbell in its second tile. ABORT follows the doorbell by 0 to 6 cycles, so that it lands around the preempting decision, or follows the end of the tile at which the job is suspended by 0 to 48 cycles.
     - The abort wins, no resume point is left, the next job of the context runs normally.
   * - ``budget_preempt_same_tile_before``, ``budget_preempt_same_tile_after``
     - A budget of 800 cycles with OVERRUN_ABORT on a 64 x 64 x 1,024 job, and a preempting doorbell 700 or 820 cycles after its first tile starts, so that the decision comes shortly before or after the overrun in that tile.
     - The overrun wins with BUDGET_ABORT after one tile, nothing is resumed, no resume point is left, ERR_STATUS[0] and ERR_CAPTURE.
   * - ``budget_draining_abort``
     - Context 0 (PRIORITY 200, BUDGET 1,800, OVERRUN_ABORT) runs a 96 x 96 x 40 GEMM of nine tiles with 300-cycle read and 1,000-cycle write latency. Context 1 (PRIORITY 5) is rung with the same GEMM at context 0's third tile start. The budget passes after the end of the third tile, while its block is still being stored, and before context 1's first tile (``overrun_window`` ``draining``).
     - Context 0 starts no further tile and is retired as BUDGET_ABORT after three tiles, with ERR_STATUS[0], ERR_CAPTURE and no resume point left. Context 1 completes with OK.
   * - ``budget_suspended_abort``, ``budget_suspended_job_skipped``
     - The same with 4-cycle write latency and BUDGET 2,850, which passes once context 0 is done and before context 1's first tile, held back by its reads (``overrun_window`` ``suspended``). In the second case context 0's GEMM has no END_OF_JOB and a 32 x 32 x 40 GEMM with END_OF_JOB follows it.
     - As for ``budget_draining_abort``. In the second case the second GEMM is retired as SKIPPED.
   * - ``budget_abort_suspended_kept``
     - Context 0 (PRIORITY 200, BUDGET 3,000, no OVERRUN_ABORT) runs a 96 x 96 x 40 GEMM of nine tiles with 300-cycle read and 4-cycle write latency. Context 1 (PRIORITY 5) is rung with a 64 x 64 x 40 GEMM at context 0's third tile start. ABORT of context 0 is written 700 cycles after context 1's dispatch, once context 0 is suspended and done (``abort_window`` ``suspended``), and long before context 1's first tile, which its reads hold back.
     - Context 0 is retired as SW_ABORT after three tiles and ERR_STATUS[0] stays clear, because its count ends at its retirement, below BUDGET, although a count up to context 1's first tile passes it (``within_budget`` ``retired``). Context 1 completes with OK.
   * - ``budget_abort_draining_kept``
     - The same with 200-cycle write latency and BUDGET 2,850, and the ABORT 100 cycles after the end of context 0's third tile, while its block is being stored (``abort_window`` ``draining``).
     - As for ``budget_abort_suspended_kept``, with context 0 retired at the end of its drain.
   * - ``budget_suspended_next_job``
     - As ``budget_suspended_abort``, with a 64 x 64 x 40 GEMM for context 1. Right after the record of context 0's GEMM, BUDGET is written with 1,500 and context 0 is rung with a second job, a 32 x 64 x 40 GEMM of two tiles, before context 1's first tile.
     - The first GEMM is retired as BUDGET_ABORT after three tiles with ERR_STATUS[0], and the second job completes with OK after both its tiles, because it is charged from its own first tile and not from its doorbell (``within_budget`` ``arrival``).
   * - ``kchunk_preempt_int8_kc*``, ``kchunk_preempt_fp8_kc*``
     - A 64 x 64 x 96 GEMM with bias and scale and Kc of 1, 32, 33 and 95, in INT8 with INT32 output and in E4M3 x E5M2 with FP32 output, suspended by a GEMM of the other mode between two chunks of its second output block. RESUME, RESUME_TILE and STATUS are read while it is suspended.
     - Resumed results bit-exact with partial sums, bias and scale applied once.
   * - ``sem_wake_race``
     - Twelve contexts each wait on their own semaphore, which is written 0 to 66 cycles after their doorbell. Two more waiters are released by a SEM_SIGNAL rung 20 cycles after, and 20 cycles before, the waiter's doorbell.
     - No waiter is left blocked when its semaphore changes around its check.
   * - ``review_e5_periodic_resume``
     - A periodic job of one 64 x 64 x 1,024 GEMM (PRIORITY 4, PERIOD 20,000, DEADLINE 19,000) is preempted 500 cycles after its dispatch by a job of PRIORITY 1. Its strips alone are 8,192 beats, and a job left waiting for its next release would pass the deadline before it resumes.
     - The suspended job stays ready, resumes and meets its deadline (review E5).
   * - ``review_e6_abort_at_dispatch_d*``
     - ABORT follows the dispatch of a 64 x 64 x 1,024 GEMM by 0 to 4 cycles plus the bus time, while the job is on its way to the sequencer.
     - The abort is not lost (review E6).
   * - ``review_e14_abort_unreleased``
     - A periodic context with PERIOD 6,000 reads as WAITING after its first job, and its second job, one END_OF_JOB GEMM, is aborted before its release.
     - SW_ABORT without the release, and the third job is released two periods after the first (review E14).
   * - ``review_e6_overrun_at_resume``
     - BUDGET of 6,000 with OVERRUN_ABORT on a half-shape 48 x 32 x 4,096 job of three tiles, suspended by a doorbell 300 cycles into its first tile. The count saved at the suspension is the first tile and the wait for the preemptor's first tile (4,287 to 4,560 cycles on this release), so the budget passes inside the first tile after the resumption. The count does not advance between a dispatch and the first tile start, so an overrun cannot arrive while a resumed job is on its way to the sequencer.
     - BUDGET_ABORT after two tiles, the rest of the job SKIPPED, one resumption, and no resume point left (review E6).
   * - ``abort_in_dispatch_cycle``
     - Three jobs of a 64 x 64 x 1,024 GEMM and a short GEMM, each aborted by ``abort_at_dispatch`` with its W handshake 0, 1 and 2 cycles after the dispatch of its first GEMM, then a job that runs, beside a job of another context. The ABORTs can land while the record of the previous job is open.
     - The dispatched GEMM takes the abort, whatever record is open. SW_ABORT and SKIPPED, no tile of an aborted GEMM, and the other jobs exact.
   * - ``abort_sweep_dispatch_gemm``, ``abort_sweep_dispatch_job``
     - Sixteen contexts rung 1,500 cycles apart with 6-cycle read latency, each with a head job and a one-tile GEMM as the next job. The next job's doorbell is held for 18 to 33 cycles after the head's doorbell has completed, with the ABORT placed right before it (``write_before_doorbell``), so that the ABORT's W handshake steps one cycle per context across the head GEMM's dispatch (13 cycles before it to 2 after it on the RTL of this release). The head job is a one-tile GEMM, or a GEMM, a NOP and a GEMM with END_OF_JOB.
     - The head GEMM is retired as SW_ABORT and the rest of its job as SKIPPED, and the next job completes with OK.
   * - ``abort_sweep_record``
     - Fourteen contexts rung 3,000 cycles apart with 24-cycle write latency, each with a job of three one-tile GEMMs, the first without END_OF_JOB, and a one-GEMM job, all rung together. The ABORT follows the first GEMM's dispatch, so that its W handshake lands 2 to 15 cycles after the AW of that GEMM's record, before and after the second GEMM's dispatch. The earliest offset is given to four contexts, because the bus places only some of its writes in the second cycle of the record write.
     - The record stands, the second GEMM is retired as SW_ABORT and the third as SKIPPED, and the next job completes with OK.
   * - ``abort_sweep_local_issue``
     - Thirty-two contexts rung 1,000 cycles apart with 6-cycle read and 24-cycle write latency, each headed by a descriptor that the engine issues itself: a NOP, a SEM_SIGNAL, a SEM_WAIT whose target is already reached, or a one-tile GEMM rung 200 cycles after a descriptor of type 7 of the same job, which fails the decode check. The head ends its job, or has a one-tile GEMM of its job behind it, and a one-GEMM job follows. The polls are held back, and the ABORT is placed right before the next job's doorbell, held 28 to 31 cycles after the head's doorbell, so that its W handshake lands 30 to 33 cycles after the head's doorbell. On the RTL of this release the head's record AW comes at 40 cycles, and an ABORT at 32 cycles or earlier reaches the head before it issues, so each of the eight kinds has three points before the issue and one after it.
     - Before the issue, the head is retired as SW_ABORT and the rest of its job as SKIPPED. After it, the head keeps its status (OK, or SKIPPED after the failure), and the ABORT retires the GEMM behind it as SW_ABORT or is ignored after END_OF_JOB. The next job, rung after the ABORT, completes with OK every time.
   * - ``abort_standby_resume``
     - Context 0 (PRIORITY 200) runs a 96 x 96 x 24 GEMM of nine tiles without END_OF_JOB, a GEMM with END_OF_JOB and a second job. Context 1 (PRIORITY 5) is rung with a 96 x 64 x 1,024 GEMM when the second tile starts and suspends context 0, and its first-tile loads hold the DMA for about 9,000 cycles at 100-cycle read latency. Context 0 then waits as the plain standby with its resume loads queued, and is aborted 900 cycles after context 1's dispatch.
     - SW_ABORT and SKIPPED, context 0's next job and context 1 exact, and no read of the aborted GEMM's operands after its record.
   * - ``abort_plain_standby``
     - Context 1 (PRIORITY 5) runs a 64 x 64 x 1,024 GEMM at 100-cycle read latency. Context 0 (PRIORITY 200) is rung 50 cycles after its dispatch with a 64 x 64 x 1,024 GEMM without END_OF_JOB, a GEMM with END_OF_JOB and a second job, so that it waits as the plain standby, and is aborted 300 cycles after context 1's dispatch.
     - SW_ABORT and SKIPPED, context 0's next job and context 1 exact, and no read of the aborted GEMM's operands after its record.
   * - ``review_e7_standby_slverr``
     - A periodic context (PERIOD 3,000, LEAD_TIME 2,500) whose second job is a GEMM with SLVERR on A and a GEMM, while the long job runs, and a third job.
     - The long job completes with OK. The failing GEMM is retired as DMA_ERROR with ERR_STATUS[2], ERR_CAPTURE and ``irq_err``, the rest of its job SKIPPED, and the third job preempts within 64 cycles of the tile end (review E7).
   * - ``review_e9_abort_standby``
     - A periodic context with PERIOD 4,000 and LEAD_TIME 10,000 beside the long job, with 400-cycle read latency. Its second job is aborted 600 cycles after the first job's record, while its standby loads are in flight, and its third job is rung in the next bus operation, so that it is loaded into the same window lines at once.
     - SW_ABORT of the second job, the third job's results exact and its preemption within 64 cycles of the tile end (review E9).
   * - ``review_e10_half_to_full``
     - A 192 x 64 x 1,024 half-shape job with Q2 and Q3 powered down, preempted twice by a full-shape periodic job (PERIOD 9,000, LEAD_TIME 3,000), with power switch delays of 200 to 400 ns.
     - Both preemptions within 64 cycles of the tile end, with the power-up inside the lead time (review E10).
   * - ``review_e15_standby_dispatched``
     - Context 3 (PERIOD 7,000) holds the standby beside the long job with LEAD_TIME 6,000, while context 5 (PERIOD 3,000, first doorbell held to time 2,000) has its second job rung at time 5,080, just after its release, so that its doorbell's decision dispatches it.
     - Four preemptions, context 3 within 64 cycles of the tile end, and every result exact (review E15).
   * - ``sched_edf_three_arrivals``
     - EDF with a 128-cycle tick. Two periodic contexts of one-NOP jobs (PERIOD 4) are released on the same ticks 15 times, and after every release two other contexts are rung 0 to 87 cycles after the tick, so that doorbells meet the END_OF_JOB issues of both periodic contexts. DEADLINE_MISS is left to the discipline model.
     - Decision within 4 cycles of every doorbell and release.
   * - ``sched_edf_bursts_1``, ``sched_edf_bursts_2``, ``sched_edf_bursts_3``
     - EDF at 32 contexts with a 128-cycle tick. Eight periodic contexts (PERIOD 8), six of one-NOP jobs and two of small GEMM jobs, are released on the same ticks, and the other 24 contexts are rung at random 0 to 159 cycles after one of the first 11 releases, from fixed seeds. DEADLINE_MISS is left to the discipline model.
     - Decision within 4 cycles of every doorbell and release.
   * - ``periodic_restart_fp``, ``periodic_restart_edf``
     - Context 5 (PERIOD 3,000, DEADLINE 3,000) has its first job rung at time 2,000 and its next two jobs at 9,500, so the second job becomes pending more than a period after its release time of 5,000. Context 6 has its first job at 2,100 and the next two at 6,600, less than a period after its release time of 5,100.
     - Context 5 restarts its release at 9,500 and its third job is released at 12,500, and no record has DEADLINE_MISS. Context 6 keeps its release, and its third job is released at 8,100.
   * - ``periodic_restart_behind_head``
     - Context 0 (PERIOD 2,000, DEADLINE 600) has a first job of one SEM_WAIT rung once the context is programmed, at about time 60, which stays the head job until SEM[1] is written at 5,344. Its second and third jobs, each a 32 x 32 x 32 GEMM and a NOP, are rung at 4,144, more than a period after the second job's release time. The memory has 4-cycle latencies and no stalls.
     - The second job restarts the release at 4,144 although it becomes the head job only after 5,344, so the third job is released at 6,144. STATUS read at time 6,100 shows WAITING at descriptor 3. The records of the first two jobs have DEADLINE_MISS and those of the third job do not.
   * - ``periodic_restart_behind_head_local``
     - As ``periodic_restart_behind_head``, with SEM[1] written at 8,344 and a third job of one NOP, which issues right behind the second job's END_OF_JOB.
     - The third job became pending before its release time of 6,144, so it keeps its deadline of 6,744, and every record has DEADLINE_MISS.
   * - ``restart_behind_head_rm``, ``restart_behind_head_edf_preempt``, ``restart_behind_head_edf_kept``
     - Periodic context 0 (PERIOD 2,000, DEADLINE 900) has job 1, a SEM_WAIT with END_OF_JOB, rung near time 60 and blocked until SEM[0] is written at 5,344. Jobs 2 and 3, each a 32 x 32 x 32 GEMM and a NOP with END_OF_JOB, are rung by one doorbell at 4,144. Aperiodic context 1 (PERIOD 60,000) is rung at 5,500 with 16 tiles, of K = 64 under rate monotonic and in the first EDF case (DEADLINE 5,000) and of K = 128 in the second (DEADLINE 1,500, due at 7,000).
     - Job 2 restarts at 4,144 and runs once job 1 has issued, and job 3 is released at 6,144. At 6,100 context 0 reads WAITING at CONSUMER 3 while context 1 runs. Job 3 preempts context 1 at its release in the first two cases and completes by its deadline of 7,044. In the third, context 1 keeps the array because its deadline is earlier, and job 3 completes after it with DEADLINE_MISS. Jobs 1 and 2 have DEADLINE_MISS in every case.
   * - ``restart_behind_head_prescaler``
     - The same single context with PRESCALER 3, PERIOD 500 and DEADLINE 200, jobs 2 and 3 rung at tick 1,100 and SEM[0] written at tick 1,336.
     - Job 2 restarts at tick 1,100 and job 3 is released at tick 1,600. Context 0 reads WAITING at CONSUMER 3 at tick 1,560, and job 3 completes without DEADLINE_MISS.
   * - ``restart_behind_head_split_doorbell``
     - As above, with job 2's GEMM rung at 4,144 and its NOP, together with job 3, at 5,044.
     - The restart is at the first doorbell, so job 3 is released at 6,144, context 0 reads WAITING at CONSUMER 3 at 6,100 and CONSUMER 5 at 6,900, and job 3 has no DEADLINE_MISS.
   * - ``restart_behind_head_not_late``
     - As above, with jobs 2 and 3 rung at 4,000, less than a period after job 2's release near 2,044, and SEM[0] written at 4,544.
     - The releases stay at 2,044 and 4,044, so job 3 runs right after job 2, CONSUMER reads 5 at 5,900, and every record has DEADLINE_MISS.
   * - ``restart_behind_head_blocked_chain``
     - Job 2 is a second SEM_WAIT with END_OF_JOB, on SEM[1], rung at 4,144 behind job 1. Jobs 3 and 4 (GEMM and NOP) are rung at 8,544, while job 2 is the head and blocked, and SEM[1] is written at 9,344.
     - Job 2 restarts at 4,144, job 3 at 8,544, and job 4 is released at 10,544, so context 0 reads WAITING at CONSUMER 4 at 10,500 and job 4 has no DEADLINE_MISS.
   * - ``restart_behind_head_fifth_doorbell``
     - Job 2 (a GEMM and two NOPs) is rung by three doorbells at 500, 800 and 1,100 while job 1 holds the head, and jobs 3 and 4 by a fifth doorbell at 6,500. SEM[0] is written at 7,344.
     - Job 3 restarts at 6,500 and job 4 is released at 8,500, so context 0 reads WAITING at CONSUMER 6 at 8,450 and job 4 has no DEADLINE_MISS. The fifth doorbell lies beyond the four pending marks of the context (see ``doc/known_issues.rst``).
   * - ``aperiodic_head_deadline``
     - EDF. Context 3 (DEADLINE 3,000) is rung at time 1,000 with the long job followed by a short job. Context 8 (DEADLINE 5,000) is rung at time 5,000.
     - The long job has DEADLINE_MISS. The short job's deadline starts when it becomes the head job, so it completes without DEADLINE_MISS.
   * - ``release_window_fp``, ``release_window_rm``, ``release_window_edf``
     - Two periodic contexts (PERIOD 2,000 and 3,100) of short jobs, with a context of sixteen single-tile GEMMs that keeps the array busy, and no stalls on the memory channels.
     - No decision names a periodic context from its END_OF_JOB record until its next release.
   * - ``review_d7_d8_nongemm_order``, ``review_d7_d8_reads_same_cycle``
     - Context 1 (PRIORITY 2) runs the long job followed by a SEM_SIGNAL. During it, context 4 (PRIORITY 6) is rung with a SEM_WAIT, a NOP and a SEM_SIGNAL, and 1,000 cycles later context 2 (PRIORITY 5) with a NOP, the SEM_SIGNAL that releases the waiter, and a NOP. STATUS and CONSUMER of context 1 are read after the last record of context 4, 17 cycles apart in the first case and in the same cycle in the second.
     - Every record of contexts 2 and 4 is written while context 1 still reads as RUNNING at CONSUMER 0 (review D7).
   * - ``review_d8_signal_after_last_tile``
     - Context 1 (PRIORITY 4) runs a 64 x 32 x 1,024 GEMM followed by a SEM_SIGNAL, context 6 waits on that semaphore, and context 5 (PRIORITY 0) is rung with the long job 200 cycles into the GEMM's last tile.
     - The GEMM completes with both tiles and is not suspended, and the waiter's records are written while context 5 reads as RUNNING (review D8).
   * - ``next_job_overlap``
     - Three contexts of rising priority value rung at once: an INT8 full-shape 128 x 64 x 1,024 GEMM, an E4M3 x E5M2 half-shape 64 x 64 x 1,024 GEMM to FP32 and an INT4 x INT4 quarter-shape 64 x 64 x 512 GEMM to INT32.
     - The gaps between the last k-step of one job and the first of the next are reported (see Measured targets).
   * - ``pool_s1_standby_kept``
     - Periodic context 5 (better than both, PERIOD 13,600, LEAD_TIME 3,000) runs its first job, and at its record context 11 (PRIORITY 4) is rung with a 64 x 64 x 1,024 GEMM. Context 12 (PRIORITY 3) is rung with 16 tiles of K = 128 20 cycles after the last tile of context 11 starts, with 300-cycle write latency, so it is the best ready context while context 11 finishes. The second release of context 5 falls about 580 cycles after that tile's end, while context 11 still stores.
     - Context 12 is dispatched while context 11 finishes without taking the standby, whose first-tile lines are read only once (``sched standby_kept``). Context 5 preempts context 12 within 64 cycles of the tile end or its release decision, and context 12 resumes (review S1).
   * - ``pool_s2_release_before_last_start``
     - A better context is rung 750 cycles into the third of four half-shape tiles of K = 1,024 that share one B panel, when the last tile's A strip has landed and the tile has been issued and not started. A worse context is ready.
     - The job is preempted before its last tile, which is dropped and resumed, its result is exact, and the preemptor starts within 64 cycles of the last of its conditions (review S2).
   * - ``pool_s4_budget_from_first_tile``
     - Context 9 (PRIORITY 1, BUDGET 3,000, OVERRUN_ABORT) runs one half-shape tile of K = 4,096. Context 7 (PRIORITY 0, BUDGET 2,000, OVERRUN_ABORT) is rung with a 32 x 32 x 256 GEMM 20 cycles after that tile starts, so it is dispatched while the tile computes and its first tile follows the tile's end about 4,000 cycles later.
     - Context 7 completes with OK, context 9 completes with OK after its one tile, and ERR_STATUS[0] is set by the overrun of context 9 in its own last tile (review S4).
   * - ``pool_s5_dropped_tiles_idle``
     - Jobs of tiles of K = 64: context 7 is preempted in its third tile, aborted in its resumed run, and context 11 is preempted by a half-shape job. A 2,000-cycle idle window follows 6,000 cycles after the last record, and a Q-channel request 9,000 cycles after it.
     - Results exact, no quadrant powered in the window, and the request accepted with every quadrant off (review S5).
   * - ``pool_third_preempts_second``
     - Context 12 (PRIORITY 3) is rung with 16 tiles of K = 64 20 cycles after the last tile of a 64 x 64 x 1,024 job of context 11 (PRIORITY 4) starts, and context 5 (PRIORITY 0) 150 cycles after that tile ends, with 300-cycle write latency, when context 12 has started its first tiles.
     - The second job is preempted while the first still stores, and resumes. Every result exact.
   * - ``pool_standby_load_behind_running_strip``
     - Context 11 runs a 32 x 32 x 512 GEMM whose B strip is 512 one-beat rows (stored rows padded to 64 bytes, so they are not packed), with 200-cycle read latency, when the second job of periodic context 5 (PERIOD 6,000, LEAD_TIME 6,000) comes due. Its loads can start once the first job's stores are done, about 3,800 cycles before the release.
     - The preemptor starts within 64 cycles of its release decision, and context 11 resumes.
   * - ``pool_standby_kept_over_next_job``
     - The second job of periodic context 5 (PERIOD 8,000, LEAD_TIME 5,500) is the standby and is loaded while context 4 runs four tiles. Context 11, with a B strip of 512 one-beat rows padded as above, is then dispatched as the plain next job, with 200-cycle read latency.
     - The standby's first-tile lines are read only once, and it starts within 64 cycles of its release decision.
   * - ``pool_dispatched_standby_starts``
     - Periodic context 1 (PRIORITY 0, PERIOD 5,000) and context 2 (PRIORITY 1, PERIOD 8,000, DEADLINE 8,000) with LEAD_TIME 7,000 and 200-cycle latencies. Context 2 is dispatched when the first job of context 1 has finished, with its strips read as the standby, and the second job of context 1 then comes due within the lead time.
     - Context 2 completes without DEADLINE_MISS and no error is raised.
   * - ``pool_next_job_uses_standby_strips``
     - Three contexts of rising priority value with one GEMM each, rung together, with 4-cycle latencies and ``start_operands`` set to ``first_read``.
     - Each next job starts within 64 cycles of the last of its dispatch decision, its descriptor, the first read of its first-tile strips and its quadrants.
   * - ``pool_preempt_last_tile_standby``
     - A better context is rung 300 cycles into the last tile of a 64 x 64 x 1,024 job, while the next job is already dispatched.
     - The running job completes with OK, the preemptor starts within 64 cycles of the last of its conditions, every result exact.
   * - ``pool_standby_replaced``
     - Periodic context 5 (PERIOD 22,000, 32 x 32 x 2,048 jobs) becomes the standby near time 10,120 beside the long job of context 11, with LEAD_TIME 12,000, K-contiguous B operands and 400-cycle read latency. The second job of periodic context 3 (better, released near time 19,500) is rung at time 13,000, while the standby load of context 5 is under way.
     - Context 3 becomes the standby and preempts within 64 cycles of the tile end, and the later job of context 5 is exact.
   * - ``pool_abort_finishing``, ``pool_abort_finishing_store``
     - ABORT 100 or 250 cycles after the end of the last tile of a 64 x 64 x 1,024 GEMM, whose block store is slowed by 300-cycle write latency, while the next context's job runs. The first ABORT meets the drain before the last block's store is issued, and the second meets that store while it waits for its responses.
     - SW_ABORT, SKIPPED for the rest of the job, the next job of the context and the other context exact.
   * - ``pool_quarter_to_full_drain``
     - A quarter-shape job of 16 tiles, a full-shape job and a quarter-shape job, with power switch delays of 200 to 400 ns.
     - Quadrants powered for every k-step of the full-shape job while the quarter job drains, starts within 64 cycles of the last of their conditions, results exact.
   * - ``pool_kchunk_resume_storing``
     - A 64 x 64 x 256 GEMM with Kc = 64 and INT32 output, preempted in the first chunk of its second output tile, with 1,500-cycle write latency.
     - The job resumes while the store of its first output tile still waits for its response, RESUME_TILE as started, result exact.
   * - ``idle_between_periodic_jobs``, ``idle_blocked_wait``
     - A 2,500-cycle window from 600 cycles after a periodic job, whose next release is 30,000 ticks away, and a 10,000-cycle window from 6,000 cycles after a job while another context waits on a semaphore. The pending job is aborted after the window, so that no array activity follows it.
     - No toggle in the array and post-processing while work is pending, with all four quadrants powered throughout the first window and no quadrant powered throughout the second, which starts after the 4,096-cycle idle power-down.
   * - ``decision_32ctx_doorbells_*``, ``decision_32ctx_releases_*``, ``decision_32ctx_both_*``
     - For each discipline, 32 doorbells back to back with distinct keys, 32 periodic releases due on one tick of 16,384 cycles, and 16 releases with 16 doorbells on the same tick.
     - Decision within 4 cycles of every doorbell and release.
   * - ``decision_reached_wait``, ``decision_wait_behind_nop``, ``decision_signal_head``
     - Context 0 (PRIORITY 5) runs a 96 x 96 x 48 GEMM of nine tiles. Context 2 (PRIORITY 9) is rung with one GEMM 20 cycles into the first tile, and context 1 (PRIORITY 7) 3 cycles after that doorbell completes, with a SEM_WAIT on semaphore 0 for target 3 followed by a GEMM. SEM[0] holds 5, so the wait is reached. The second case puts a NOP ahead of the SEM_WAIT, and the third a SEM_SIGNAL in its place. Read latency 4 to 30 cycles.
     - Every decision from the first one that names context 1 until its dispatch names context 1 (``sched decisions_name``). The span starts there because the decision of context 2's doorbell may follow context 1's doorbell.
   * - ``decision_periodic_eoj_released``
     - Periodic context 0 (PRIORITY 3, PERIOD 40) is rung with two jobs, a quarter-shape 32 x 48 x 24 GEMM of six tiles and a quarter-shape 16 x 16 x 8 GEMM, and context 1 (PRIORITY 8) is rung with one GEMM right after it. Read latency 4 to 20 cycles, write latency 4, PRESCALER 0.
     - The second job is released long before the last tile of the first starts, so every decision from that tile start until the dispatch of the second job names context 0.
   * - ``cfg_doorbell_<write>_<discipline>_idle<n>`` for write ``prio`` and ``period``, discipline ``fp`` and ``rm``, and n from 0 to 3
     - Context 0 runs a 64 x 32 x 1,024 GEMM of two tiles while contexts 1 to 30 wait behind it with worse keys. 300 cycles into the first tile, context 31 gets a PRIORITY or PERIOD write and then its doorbell, n idle bus cycles after the write's B handshake, so that the two W handshakes are n + 2 cycles apart. The write either makes context 31 the best context under the discipline in force or changes its other key while it is already the best.
     - Decision within 4 cycles of the doorbell, naming context 31, with every context active, and one preemption of context 0 that is resumed.
   * - ``cfg_doorbell_switch_fp_to_rm_idle<n>``, ``cfg_doorbell_switch_rm_to_fp_idle<n>``
     - The same, with a DISCIPLINE write in place of the key write. Context 31 is the worst context under the old discipline and the best under the new one.
     - As above.
   * - ``q_accept_power_down_wake``
     - ``qreq_n`` falls 300 cycles after a job, stays stopped for 3,000 cycles, and a second job is rung 6,000 cycles after the first.
     - Accept when idle, quadrants off while stopped, the job after the wake-up is bit-exact.
   * - ``q_deny_running_and_queued``, ``q_deny_blocked_job``
     - ``qreq_n`` falls during the long job with another job queued, and while the only job waits on a semaphore.
     - Deny.
   * - ``q_split_write_held_read``
     - ``qreq_n`` falls while a write has AW without W, and while read data waits with RREADY low, each for 24 cycles.
     - No accept while the transaction is open, either answer after it.
   * - ``power_shape_sequence``
     - Nine GEMMs alternating full, half and quarter shape in both directions, with switch delays up to 400 ns. The quarter-to-full steps request power while the quarter job drains.
     - Quadrants powered for every k-step, bit-exact results.
   * - ``pwr_stuck_low_power_up``
     - PWR_TIMEOUT of 0x40 (1,024 cycles). The switch of Q3 never acknowledges its first power-up, which a full-shape job asks for. During the stall a Q-channel request with a read of ID offered 4 cycles after ``qreq_n`` falls, and a read of PWR_FAILED. After the failure, PWR_FAILED and ERR_STATUS are read, ERR_STATUS[4] is cleared and read again. Then a half-shape and a quarter-shape job, a full-shape job and another half-shape job are rung, and a last request with a read of PWR_FAILED follows.
     - The requests are denied and the reads end within 8 cycles of the denial. ``pwr_req[3]`` falls exactly at the timeout. PWR_FAILED reads 0x8 and ERR_STATUS[4] is set once and stays clear after it is cleared. Both full-shape jobs are retired as SW_ABORT without a tile and without output, and the other jobs are bit-exact.
   * - ``pwr_stuck_high_power_down``
     - The same timeout and jobs, with the switch of Q3 never acknowledging its first power-down, after a full-shape job that completes. The request comes 100 cycles after that job's record and its read of ID 8 cycles later, while the engine waits for the power-down.
     - The request is denied at the timeout and its read is then taken and ends within 8 cycles. The rest as above, with the first job bit-exact.
   * - ``idle_after_jobs``, ``idle_check_sees_activity``
     - A 10,000-cycle window starting 600 cycles after the last record, with no further doorbell, and a 100-cycle window inside a tile of 256 k-steps.
     - No toggle in the array and post-processing while idle, and the check flags a running job.
   * - ``pending_qactive_record``
     - A 32 x 32 x 8 GEMM and a NOP, each with END_OF_JOB, rung by one doorbell, with 40-cycle write latency. ``expect_qactive`` runs for 30 cycles from the cycle after the AW of the GEMM's record, and for 30 cycles from the cycle after its write response.
     - ``qactive`` stays high while either record is being written, because both descriptors are pending until CONSUMER passes them.
   * - ``pending_disabled_waiting``
     - Context 0 is programmed with CONTROL.ENABLE clear and rung with a 4 x 4 x 4 GEMM. 50 cycles later DOORBELL, CONSUMER and STATUS are read, ``expect_qactive`` runs for 64 cycles and a Q-channel request follows. ENABLE is then set.
     - DOORBELL reads 1, CONSUMER 0 and STATUS 0x10 (WAITING), ``qactive`` is high, the request is denied, and the GEMM completes once enabled.
   * - ``pending_deadline_record``
     - An aperiodic context with a job of two 64 x 64 x 64 GEMMs. The second is rung one cycle after the AW of the first one's record, with 40-cycle write latency, so the first is still pending at that doorbell. DEADLINE lies between the cycles from the second doorbell to the second record and the cycles from the first doorbell to it.
     - The job keeps the deadline of its first doorbell, so the second record carries DEADLINE_MISS (discipline model).

Small configuration
-------------------

``make test-top-small`` builds the top-level testbench with ``MAR_TB_SMALL`` defined, which instantiates ``mar_top_small`` (4x4 array, 4 contexts, 4 semaphores, 32 KiB scratchpad), and runs the cases of ``dv/tests/cases_small``, each as a job of its own (``top-small-case-<name>``).
It is part of ``make test``.
The cases are written by ``dv/model/gen_sched_cases.py`` with ``config`` set to ``small``.
The model then applies the configuration's array dimension to tiles and windows, its semaphore count to the descriptor checks and the lines of its scratchpad half (SPAD_CONFIG[15:0] x 16, 512 lines) to the window check.
Each case reads CONFIG and SPAD_CONFIG at its start and fails unless they give the configuration that the model assumes, and the discipline model counts tiles on the 4x4 array.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Requirement
   * - ``small_window_past_half``
     - Three contexts with a 12 x 12 x 40 GEMM each, whose buffers take 26 and 64 lines. Context 0 has 64 lines from line 449, one line past the half, context 2 has 64 lines from line 513, and context 1 has 64 lines from line 0.
     - Contexts 0 and 2 are retired as DECODE_ERROR, and context 1 is bit-exact.
   * - ``small_budget_preempt_abort``
     - Context 0 (PRIORITY 200, OVERRUN_ABORT) runs a 12 x 12 x 40 GEMM of nine tiles with 4-cycle latencies. Context 1 (PRIORITY 5) is rung with the same GEMM at context 0's third tile start, and context 0 resumes after it. BUDGET lies below the cycles from context 0's first tile to context 1's first tile plus those from its resumed first tile to its last tile start, and above the same count ended at context 0's suspended done.
     - Context 0 is retired as BUDGET_ABORT, because the count passes BUDGET while tiles remain, and context 1 is bit-exact.
   * - ``small_budget_preempt_ok``
     - The same with BUDGET above every cycle charged to context 0 and below the cycles from its first tile to its last tile start.
     - Both GEMMs complete with OK, because the preemptor's cycles are not charged.
   * - ``small_budget_suspended_abort``
     - ``budget_suspended_abort`` with the GEMMs of ``small_budget_preempt_abort`` and BUDGET 5,300.
     - As for the shipped configuration.
   * - ``small_budget_abort_suspended_kept``, ``small_budget_suspended_next_job``
     - ``budget_abort_suspended_kept`` and ``budget_suspended_next_job`` with GEMMs of 12 x 12 x 40 for context 0, 8 x 8 x 40 for context 1 and 4 x 8 x 40 for the second job, BUDGET 5,600 and the ABORT 1,000 cycles after context 1's dispatch in the first case, and BUDGET 5,300 and then 7,900 in the second.
     - As for the shipped configuration.
   * - ``small_pending_qactive_record``, ``small_pending_disabled_waiting``, ``small_pending_deadline_record``
     - The cases ``pending_*`` of the shipped configuration, with GEMMs of 8 x 8 x 8, 4 x 4 x 4 and 8 x 8 x 16.
     - As for the shipped configuration.

Random regression
-----------------

``dv/model/gen_random.py`` turns a seed into an ordinary case description, written into the build folder and never into ``dv/tests/cases``.
A seed fixes the whole case, so a failing seed is reproduced by generating it again.
There are two profiles.
``rand_<seed>`` is the plain profile, and ``wide_<seed>`` (``--wide``) is the same seed with the additions listed below, drawn from a random stream of their own, so that a plain seed keeps its case when the additions change.
The generator prints one ``stimulus`` line per seed with counts of what the case contains, and ``run_cases.py`` prints a ``hits`` line with counts of what the run reached (statuses, dispatches, tiles, preemptions, resumptions, Q-channel answers), so that seeds can be chosen for breadth.

Constraints
~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Range
   * - Contexts
     - 1 to 32 with context numbers drawn at random, each enabled with its own window. The windows are disjoint, lie in random order with random gaps, and together fill at most the 8,192 lines of a scratchpad half. Each window holds at least 128 lines.
   * - Context role
     - Plain (60 %), aborted by software (20 %) or run with a budget (20 %). A context with a budget has one GEMM per job and no DMA error, and an aborted context has no SEM_SIGNAL and no DMA error.
   * - Descriptors
     - 1 to 6 per context before semaphores are placed, GEMM or NOP, with END_OF_JOB on 40 % and on the last, IRQ on 50 % and FENCE on 15 %. The ring holds all of them, and its size is up to four times that.
   * - GEMM formats
     - Integer pairs and FP8 pairs in about equal share, each output format the mode allows, and in 4 % of the GEMMs of plain contexts a pair that is not a mode, which is retired as DECODE_ERROR.
   * - GEMM sizes
     - M, N and K from 1 to 300, drawn log-uniformly, and K from 300 to 1,024 in 6 % of the GEMMs. Kc below K in 40 %, made even where an INT4 operand is stored K-contiguous. Mb and Nb from 1 to 4 in 25 %. A GEMM that does not fit its window or the seed's length after 60 draws is replaced by a small quarter-shape INT8 GEMM, so about two thirds of the GEMMs of the plain profile are quarter shape.
   * - GEMM layout
     - Shape, TRANS_A and TRANS_B uniform. Unaligned addresses in 50 %, padded strides in 50 %, random bytes between stored rows in 20 %.
   * - Post-processing
     - ReLU, bias, scale and clamp each in 25 % to 35 %, with clamp bounds in either order.
   * - Operand data
     - Uniform over all values, or sparse, extreme (integer), or normal, special, subnormal, large and positive (FP8).
   * - DMA errors
     - SLVERR or DECERR on the A, B or C range of 6 % of the GEMMs of plain contexts.
   * - Semaphores
     - Up to five semaphores, each with one signalling and one waiting context. Signals go only from a lower to a higher rank of a random order of the contexts, and the targets of a waiter rise in ring order up to the number of signals, so no cycle of waits can form.
   * - Scheduling
     - Discipline, PRESCALER (0 to 3), LEAD_TIME (0 to 3,000 ticks), PRIORITY (0 to 15) and PERIOD drawn at random. 30 % of the contexts are periodic, with periods that keep their jobs' releases within the seed's length. 40 % have a DEADLINE of 100 to 20,000 ticks and the rest none that a run reaches. A budget is 0.3 to 3 times the k-steps of the context's median GEMM, with OVERRUN_ABORT in 70 %.
   * - Timed stimulus
     - Half of the contexts ring their first doorbell after a random delay, and 30 % ring the rest of their ring with a second doorbell later. Each aborted context gets 1 to 3 ABORT writes, and every seed 0 to 3 DISCIPLINE writes and 0 to 2 Q-channel requests, all at random cycles.
   * - Memory
     - Read and write latency drawn per burst between a lower end of 20 to 120 cycles and an upper end of up to 400 cycles. Ready and valid stalls of 0 to 40 % on every AXI4 channel, read data reordered and interleaved or not, and RREADY and BREADY of the AXI4-Lite master held back by up to 6 cycles.
   * - Reset
     - 10 % of the seeds reset the engine at a random cycle while the first run of the rings is in traffic, and then program and run the rings again from the start. In the plain profile the testbench reloads the initial image at the reset. These seeds have no timed stimulus and no software abort.
   * - Length
     - A seed's GEMMs are drawn within an estimate of 8,000 to 30,000 cycles, and most seeds run for 10,000 to 50,000 cycles.

The wide profile adds:

.. list-table::
   :header-rows: 1

   * - Item
     - Range
   * - GEMM sizes
     - A GEMM that does not fit its window or the seed's length is halved in M, N and K, with single-tile blocks, until it fits, and only then replaced. Full, half and quarter shape then come in about equal share.
   * - Decode errors
     - 5 % of the descriptors of plain contexts fail one other decode check: an output format that the mode does not allow (including codes 5 to 7), shape 3, Mb or Nb of 0, an odd Kc below K with an INT4 operand stored K-contiguous, Mb and Nb of 200 (buffers larger than any window), a SEM_SIGNAL or SEM_WAIT with a semaphore index of 32 to 255, or a type of 4 to 255.
   * - DMA errors
     - 40 % of the DMA errors of GEMMs with a bias or scale vector fall on that vector instead.
   * - Addresses
     - 30 % of the seeds place rings and operands above 4 GiB (bits 39:32 nonzero).
   * - Ring wrap
     - A quarter of the contexts without a SEM_WAIT get a ring of a half or a quarter of their descriptors, which software refills once the context's CONSUMER has reached the ring's end. A waiter never wraps, so a refill cannot wait on a signal that is placed behind it.
   * - Reset
     - A further 10 % of the seeds reset in traffic, and 60 % of the resets keep the memory that the first run left (``reset_keep_memory``). Budgets are left out of those seeds, because a budget abort in one run and not in the other would leave skipped output written.

Outcomes left to timing
~~~~~~~~~~~~~~~~~~~~~~~

For these the check accepts every outcome that the specification permits, takes the outcome that the run shows, and then checks everything that follows from it against the reference model.

.. list-table::
   :header-rows: 1

   * - Event
     - Permitted outcomes and what is checked
   * - ABORT at a random cycle
     - The descriptor that the abort rules of the interface specification (Budget and abort, and Concurrent requests on one resource) name for the cycle of the W handshake is retired as SW_ABORT, or the write is ignored where the rules say so. The discipline model checks each write and each SW_ABORT record against the rules. Each output byte of an aborted GEMM holds either its earlier value or its final value, and the rest of the job is SKIPPED.
   * - ABORT during the record write of a descriptor of a job that has already failed
     - The abort applies to the next pending descriptor of the job, which the failure also retires as SKIPPED. Both SKIPPED and SW_ABORT are accepted for it, with the record, STATUS[15:8] and the record's status byte in memory to match.
   * - Budget with OVERRUN_ABORT
     - A GEMM of more than one tile may be retired as BUDGET_ABORT. It must be when its k-steps before its last tile alone pass the budget. A GEMM of one tile is never aborted.
   * - ERR_STATUS[0]
     - May be set wherever a context has a budget, and must be set when a job's k-steps alone pass its budget or a BUDGET_ABORT was seen.
   * - ERR_STATUS[1] and DEADLINE_MISS
     - ERR_STATUS[1] may be set only where some context has a deadline that a run can reach. DEADLINE_MISS is checked by the discipline model against the held deadline and the record's time stamp.
   * - ERR_CAPTURE
     - Checked only when the failures of a seed all belong to one context.
   * - Q-channel request
     - Accept or deny. The testbench fails an accept while a job is pending or an AXI4-Lite transaction is open, and checks that the quadrants are off while stopped.
   * - A GEMM that finishes while another context is dispatched
     - A GEMM that has started its last tile, that passed its budget or whose loads failed may leave its context counted as ready or not until its record, and a decision may match the state just after the next record issue. A GEMM that another context's dispatch finds with tiles left and that is then retired as BUDGET_ABORT or DMA_ERROR without a resumption was not suspended.
   * - Reset with the memory kept
     - The run after the reset starts from the memory that the first run left, partly written bursts included. Each GEMM that completes in the second run must be bit-exact. Output of skipped and failed descriptors is compared as without the reset, because the first run cannot have run a descriptor that the second one skips.

Checks
~~~~~~

Every seed runs with the discipline model, the 4-cycle decision bound and the 64-cycle start bound, which is checked on every change of job as described under Checks and fails the seed when missed.
Seeds of the 500-seed run below were generated before that and carry ``start_bound: report``, and their start measures were read from the run's log.
After the rings have run, the testbench checks CONSUMER, JOBS, IRQ_STATUS, the semaphores and the ``irq`` lines, which do not depend on timing, reads STATUS and RESUME of every context and ERR_STATUS, ERR_CAPTURE and ERR_ADDR_HI into the trace, and writes every line the engine wrote to ``memdump.hex``.
It then asks for a Q-channel stop, which must be accepted once every quadrant is off, and checks that STATUS.busy is clear and every context is idle with no resume point.
The scoreboard checks throughout that each record carries the index of the context's next descriptor and lands in its slot, so a record lost, repeated or out of ring order fails.
The cycle watchdog (``max_cycles`` of four times the estimate plus 150,000 cycles) fails a seed that hangs, and every assertion of the RTL and the testbench stays enabled.
``dv/model/rand_check.py`` then runs the model again with the aborts that the run shows and compares:

* every descriptor has exactly one record, with the status that the model gives;
* STATUS[15:8] of each context is the status of its last record, and RESUME is not valid;
* ERR_STATUS[3:2], ERR_CAPTURE and the valid bit of ERR_ADDR_HI;
* every byte of memory that the model compares, and no byte written outside an output region or a record.

The last check takes the union of all output regions, so a GEMM that writes into another GEMM's output is caught only by the compare of that output.

Running
~~~~~~~

``make test`` runs the seeds of ``RAND_CI_SEEDS`` and ``WIDE_CI_SEEDS`` in ``dv/top/test.mk`` as case jobs of their own (``top-case-rand_<seed>``, ``top-case-wide_<seed>``), and ``test-rand`` fails unless each has a PASS, XPASS or XFAIL line.
The CI seeds are ``rand_10``, ``rand_11``, ``rand_112`` and ``rand_113``, and ``wide_3`` (a reset in traffic with the memory kept, a DMA error and six contexts) and ``wide_37`` (18 contexts with decode errors of three kinds, DMA errors, software aborts, a ring that wraps and addresses above 4 GiB). Each takes 15 to 42 seconds of processor time.
``make regress SEEDS=<n> SEED_FIRST=<s>`` generates seeds s to s+n-1, runs them three at a time and prints each failing seed with its reason, and ``PROFILE=wide`` runs the wide profile.
A seed that fails stays in use and is listed in ``dv/xfail.txt`` with its reason.

Results
~~~~~~~

The plain profile was run on main's RTL and testbench as of the start of this date's work (commit bea01dd), with main's simulator, from seed 1000 on.
500 seeds were planned, and 198 of them (1000 to 1184, 1186, and 1450 to 1461 from the other end) finished in the time available, two or three at a time on a shared machine, in 1,676 to 88,657 cycles each.
The other seeds were not run.
The checks used are those of this release, which include five corrections of the discipline model and one of ``rand_check.py`` found on the first failing seeds of this run.
179 seeds pass and 19 fail, all on the discipline model's checks:

.. list-table::
   :header-rows: 1

   * - Group
     - Seeds
     - Seen
   * - DEADLINE_MISS
     - 1002, 1018, 1034, 1054, 1073, 1097, 1100, 1104, 1112, 1117, 1174, 1176, 1180, 1182, 1184, 1455, 1458
     - A job whose first descriptor is a NOP or SEM_SIGNAL, behind a job of the same context that missed its deadline, has DEADLINE_MISS on that record before its own deadline. Four of the contexts (1180, 1182, 1455, 1458) are periodic.
   * - Periodic release
     - 1012
     - Under EDF a periodic job made pending more than PERIOD after its release keeps the old release and preempts a context with an earlier deadline.
   * - Abort rule
     - 1021
     - An ABORT write during the record write of a descriptor of a job already failed by an abort hits the descriptor after the next one.

No seed failed on record status, data, the start bound, a hang, an assertion or the idle check.
Over the 198 seeds there were 1,935 changes of job between contexts and 537 within a context, every one within 35 cycles of the last of its conditions, and no standby start was measured from the tile end.
The run reached 2,658 GEMMs (449 full, 386 half and 1,823 quarter shape, 243 with K chunks), 2,712 dispatches, 3,632 tiles, 316 preemptions and 262 resumptions, 171 SW_ABORT, 66 BUDGET_ABORT, 101 DMA_ERROR, 62 DECODE_ERROR and 177 SKIPPED records, 174 records with DEADLINE_MISS, 136 Q-channel denials and 217 accepts, and 18 resets in traffic.

The seeds listed as failing on the release before this one were run again on main's simulator with the same checks.
``rand_22``, ``rand_29``, ``rand_33``, ``rand_105``, ``rand_106``, ``rand_110``, ``rand_113`` and ``rand_114`` pass, and for 29, 33, 106, 110 and 113 the earlier discipline model still fails traces of main's simulator that the corrected one passes.
``rand_101`` and ``rand_115`` fail in the DEADLINE_MISS group, ``rand_25`` in the periodic release group, and ``rand_109`` because a dispatched GEMM that has started no tile is taken off the array for a context with an equal PRIORITY.
The four plain CI seeds pass with the start bound asserted, ``wide_3`` and ``wide_33`` pass on the testbench of this release (their resets keep the memory), ``wide_1`` and ``wide_27`` pass on main's simulator, and ``wide_37`` fails in the DEADLINE_MISS group. No other seed of the wide profile was run then.
On the RTL of this release, every seed that failed in that run or in earlier ones (23 plain seeds), the CI seeds, the plain seeds 22, 29, 33, 105, 106, 110 and 114 and the wide seeds 1, 3, 27, 33 and 37 were run again with ``run_cases.py`` on the release's simulator, 39 seeds in all.
36 passed, among them every seed of the periodic release and equal key groups, 15 of the 17 seeds of the DEADLINE_MISS group, and ``rand_101``, ``rand_115`` and ``wide_37``, after the scheduler changes of this release.
``rand_1021`` (abort rule) and ``rand_1458`` (DEADLINE_MISS) still failed in that run, and ``rand_1117`` failed the start bound with 151 cycles from the last of its conditions.
On the RTL of this release these three pass (see below). ``rand_1001``, ``rand_1005``, ``rand_1016``, ``rand_1026``, ``rand_1031``, ``rand_1033``, ``rand_1035``, ``rand_1037``, ``rand_1048``, ``rand_1189``, ``wide_64`` and ``wide_71`` passed with the fixes aimed at them, on their own branches before the last merges, and were not run again on the merged RTL.
Of the other 302 seeds of the planned 500, only 1185 and 1187 to 1200 were run, in the later run below.

A later run of the plain seeds 1041 to 1200 and the wide seeds 1 to 90 found three more faults of the checks, which were corrected.
The start bound measured the next job after an overrun from the last tile end, although an overrun with CONTROL.OVERRUN_ABORT set means that the running descriptor starts no further tile, so the overrun, BUDGET cycles after the descriptor's first tile in its dispatch, is now one more condition of the next job, as the ABORT write is for a GEMM aborted before its first tile (``rand_1056``, ``wide_15``).
The discipline model expected a decision at the release of a context whose head is a SEM_WAIT that is not yet satisfied, although such a context is blocked and not ready, so the decision is now expected only once the SEM_SIGNAL that reaches the target has added to the counter (``rand_1066``).
The discipline model also took a dispatch of another context after an ABORT write or an overrun as a preemption of the stopped GEMM, and a dispatch of the same context as a dispatch of the stopped GEMM again whenever its record AW came after the dispatch, which the specification allows because a record's AWVALID can follow its issue by some cycles (``rand_1124``, ``wide_29``).
The directed cases and the CI seeds run with the corrected checks in ``make test``.

On the RTL of this release the seeds that failed in these runs (``wide_68``, ``wide_79``, ``rand_1021``, ``rand_1117``, ``rand_1197`` and ``rand_1458``) and 39 seeds never run before (plain 1201 to 1226 and wide 91 to 103) were run with ``run_cases.py`` on the top-level simulator, two at a time, in 3,871 seconds.
All but ``wide_68`` pass, which misses the start bound by a first tile of one k-step that waits for a drain register (see the known issues).
The 45 seeds reached 730 dispatches, 1,120 tiles, 50 preemptions and 57 resumptions, and their records hold 33 SW_ABORT, 13 BUDGET_ABORT, 26 DMA_ERROR, 35 DECODE_ERROR and 46 SKIPPED statuses and 36 DEADLINE_MISS flags, with 57 Q-channel accepts, 24 denials and 10 resets.
Of 509 starts after a change of context, every one but that of ``wide_68`` (128 cycles) starts within 64 cycles of the last of its conditions, and 152 starts within a context take 1 to 34 cycles.

On the RTL of this release 54 seeds were run with ``run_cases.py``, two at a time: the plain seeds 1227 to 1256, 1042 and 1045, the wide seeds 104 to 118, 68 and the six CI seeds.
51 pass. ``wide_68`` misses the start bound as before, and ``rand_1243`` and ``wide_107`` fail checks of the discipline model that are taken to be faults of the model (see the known issues).
On the RTL of the release before, the same seeds gave the same results except that ``wide_107`` passed.

The charge end of this release was run against 99 seeds with ``run_cases.py``, three at a time, on commit 53b2f1f, whose RTL logic is that of this release, and on commit b86a873 before it: the plain seeds 1227 to 1286, 1042, 1045 and the four plain CI seeds, and the wide seeds 104 to 133, 68 and the two wide CI seeds.
Each seed gave the same trace on both.
95 pass. ``wide_68``, ``rand_1243`` and ``wide_107`` fail as listed in the known issues, and ``wide_130``, new in this run, fails the DEADLINE_MISS check of the discipline model on a periodic job made pending together with the job before it (see the known issues).
No seed aborts a job of a context with a budget, so the charge end is not reached by them.

These are not generated: errors on descriptor fetches and record writes, writes of TIME_LO, PRIORITY, PERIOD, DEADLINE or CTRL while work is pending, disabled contexts with pending descriptors, software aborts of contexts with a budget, a DMA error or a SEM_SIGNAL, stalls of the AXI4-Lite master's own valid signals, and the small configuration.
The plain profile's reset reloads the initial memory, and the wide profile's reset seeds keep it.

Cover points
------------

Each point below is reached by the cases named, which is checked by reading the case descriptions and the memory model's settings, not yet by a coverage tool.

.. list-table::
   :header-rows: 1

   * - Point
     - Cases
   * - INT8 and INT32 output, each with and without bias, scale, ReLU and clamp
     - ``post_*``, ``multi_ctx_fp``
   * - TRANS_A and TRANS_B in all four combinations
     - ``gemm_trans_*``, ``gemm_MxNxK``
   * - M, N and K each of 1, 31, 32, 33 and above 64
     - ``gemm_*``
   * - Unaligned operand, vector and output addresses, and strides that are not a multiple of 32
     - ``gemm_100x70x45``, ``post_int8_all``, ``gemm_MxNxK``
   * - Read data interleaved between IDs, and read and write responses out of order
     - every case except ``in_order_memory`` and the ``bench_*`` cases
   * - Stalls on every channel, and 200-cycle latency with stalls
     - ``latency_200_backpressure``
   * - SLVERR and DECERR on a read, DECERR on a write
     - ``dma_read_error``, ``dma_write_error``
   * - Each decode check, SKIPPED SEM_SIGNAL increment, IRQ flag on a skipped descriptor
     - ``decode_skip``
   * - SEM_WAIT blocked and released, wrap of a semaphore counter
     - ``semaphores``
   * - Ring index wrap and slot reuse
     - ``ring_wrap``
   * - Each discipline, tied keys, 32 ready contexts, deadlines across the 48-bit wrap
     - ``sched_*``
   * - Reset during data transfer and during descriptor fetch
     - ``reset_mid_gemm``, ``reset_early``
   * - Interrupt lines of all four groups, enabled and masked
     - ``irq_groups``

Running
-------

``make test-model`` runs the model's self-test against plain NumPy and scalar references.
``make test-top`` builds the simulator once and runs every case, and ``make test-top TOP_CASES="gemm_1x1x1 decode_skip"`` runs a subset.
A failing case is reported as FAIL and fails the target, unless it fails only as ``dv/xfail.txt`` lists it, in which case it is reported as XFAIL.
A listed case that passes is reported as XPASS and counts as a pass, so a fix can land before its entry is removed.

An entry of ``dv/xfail.txt`` is a line ``<case name> <reason>`` followed by indented lines ``symptom <pattern>``, each a Python regular expression that is searched for in one failure line.
The failures of a case are reported as lines (Verilator's time stamp removed):

.. list-table::
   :header-rows: 1

   * - Failure
     - Failure lines
   * - Simulation ends on the testbench's verdict ``FAIL test=<name> cycles=<n> failures=<n>``
     - Every log line that starts with ``%Error``, ``%Fatal``, ``%Warning``, ``ERROR``, ``FAIL``, ``mismatch at``, ``write outside output`` or ``driver:``, except the verdict, the ``$fatal`` that follows it and Verilator's ``Verilog $stop`` line.
   * - Simulation ends without that verdict (watchdog, assertion, crash)
     - The same lines, and ``run ended without the testbench's failing verdict (exit code <n>)``.
   * - Simulation exceeds the runner's time limit, or the case cannot be expanded
     - One line that says so.
   * - Check of the runner after a passing simulation
     - Every problem of the first check that fails, behind the check's name (``schedule:``, ``outcome:``, ``start bound:``), or the one problem of the utilization report or the tile gap.

A listed case is XFAIL only when every one of its failure lines matches one of its symptoms.
A failure line that no symptom matches, such as a time-out, an assertion, a crash or a data or record mismatch other than the listed one, makes it FAIL, and so does an entry without a symptom.
Symptoms name the failing check and its values (register, byte address, context, descriptor, mismatch count) and leave cycle numbers open, so an unrelated change of timing does not turn a listed case into a failure.
The runner's checks after a passing simulation run in the order schedule, outcome, start bound, utilization report and tile gap, and the first that fails ends the case, so a case listed on one of them is not checked by the ones after it.

``test-seq-dual`` applies the same rule to each seed under the name ``test-seq-dual``, with the testbench's ``FAIL: <n> errors`` summary as its verdict (``dv/xfail.py``).

CI
--

``.ci/run`` installs the system and Python packages and then runs the test command with one make job server for every target:

.. code-block:: none

   make -j<N> JOBS=<N> --output-sync=target lint test elab mutants

The job count ``N`` is printed by ``make jobs``.
It is the number of cores, but no more than one job for every 2 GiB of available memory, so a shared workstation with little free memory gets fewer jobs than it has cores.
Every target takes its jobs from the same server:

.. list-table::
   :header-rows: 1

   * - Target
     - Jobs
   * - ``lint``
     - Verilator and slang on the full and the small build, four jobs.
   * - ``test``
     - One job per unit test target. The C++ compile of every Verilator build takes further jobs from the server, because Verilator leaves out its own ``-j`` when make passes a job server. The top-level simulator is built once, and each case is then a job of its own (``top-case-<name>``), with the six 256x256x1024 benchmarks first as the largest GEMMs. ``test-top`` fails unless every case has a PASS, XPASS or XFAIL line. The small configuration's simulator is built once as well, and ``test-top-small`` runs its cases in the same way (``top-small-case-<name>``).
   * - ``elab``
     - ``elab-top`` and ``elab-cell``, two jobs.
   * - ``mutants``
     - ``dv/mutants/run.py`` takes one token for every mutant after the first, and the mutant's own build takes its compile jobs from the server as well.

The C++ of the constructors and other run-once code (``OPT_SLOW``) is compiled with ``-O0``.
The code that runs every cycle (``OPT_FAST``) keeps Verilator's ``-Os``, except in the testbenches whose compile takes far longer than their run, which add ``SIM_UNOPTIMIZED`` and compile it with ``-O0`` as well:

.. list-table::
   :header-rows: 1

   * - Per-cycle code
     - Builds
   * - ``-O0``
     - ``tb_mar_cmd``, ``tb_mar_regs``, ``tb_mar_sched``, and the four testbenches of ``test-array`` (cell, small array, full array, feed and array)
   * - ``-Os``
     - the top-level simulator and every other testbench

The mutant copies build with the same rules.
The top-level simulator is traced only in ``u_array`` and ``u_post``, the scopes that the idle check counts.
Its value-change code (the 43 ``__Trace__<n>.cpp`` files) runs only while a case dumps, so ``dv/top/verilated_trace.mk``, which the make of the simulator reads after its generated makefile, compiles those files like the run-once code, with ``-O0`` and the run-once precompiled header.

Run time
~~~~~~~~

The last CI run before the job server took 4,021 s on an 8-core machine.
With the job server, ``.ci/run`` on a clean clone with an empty HOME took 37.5 minutes in all on the same machine, of which ``make -j8 JOBS=8 lint test elab mutants`` took 2,245 s while a synthesis ran beside it.
Much of it goes to the 32x32 array, for which Verilator emits the cell's logic once per instance (about eight functions for each of the 1,024 cells).
The array testbench alone is 144 MB of C++, and the top level holds the same array.

The processor time of the test command was profiled on a clean clone of commit a6059a7 with ``make -j4 JOBS=4 lint test elab mutants`` on four cores of this shared machine, with every recipe line, including the compiler lines of Verilator's generated makefiles, timed on its own.
The run was stopped by a shortage of memory while the top-level simulator was still compiling, so ``elab-top``, the top-level cases and the mutants were not reached.
The figures of finished targets, in seconds of processor time (a build is verilation and C++ compile together):

.. list-table::
   :header-rows: 1

   * - Target
     - Build
     - Run
   * - top-level simulator, the four per-cycle C++ groups at ``-Os``
     - 1,286
     -
   * - top-level simulator, value-change files of the trace at ``-Os``
     - 19.8 per file (14 of the 43 files finished)
     -
   * - ``test-seq`` (three testbenches)
     - 539
     - not reached
   * - ``test-feed`` (two testbenches)
     - 432
     - 25
   * - ``test-array-full``
     - 408
     - 106
   * - ``test-cmd``
     - 374
     - 13
   * - ``test-array-feed``
     - 170
     - 0.2
   * - ``lint-verilator-full``
     - 149
     -
   * - ``test-sched``
     - 124
     - 5
   * - ``test-regs``
     - 61
     - 0.1
   * - ``test-array-small``
     - 56
     - 0.1
   * - ``test-dma``
     - 38
     - 2
   * - every other finished unit build and run, and the rest of ``lint``
     - 119
     - 23

The top-level cases took 5,622 s in an earlier run, of which about 290 s for each of the three benchmarks.
``perf record`` of a benchmark on the simulator of main puts 53% of its time in the cells' ``act_sequent`` functions, which hold the cells' concurrent assertions and the register updates of their accumulator and drain arrays, and 23% in the cells' ``nba`` functions.
Each of the 1,024 cells has its own copies of these functions, so the per-cycle code of the array alone is several megabytes.

The following changes were measured one at a time, each as processor time against the same work on main:

.. list-table::
   :header-rows: 1

   * - Change
     - Measured on
     - Main
     - Change
   * - per-cycle code of ``tb_mar_cmd`` at ``-O0``
     - ``make test-cmd JOBS=1``
     - 387 s (run 13 s)
     - 215 s (run 114 s)
   * - per-cycle code of ``tb_mar_sched`` at ``-O0``
     - ``make test-sched JOBS=1``
     - 129 s (run 5 s)
     - 89 s (run 41 s)
   * - per-cycle code of ``tb_mar_feed_array`` at ``-O0``
     - ``make test-array-feed JOBS=1``
     - 170 s
     - 81 s
   * - per-cycle code of ``tb_mar_regs`` at ``-O0``
     - ``make test-regs JOBS=1``
     - 61 s
     - 36 s
   * - per-cycle code of the small ``tb_mar_array`` at ``-O0``
     - ``make test-array-small JOBS=1``
     - 56 s
     - 38 s
   * - value-change code of the top-level trace at ``-O0``
     - compile of the generated files
     - 19.8 s per file (14 files)
     - 7.4 s per file (35 files)
   * - value-change code of the top-level trace at ``-O0``
     - ``idle_after_jobs``, time in the value-change functions (``perf``)
     - 6.3 s
     - 14.4 s

The builds with a filled object cache were compared with the profile, whose cache was filled as well.
The mutant copies gain in the same way. A mutation of the command unit changes both grouped C++ files of ``tb_mar_cmd``, so the object cache finds nothing to reuse.
In an earlier run of ``make -j2 JOBS=2 mutants`` the first five command mutants took 99 s on average to build at ``-O0`` and 123 s to run until their failing seed, against the 374 s build and 13 s run of ``test-cmd`` at ``-Os`` in the profile.
The whole run took 3,898 s of processor time and 61 minutes on a load average of 15 to 18, with the object cache already holding the Verilator runtime and the command and register testbenches. Of the 34 mutants 27 were killed, six were proved equivalent and M21 survived as waived.
Two changes were measured and not adopted.
``tb_mar_dma`` at ``-O0`` compiled no faster and its two seeds took 15.2 s against 1.8 s.
With the top-level simulator's per-cycle code at ``-O2`` the largest of its four groups took 973 s to compile, against at most 530 s for a group at ``-Os``, and four cases (``gemm_sparse_k1024``, ``preempt_doorbell_k1024``, ``shape_full_int8``, ``gemm_100x70x45``) took 95.0 s against 96.7 s, within the noise of the shared machine.
``-O1`` compiled the command unit's C++ as slowly as ``-Os`` (about 26 s for each of its eight largest files, against 9 s at ``-O0``).

The C++ of the array testbench shows three reasons why the cell's functions are not shared between instances:

- the cell's inputs are replaced by the array's own signals (``a_in[row][column]``), so each body names its own operands,
- the locals of the adder's ``unpack`` function are numbered per call site, so the bodies differ in these names,
- the concurrent assertions keep their sampled values under names that hold the instance path, and they sit in the same function as the cell's registers.

Turning off the DFG optimizer or keeping the cell's inputs as they are does not change this:

.. list-table::
   :header-rows: 1

   * - Verilator options for ``tb_mar_array``
     - Lines of C++
     - Verilation (s of processor time)
   * - default
     - 1,845,031
     - 163
   * - ``-fno-dfg``
     - 1,867,445
     - 112
   * - ``-fno-dfg``, with ``public_flat_rd`` on the cell's inputs
     - 1,732,120
     - 116

Verilator 5.052 refuses ``no_inline`` for functions, so the numbering of the ``unpack`` locals cannot be avoided from a configuration file.

Every other Verilator build compiles through ``dv/objcache.py``, which is Verilator's ``OBJCACHE`` launcher.
It keys an object on the preprocessed source, the compiler and its code generation options, and copies the stored object on a hit.
The top-level simulator and the full-size array testbench do not use it, because they are built once and share nothing.
The 32x32 builds were also made with ``mar_cell`` as a hierarchical block (``--hierarchical`` with ``hier_block -module "mar_cell"`` in a configuration file, in place of ``-fno-gate -fno-dfg``).
Verilator 5.052 then verilates and compiles the cell once as a library and places a DPI wrapper at each of the 1,024 instances.
The top-level C++ shrank from 230.7 MB in 172 files to 142 MB in 150 files, but the cases ran two to three times slower, so both 32x32 builds stay flat.
The wrapper treats every cell output as combinational, so the port arrays of ``mar_array`` become combinational loops (UNOPTFLAT), and every evaluation compares each output of every cell with its previous value.
The cell's assertions still run inside the library, as a two-instance example that stopped on its assertion showed.
Its internal signals are missing from the trace, however, so the idle-window dump of ``idle_after_jobs`` held 7,168 signals against 196,209 in the flat build, and the idle check would no longer have seen the cells' registers.

The builds were measured with ``/usr/bin/time -v`` on this machine while it was shared with other builds (load average 13 to 25).
Case times are processor time in user mode of the case run as in ``top-case-<name>``, one case at a time.

.. list-table::
   :header-rows: 1

   * - Measured on
     - Flat cell
     - Hierarchical cell
   * - ``make top-sim JOBS=2``, wall time
     - 14 min 56 s
     - 17 min 19 s
   * - ``make top-sim JOBS=2``, processor time
     - 1,102 s
     - 748 s
   * - ``make top-sim JOBS=2``, largest process
     - 2.34 GB
     - 1.70 GB
   * - ``make test-array-full JOBS=2``, wall time
     - 7 min 5 s
     - 13 min 57 s
   * - ``make test-array-full JOBS=2``, processor time
     - 219 s
     - 468 s
   * - ``make test-array-full``, simulation speed
     - 129 cycles per second
     - 27 cycles per second
   * - ``top-case-gemm_sparse_k1024``
     - 11.5 s
     - 33.9 s
   * - ``top-case-preempt_doorbell_k1024``
     - 24.6 s
     - 54.1 s
   * - ``top-case-shape_full_int8``
     - 6.8 s
     - 14.2 s
   * - ``top-case-gemm_100x70x45``
     - 3.7 s
     - 7.6 s
   * - ``top-case-idle_after_jobs``
     - 68.7 s
     - 35.3 s (smaller dump)
   * - ``top-case-bench_256x256x1024``, ``bench_fp8_256x256x1024``, ``bench_int4_256x256x1024``
     - 126.2 s, 115.6 s, 54.9 s
     - not run

Every case in the table passed on each simulator it was run on.

No other waste of the same size was found in the test command.
``test-top`` and ``test-rand`` share the one top-level simulator, the four builds of ``test-seq`` differ in ``INST`` or ``SMALL``, and the two builds each of ``test-feed``, ``test-ram``, ``test-spad`` and ``test-post`` differ in size or in their RAM models.
Only ``test-array-full`` and the top-level simulator hold the 32x32 array, and the other array tests use the small configuration.
The case jobs start with the three benchmarks, of which the first two were the longest cases measured (126 s and 116 s).
The cases with an idle window took 35 to 190 s of processor time under this load, because of their trace, and start in name order with the rest. Of the cases that start last, only ``shape_full_int8`` was timed (6.8 s), and the other late cases and the four random seeds, which start after every directed case, were not, so the order was left as it is.
Of the 38 mutants, 7 are proved by ``eqy`` and 31 rebuild and run their unit test, and their times were not measured one by one.

The test command was run on two cores on a clean clone of commit df3718a, whose sources and targets are those of this release, with ``taskset -c 0,1 make -j2 JOBS=2 --output-sync=target lint test elab mutants`` under ``/usr/bin/time -v``.
The machine was shared with other builds and simulations at a load average of 13 to 31 on its eight cores, so the two cores were not free for the run, and it was stopped unfinished after 93 minutes, having used 3,563 s of processor time.
Its targets ended at these times after the start (with ``--output-sync=target`` a target's output appears when it ends):

.. list-table::
   :header-rows: 1

   * - Target
     - Ended after (min)
   * - ``lint``
     - 18.5
   * - ``test-array-cell``, ``test-array-small``
     - 20.3, 22.2
   * - ``test-array-full``, ``test-array-feed``
     - 52.9, 54.6
   * - top-level simulator
     - 56.4
   * - ``test-dma``, ``test-cmd``, ``test-fp32``, ``test-pwr``, ``test-ram``, ``test-regs``
     - 57.8, 60.4, 60.7, 62.8, 63.1, 63.8
   * - ``test-feed``, ``test-sched``, ``test-spad``, ``test-model``, ``elab-cell``
     - 64.9, 65.9, 71.6, 71.7, 71.7
   * - ``elab-top``
     - 80.6
   * - ``mutants``
     - 13 of 38 ended (12 killed, 1 proved equivalent)
   * - top-level cases
     - 1 of 231 ended (``bench_256x256x1024``, 246 s, started after 80.6 min)
   * - ``test-post``, ``test-seq``, ``test-seq-dual``
     - not ended

The simulator was ready after 56.4 minutes, but the first case started only after 80.6 minutes, while unit tests, ``elab-top`` and the mutants held the two job slots. On this load the two-core time is still not known.

The figures below were taken on this 8-core machine while it was shared with other builds and layouts, so they show the order of each time and not a clean comparison.
Before the job server every target ran alone with ``JOBS=3``.
With it the listed targets ran together under ``make -j3 JOBS=3``, where each target shares three jobs with the others and the load was higher.

.. list-table::
   :header-rows: 1

   * - Target
     - Alone (s)
     - Under ``make -j3`` (s)
   * - ``lint``
     - 251 (``make lint``)
     - 712 (``lint-verilator-full``, with ``lint-verilator-small`` 134, ``lint-slang-full`` 18 and ``lint-slang-small`` 4 beside it)
   * - ``test-array-cell``
     - 41
     - 206
   * - ``test-array-small``
     - 100
     - 234
   * - ``test-array-full``
     - 959
     - 3,015
   * - ``test-array-feed``
     - 637
     - 820
   * - ``test-cmd``, ``test-dma``, ``test-feed``, ``test-fp32``, ``test-post``, ``test-pwr``, ``test-ram``, ``test-regs``, ``test-sched``, ``test-seq`` (build and run), ``test-spad``, ``test-model``
     - not measured
     - 463, 823, 2,418, 191, 262, 141, 296, 441, 833, 894, 447, 19
   * - ``elab-cell``
     - none
     - 1 (alone)
   * - ``mutants``
     - not measured
     - 1,721, with 24 killed, 5 proved equivalent and M21 waived
   * - lint, unit tests, ``elab-cell`` and ``mutants`` together
     - not measured
     - 6,164
   * - ``elab-top``, ``top-sim``, ``test-top``, the whole command
     - not measured
     - not measured

Neither run covered the whole command.
The runs without the job server were stopped after the array tests, and the run with it covered every target but ``elab-top`` and ``test-top``.
A separate ``make -j3 test-top`` was stopped after 71 minutes, while the top-level simulator was still compiling.
``elab-top`` was started twice on its own and stopped both times when the machine ran short of memory, once at 5.5 GB of its own and once at 2.1 GB, so it has not been run to the end on the shipped configuration.
The same script on ``mar_top_small``, with 16 cells, passes in 381 s and 1.1 GB.
The top-level build spent about 25 minutes in Verilator before its C++ compile started.

Elaboration
~~~~~~~~~~~

Yosys reads the design with ``read_slang``, which flattens every module below the top.
The 1,024 array cells would be most of the flattened design, so the cell is a black box in the top-level check and is checked once on its own.
Every instance has the same parameters, and the cell's contents do not depend on them.

.. list-table::
   :header-rows: 1

   * - Target
     - Design
     - Fails on
   * - ``elab-top``
     - ``mar_top`` in the shipped configuration, flattened, with ``mar_cell`` as a black box
     - A combinational loop within or across modules, a net with two drivers (cell outputs included), a used net without a driver, any latch other than the clock gate enables, and a path without a flop from any cell's ``drain_out`` to any cell's ``drain_slot``.
   * - ``elab-cell``
     - ``mar_cell`` with its adder and FP8 multiplier, flattened
     - A combinational loop, a net with two drivers, a used net without a driver, any latch, and a path without a flop from an input to an output other than ``drain_slot`` to ``drain_out``.

A black box has no paths of its own in ``check``.
The cell has exactly one path without a flop, the slot select of its drain register, so a loop through cells must run from some ``drain_out`` to some ``drain_slot`` outside them, which ``elab-top`` rules out.
That search follows whole wires rather than bits, so it can report a loop that is not there but never misses one.

``read_slang`` ties an undriven variable to X, so ``check`` reports only undriven nets.
Undriven variables and bits are found by Verilator's UNDRIVEN warning in ``make lint``, which has no waiver.

Layout
~~~~~~

``make pnr`` runs the stock OpenROAD flow on single units, outside the per-landing CI, one unit at a time.
Every unit runs from ``syn/pnr/config.mk``, which reads the unit's own ``syn/<unit>/config.mk`` and adds the slow and fast corners (``CORNERS = WC BC``), with ``syn/constraint.sdc`` for every unit.
``make pnr-<unit>`` stops with an error when:

- the synthesized unit has more than 40,000 cells,
- a stage of the flow fails, which includes any unrouted net,
- the router leaves a DRC violation,
- the setup or hold slack is negative at either corner, from the extracted parasitics of the routed design,
- a result or report that these checks read is missing.

The units are ``mar_cell``, ``mar_seq``, ``mar_sched``, ``mar_cmd`` and ``mar_pwr``, all at full size (``PNR_UNITS``).
The other blocks have no layout configuration yet.

Netlist simulation
~~~~~~~~~~~~~~~~~~

``make gate`` runs the gate testbench on the synthesized netlist of ``mar_top_small`` (small configuration, 4x4 array, four contexts) and on its RTL, outside the per-landing CI.
``gate-synth`` synthesizes ``mar_cell`` once with ``syn/cell/config.mk`` and the rest of ``mar_top_small`` with ``syn/top/config_small.mk``, in which the cell is a black box and the RAM wrappers map to the fakeram and fakeregfile macros (``MAR_FAKERAM``).
Because this netlist is only simulated, abc maps it with its area script. A first synthesis with the delay script was stopped when the machine ran out of memory after 62 minutes, while abc was still mapping the first transposer.
``gate-case`` expands the case (``GATE_CASE``, ``gemm_31x31x31`` by default) with the reference model and runs the top-level driver ``dv/top/mar_tb_driver.c`` ahead of the simulation, which writes its register operations and descriptor words into ``ops.txt``.
A case that needs triggers, a reset, the Q-channel or an idle window is refused.

The testbench ``dv/gate/tb_mar_gate.sv`` replays ``ops.txt`` over AXI4-Lite and serves the AXI4 master from an in-order memory with a 12-cycle latency and seeded stalls on every channel.
Each power request is acknowledged three cycles after it.
Memory is compared with ``expect.hex`` under its masks, and a write outside the output fails.
The same testbench runs under Icarus on the netlist with the ASAP7 RVT cell models and the macro models in ``dv/ram`` (``gate-sim``, one case per run), and under Verilator on the RTL of ``mar_top_small`` (``gate-rtl``, the ten cases of ``GATE_RTL_CASES``), so a fault of the netlist can be told from one of the small configuration.
The Icarus image is built once for each netlist and is reused by every case.

Icarus starts every flop, latch and macro word unknown, so ``gate-sim`` is also the reset check.
The inputs are idle with ``qreq_n`` high and ``rst_n`` low for eight clocks.
From the eighth edge in reset to the end of the case, the AXI4 and AXI4-Lite valids and readies, ``irq``, ``irq_err``, the Q-channel outputs, ``pwr_req`` and ``trace`` must be known in every cycle.
Each AXI4 and AXI4-Lite payload must be known while its valid is high, and write data only in its strobed bytes.
A run prints ``reset ... outputs known`` when no check has failed 16 cycles after the release of reset, and it passes when that line is printed, no check fails to the end of the case and memory matches.

``make gate`` is not part of CI, because the synthesis of ``mar_top_small`` alone takes about 30 minutes on two cores.

The figures below were measured with ``JOBS=2`` on this machine while it was shared with other builds, at a load average of 10 to 15.
``gate-synth`` took 84 s and 0.2 GB for ``mar_cell`` and 1,654 s and 2.3 GB for ``mar_top_small``, which has 459,780 cell instances with each of the 16 array cells counted as one. The cell netlist has 5,542 cells.
The Icarus build took 91 s and 5.9 GB, and a netlist run holds 2.2 GB.
The netlist runs overlapped for part of their time.

.. list-table::
   :header-rows: 1

   * - Case
     - RTL (``gate-rtl``)
     - Netlist (``gate-sim``)
     - Netlist run time
   * - ``gemm_31x31x31``
     - pass, 4,116 cycles
     - pass, 4,116 cycles, 100 lines match
     - 2,318 s
   * - ``small_vectors_int8``
     - pass, 8,356 cycles
     - pass, 8,356 cycles, 247 lines match
     - 3,770 s
   * - ``post_int32_bias_scale``
     - pass, 9,116 cycles
     - stopped, no check failed before
     - 494 s
   * - ``small_vectors_kchunk``
     - pass, 67,756 cycles
     - not run
     -
   * - ``small_vectors_fp8``
     - pass, 23,656 cycles
     - not run
     -
   * - ``post_int8_all``
     - pass, 27,176 cycles
     - not run
     -
   * - ``post_int8_scale``
     - pass, 51,196 cycles
     - not run
     -
   * - ``shape_quarter_int8``
     - pass, 153,116 cycles
     - not run
     -
   * - ``gemm_100x70x45``
     - pass, 24,196 cycles
     - not run
     -
   * - ``int4_odd_k``
     - pass, 18,816 cycles
     - not run
     -

The netlist runs at 0.45 to 0.56 s per cycle in Icarus on this machine, so the longer cases were not run on it. The run of ``post_int32_bias_scale`` was stopped after 494 s, past its reset check, because it could not finish before this release was closed.
The full-size netlist has not been simulated.

Sequencer pool unit test
------------------------

``make test-seq-dual`` runs ``dv/seq_dual/tb_mar_seq_dual.sv`` against ``mar_seq_dual`` in the shipped configuration, with assertions on and random initial state, at seeds 17, 1 and 2.
The DMA, feed, flush, array drain, post and power models are those of the sequencer's own test, shared by every job, and a scheduler model drives the pool's job, standby, preemption and abort inputs.
Both testbenches import the job and tile records and the stateless helpers for job geometry and DMA ranges from ``dv/seq/tb_mar_seq_pkg.sv``.
The models themselves are adapted copies that keep state per run and per instance, so they are not shared.
Four contexts (3, 9, 17 and 30) each run 20 GEMMs in a window of 2,048 lines of their own, with random shape, mode, output format, chunking, transposes, bias and scale.
The scheduler offers the head GEMM of a context as a standby job, marked as a would-be preemptor in 60% of the offers made while a job runs, and once the front job has stopped it dispatches the held standby, or a plain next job when ``free`` is high.
It preempts the front job at a random tile, after a random delay or once the standby's loads have landed, and it drops held standby jobs by naming another standby context and by an ABORT of their context, and lowers ``standby_valid`` for a while, which must keep them.
A change of standby made while no instance is front drops nothing, so the testbench keeps such a standby as held until one of the pool's drop conditions holds, and takes a later offer of its context as discarded, with the held standby continuing.
At a quarter of the dispatches made while no job runs it disables the context of the held standby instead, and then dispatches and offers nothing until the pool is idle.
Aborts hold ``abort_pend`` and ``abort_budget`` of the context until its done, and a third of them land in the setup or pass-over of the next dispatched job.
One GEMM in twelve has a failed DMA command, and DMA latency with out-of-order completion and backpressure on the DMA, tile and post channels are random.
The DMA port also stalls for 20 to 120 cycles now and then, and half of the standby drops and of the aborts outside setup wait up to 100 and 300 cycles for a held standby or a dispatched job to hold a DMA command.
A quarter of the held standby jobs are dropped as soon as one of their loads is accepted with its first burst more than three cycles away, and a quarter of the aborts outside setup wait up to 300 cycles for a dispatched job with such a command and abort it by software, so that cancels also meet accepted commands.

Every done must belong to a dispatched job and carry the expected status and ``suspended`` flag.
The resume record must be written in the cycle of the preempted job's ``stop_valid``, name the first tile not started and count the tiles started over all runs of the job.
``start_valid`` must report the first tile start of every dispatched job once, with its context.
Every tile must be sent exactly once over all runs, and the result of every completed GEMM must be exact with each output byte written once, while an aborted or failed GEMM may only have written correct bytes.
Tiles must come from the job that holds the tile channel, in dispatch order, with an instance field of 0 to 2 and consecutive tags per instance, and a flush may drop only that job's tiles.
Post commands must arrive in tile-start order.
Every strip line that a tile reads, and every vector line that loads the lanes, must have been filled by a load of the same run, so the strips of a dropped standby are never used and a resumed job reloads its operands.
No load may overwrite lines that a tile in the feed reads, and a GEMM may load only when no store of the previous GEMM of its context is in flight.
``urgent`` must be set exactly on the loads of a held standby that would preempt.
A standby's loads must lie in the region of its first tile, and a standby that is dispatched must keep its instance and not load those strips again.
Once its loads have landed and its quadrants are on, its first ``tile_valid`` must come within 2 cycles of the handshake.
``stop_valid`` must come in the cycle after the last tile's start at the latest, or after the flush of a stopped job.
``free`` must be low while a job holds the tile channel and high when an instance is idle, and ``idle`` must be low while a job, a standby job or a load is outstanding.
``ctx_busy`` must show the context of every run with a load outstanding, a dropped standby included.
With a standby's context disabled, the pool must be idle within 1,000 cycles of the last dispatched job's done.
The DMA model takes a command presented while its instance's ``dma_cancel`` is high in that cycle and discards it, and it fails such a command of a job that is neither dropped nor aborted by software.
It hands the first burst of every accepted command to the bus 0 to 60 cycles after acceptance, and a command whose instance raises ``dma_cancel`` before then completes with the error bit and moves no data.
No command of a standby may be taken, and no burst of one issued, while the pool is dropping it, and none of a job aborted by software from the second cycle after its abort request.
A run fails unless some command is discarded and some accepted command is cancelled.
A dropped standby may still have the one load presented in the cycle of its drop taken, and that load must lie in the region of its first tile.
The testbench cannot see whether a dropped standby still holds a command, so it counts as busy until a command of it is taken or discarded after the drop, another run of its context is taken or the pool is idle, and the checks on ``free`` and on a refused job are skipped for it meanwhile.
A tile may not be presented later than the cycle after a stop request.

.. list-table::
   :header-rows: 1

   * - Run (three-instance pool)
     - Seed 17
     - Seed 1
     - Seed 2
   * - GEMMs (exact, aborted, DMA_ERROR, retired by an ABORT while held as a standby job)
     - 54, 11, 6, 9
     - 48, 9, 7, 16
     - 49, 8, 6, 17
   * - Suspensions, each with its resume record checked
     - 42
     - 42
     - 35
   * - Tiles, and tiles dropped by flushes
     - 1,054 and 48
     - 893 and 29
     - 875 and 40
   * - Standby jobs taken, kept at dispatch and dropped
     - 87, 53 and 34
     - 96, 48 and 48
     - 86, 47 and 39
   * - Standby jobs dropped for a disabled context
     - 20
     - 22
     - 17
   * - Urgent loads, and plain jobs dispatched while a would-be preemptor was held
     - 181 and 6
     - 182 and 6
     - 160 and 2
   * - Commands of dropped or aborted jobs discarded at the port, and cancelled after acceptance
     - 3 and 7
     - 2 and 16
     - 1 and 13
   * - Loaded standby, handshake to first ``tile_valid``, worst over the timed dispatches
     - 2 cycles over 30
     - 2 cycles over 24
     - 2 cycles over 19
   * - Failing checks
     - none
     - none
     - none

Seeds 3 to 10 were run by hand on the same RTL and testbench. All pass except seed 9, which fails only the check that some command is discarded at the port, because none of its cancels meets a command waiting there.


Not covered
-----------

The power comparison is measured outside this testbench.
The point at which an abort takes effect is named by each case, not derived, and a budget abort is derived only for the first GEMM of a job.
Every case of the suite ran in this release's clean-clone ``.ci/run``. Every case passes except those of ``dv/xfail.txt``, which fail as listed there, and ``pool_s4_budget_from_first_tile`` and ``review_d7_d8_reads_same_cycle``, listed until then, passed and were taken off the list.
Over that run the start check saw 991 changes of job between contexts, 86 to 9,933 cycles from the running tile's end and 1 to 34 cycles from the last of the job's conditions, and 276 starts within one context, 1 to 35 cycles from the last of the job's own conditions.
The previous release gave 116 and 438 cycles from a fault of the start check, which named the descriptor at the dispatch. After a GEMM was retired as DMA_ERROR (``dma_read_error``) or aborted after its dispatch (``abort_during_record``), the next GEMM's first tile was measured against the conditions of the retired one. The check now names the descriptor at the first tile, the discipline model no longer takes such a dispatch for a resumption of the aborted GEMM, and with both changes those two cases pass on main's simulator, 22 and 33 cycles from the last of the conditions.
The start check does not apply the specification's relaxed bound for a preemption that follows another before the first preempted job has finished, because the trace shows no write response of a suspended job's stores. A ``standby`` start in such a chain is held to 64 cycles from the running tile's end, which is stricter than the specification, and a failure there must be read against that rule.
The W handshake of ``abort_at_dispatch`` can be placed at ``trace.dispatch_valid`` or later, but not before it, so an ABORT in a dispatch handshake that precedes ``trace.dispatch_valid`` is not reached.
The trace does not show when a stopped GEMM's last transfers complete, so no case places an ABORT at the end of a suspended GEMM's drain. ``budget_abort_draining_kept`` places it within the write latency of the last tile's end, and ``budget_abort_suspended_kept`` after the 720-cycle bound.
The count that a job saves at a suspension ends at the preemptor's first tile start, which the specification does not bound, so ``review_e6_overrun_at_resume`` places its budget 1,440 cycles or more inside the resumed tile and the overrun at the exact cycle of a resumption is not reached.
A quadrant that is idle while work is pending is reset and powered down after 4,096 cycles, so no 10,000-cycle window can lie wholly in the powered idle state, and the idle cases check that state for 2,500 cycles and the state after the power-down for 10,000.
The release decision bound is checked against the latest cycle at which the release can have come due, which the time base estimate places within about 10 cycles.
The acknowledge timeout of the power switches (Switch failure in the interface specification) is tested on ``mar_pwr`` by ``test-pwr``, on the registers by ``test-regs`` and proved by ``formal-pwr``, as the power control microarchitecture describes.
The register slave takes one transaction at a time, so the W handshakes of a key write and of the doorbell after it are at least 2 cycles apart, and the ``cfg_doorbell_*`` cases cover distances of 2 to 5 cycles. A write in the same cycle as the doorbell or one cycle before it cannot be made at the ports.
The stuck switch cases leave quadrant 3 failed to the end. A second failure after PWR_FAILED is cleared, a PWR_TIMEOUT write during a wait, a failure of another quadrant, the cycle at which ``irq_err`` rises and an ABORT write that meets a power abort are not covered at the top level.

Planned cases
-------------

This case comes from the design review and has not been written yet.

.. list-table::
   :header-rows: 1

   * - Review row
     - Case
   * - C4
     - A periodic context whose input is rewritten just before release time. The test writes the input before release minus the lead time and checks the result, and a second run writes it after that point and documents that the result is not defined.
