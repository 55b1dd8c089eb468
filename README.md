# Marinette-MXU

Marinette-MXU is a low-precision matrix engine in SystemVerilog.
It is built around a 32x32 output-stationary array, with a 32-context deadline-aware scheduler, a 512 KiB banked scratchpad, a 256-bit AXI4 DMA master and quadrant power gating.
Software writes descriptors into a ring per context and rings a doorbell over AXI4-Lite.
The engine fetches, schedules and runs them, and writes a completion record for each one.

```
 AXI4-Lite --> mar_regs <----> mar_sched <----> mar_cmd <-----------+
               context table   ready queues     rings, decode,      |
               doorbells, irq                   records             |
                                    |                               |
                                    v                               |
                                 mar_seq -- load/store cmds --> mar_dma <--> AXI4 256-bit
                                tile loops        |                 |
                                    | tile cmds   |                 | fill/store lines
                                    v             v                 v
               mar_pwr --------> mar_feed <---- mar_spad <------> mar_post
               Q-channel,           |                               ^
               quadrant switches    v                               |
                                 mar_array (Q0 Q1 / Q2 Q3) -- drain rows
```

## Features

- 32x32 output-stationary array in four 16x16 quadrants: 1,024 INT8 x INT8, INT8 x INT4 or FP8 MACs per cycle, or 2,048 in INT4 x INT4, with INT32 or IEEE binary32 accumulation.
- FP8 with A and B each E4M3 or E5M2, subnormal inputs, NaN and infinity. The cell holds the exact product and a two-stage binary32 adder that alternates between two accumulators on even and odd k, then folds them into one of two drain registers, so tiles of any format follow each other.
- Zero operands travel as flags. A cell holds its multiplier inputs, product and accumulators while the product is zero, and row-group and quadrant clock gates stop idle parts of the array.
- GEMM with M, N and K from 1 to 65,535, either layout per operand, INT4 packed two per byte with odd K, arbitrary byte addresses and row strides, ragged edges, full, half and quarter array shapes, and K chunks with partial sums kept in the scratchpad.
- Post-processing with bias, per-channel scale (16-bit multiplier and rounding shift, or binary32), ReLU, clamp and output to INT8, INT32, FP32, E4M3 or E5M2 with saturation.
- Tile sequencer with B-panel reuse across M blocks, a double-buffered A panel, double-buffered output blocks and strip loads issued as soon as their buffers free. A B panel stored K x N is interleaved in the scratchpad and read up to 16 strips at a time, in packed rows of up to 1 KiB.
- A pool of three sequencer instances with front, finishing and standby roles. The next job is dispatched when the running job's last tile starts or its flush is done, while that job still drains, post-processes and stores. The scheduler's standby job (a would-be preemptor due within LEAD_TIME, or else the best ready job) is decoded, its first tile's strips are loaded and its quadrants are powered ahead of its dispatch.
- 512 KiB scratchpad of 16 banks with an XOR bank hash, A and B in separate bank halves, feed priority and a bounded wait for every other requestor.
- 256-bit AXI4 master with 16 reads and 8 writes outstanding, 2D unaligned loads and stores, 4 KiB-safe bursts and error recovery per command. The sequencer instance of a failing command is told at the first error response, so a job that fails before its first tile gives up the array at once. Loads of a would-be preemptor are served ahead of the running job's queued loads and wait only for the read burst in progress.
- 32 contexts with descriptor rings, two prefetched descriptors per context, descriptor checks, NOP, FENCE, semaphores, in-order completion records, SKIPPED propagation after a failure, a defined end for failed descriptor fetches and record writes, and interrupts.
- Scheduler with fixed-priority and rate-monotonic sorted shift arrays and an EDF choice that registers every context's deadline and compares each pair of them in the next cycle, all kept together, so the discipline can be switched while running. A context whose PRIORITY or PERIOD is being written is decided from its new key while its entry moves. Periodic release from a sorted release queue, with the release restarted for a job that becomes pending a period or more late, a 48-bit wrap-safe time base with prescaler, deadline-miss flags, and budget overrun detection counted from a job's first tile.
- Preemption at output-tile boundaries: a strictly better ready context stops the running GEMM, tiles that the feed holds but has not started are dropped, the resume point is saved in the context table, and the job later continues from it with exact results, also within K chunks.
- Budget overrun with OVERRUN_ABORT, and a software abort of any context (running, suspended, waiting on a semaphore or pending), which cancels its queued DMA work, writes the SW_ABORT record once its started loads have landed and retires the rest of its job as SKIPPED. An ABORT that meets a dispatch or a record write of its context follows one stated rule, and a descriptor taken by a dispatch is never issued a second time.
- Quadrant power-switch sequencing per job shape. A quadrant that no running GEMM uses is clock-gated at once and switched off when no work is pending, or after 4,096 idle cycles. An AMBA Q-channel accepts only when the engine is quiescent. A switch that does not acknowledge within PWR_TIMEOUT marks its quadrant failed, reports it in ERR_STATUS and PWR_FAILED, retires every job that needs the quadrant as SW_ABORT and denies a pending Q-channel request.
- AXI4-Lite register block with identification, per-context status, error capture, interrupt views and performance counters, and a C header, `sw/mar_regs.h`.

The preemption start bound is met from the last of a job's conditions in every start of `make test`, and a start whose release is covered by LEAD_TIME is held to the bound from the running tile's end. A first tile of a single k-step can still wait for a drain register past the bound, as in one random seed outside the CI list. `doc/known_issues.rst` lists every open item.

## Measured results

Figures come from the make target named in each row, run on the shipped configuration unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Array utilization, 256x256x1024 INT8, A stored M x K and B stored N x K (TRANS_B set), 200-cycle read and write latency, doorbell to record response | at least 0.90 | 0.929 (70,558 cycles against 65,536 ideal) | `make test-top` (case `bench_256x256x1024`) |
| Array utilization, same GEMM and memory, the other three operand layouts | at least 0.90 | missed: A M x K with B K x N (TRANS_A and TRANS_B clear) 0.854 (76,718 cycles), A K x M with B K x N 0.473 (138,575 cycles), A K x M with B N x K 0.472 (138,801 cycles), the best figures after two attempts, listed in `doc/known_issues.rst` | `make test-top` (cases `bench_256x256x1024_a_mk_b_kn`, `bench_256x256x1024_a_km_b_kn`, `bench_256x256x1024_a_km_b_nk`) |
| Array utilization, 256x256x1024 INT4 x INT4 and FP8, same memory | none set | INT4 x INT4 0.919 (35,637 cycles against 32,768), FP8 0.934 (70,140 cycles against 65,536) | `make test-top` (cases `bench_int4_256x256x1024`, `bench_fp8_256x256x1024`) |
| Doorbell or release to scheduling decision | at most 4 cycles | at most 4 cycles in every case with a doorbell, including a PRIORITY, PERIOD or DISCIPLINE write whose W handshake is 2 to 5 cycles before the doorbell's at 32 active contexts, 32 contexts rung together or released on one tick under each discipline, END_OF_JOB issues of two periodic contexts with a doorbell of a third in one cycle, and random EDF bursts at 32 contexts | `make test-top` |
| Start of a preempting job's first tile after the running tile's end | at most 64 cycles from the tile end, or from the last of the job's conditions when they come later | over 1,874 changes of job between contexts, 1 to 44 cycles from the last of the tile end, the decision, its descriptor and first-tile operands and its quadrants (1 to 13,817 from the tile end). Of 105 preemptions, 32 start within 64 cycles of the tile end (37 to 9,185 in all). The 6 starts whose release the lead time covers take 42 cycles from the tile end. The random seed `wide_68`, outside the CI list, misses with 128 cycles, listed in `doc/known_issues.rst` | `make test-top` (its `start_bound` line) |
| Dynamic power with 50% zero INT8 activations against dense random data | at least 25% lower | 38.1% lower on an 8x8 array of the current cell (gate-level simulation, TT corner, before placement), a reduced-size result. The 32x32 array was not measured, because linking its netlist in OpenSTA alone took 8.4 GB and 14 minutes and its Verilator build for `make power-full` had not finished after 45 minutes on this machine. A second attempt, which measured the cells one at a time, did not finish either and was not kept (see `doc/known_issues.rst`) | `make power` |
| Toggles in the array and post-processing while idle | none | no change in any of 175,881 traced signals over 10,000 idle cycles after jobs with every quadrant off, over 2,500 cycles with every quadrant powered and gated while a periodic job waits, and over 10,000 cycles while a context is blocked (the check sees 4.5 million changes in a window over a running tile) | `make test-top` (cases `idle_after_jobs`, `idle_between_periodic_jobs`, `idle_blocked_wait`) |
| Mutants | 30 drawn, each killed or proved equivalent, at most two waived | 38 rows: 30 killed, 7 proved equivalent with eqy, 1 waived (M21, proof unfinished). Rows M37 to M40 were added for races that no test reached, and M41 to M44 were drawn in the sequencer pool (three killed by `test-seq-dual`, M42 proved equivalent) | `make mutants` |
| DMA load streaming rate, 32 KiB at 200-cycle latency | 32 B per cycle peak | missed: 30.8 B per cycle from first to last line, because a plain load holds at most 14 of the 16 reads and leaves two for urgent loads (32.0 B per cycle before) | `make test-dma` |
| Worst setup slack at 1.876 ns, slow corner, after synthesis and before placement | 0 ps or more | whole engine, linked: +16.35 ps at 7,538,484 cells and 78 macros, on the RTL of this release, inside `mar_sched`. Units alone on this release's RTL: `mar_sched` +16.35 ps (256,847), `mar_cmd` +119.48 ps (91,227 and 8 macros), `mar_seq_dual` +196.41 ps (112,572). Units alone on earlier commits, not run again alone on this release (the feed, DMA and other changes since are timed in the linked run): `mar_feed` +528.60 ps (431,699), `mar_spad` +58.90 ps (123,998 and 64 macros), `mar_regs` +564.47 ps (77,992), `mar_array` without its cells +486.03 ps (31,613), `mar_cell` +626.64 ps inside the cell (5,545), all on commit bea01dd, `mar_dma` +434.01 ps (91,227) on 1c76813 and `mar_post` +53.80 ps (641,942 and 6 macros) on 0d9b3c3 | `make synth`, `make synth-<unit> JOBS=2` |

The proofs below were run on the scheduler, command and power units, on the versions the table names. Line and branch coverage (`make coverage COVERAGE_TOP=0`) was run only on the units this release does not change, without the top-level cases, and is listed in `doc/coverage.rst`.

| Proof | Properties | Result |
|---|---|---|
| `formal-sched-bmc` | the dispatched context is the best ready one, no false preemption request, no entry duplicated or lost, no periodic context released before its release time | bounded, depth 10 (fixed priority, rate monotonic) and 7 (EDF), pass |
| `formal-sched-prove` | the same, unbounded, with lemmas and invariants on context numbers, sorted order, release keys, the running context, the standby and the EDF winner | undecided at its 480 s limit with 61 of 82 property outputs proved |
| `formal-sched-induct` | the same, k-induction at depth 6 | stopped before it finished on the rebuilt scheduler, no result |
| `formal-cmd` | every descriptor retired exactly once and in ring order | unbounded (abc pdr), pass |
| `formal-cmd` | the consumer index never passes the producer index, records name submitted descriptors, with two jobs in the sequencer model | bounded, depth 24, pass. Both parts of `make formal-cmd` pass on this release's `mar_cmd`, with the overrun inputs free |
| `formal-pwr` | no quadrant gated while busy, no Q-channel accept with work pending | unbounded, pass |

`make synth` synthesizes the whole engine unit by unit. Every unit is synthesized on its own with the settings of its `synth-<unit>` target, the top level is synthesized with the units as black boxes, and one OpenSTA run links all the netlists. `mar_cell` is synthesized once and timed in the array from a Liberty model of its netlist that `syn/cell_model.tcl` writes with OpenSTA, and the 32 integer and 32 FP32 lanes of `mar_post` are synthesized once each and appended to its netlist. The run reports the cells of each unit, with the array counted as 1,024 times the cell, the worst slack in each unit, the worst path into and out of each unit and the worst path into and out of the array cells. The linked run needs about 6 GB and 15 minutes. The table comes from one run of `make synth` on the RTL of this release, with every unit netlist synthesized from it, and it passes with no negative setup slack.

| Path group (endpoints in) | Cells | Worst setup slack | Worst path |
|---|---|---|---|
| `u_sched` | 256,847 | +16.35 ps | inside the scheduler, the time base into the EDF head key of `u_decide` |
| `u_post` | 641,942 and 6 macros | +53.80 ps | intake `ctrl_q` through the scale set select into a lane's FP32 multiplier |
| `u_cmd` | 91,227 and 8 macros | +119.48 ps | inside the decoder, from `chk_gemm_q` into `res_head` |
| `u_feed` | 433,582 | +286.46 ps | DMA write engine read-queue pointer into `need_q` of a transposer |
| `u_dma` | 89,349 | +347.19 ps | a pool instance's state into the read split register |
| `u_seq` | 112,572 | +359.03 ps | inside a pool instance, the B group register into the B issue tracker |
| `u_regs` | 77,992 | +681.77 ps | `s_axil_req` into `irq_enable_q` |
| `u_pwr` | 1,388 | +762.63 ps | `prod_idx` register of `mar_regs` into `quad_clk_en` |
| `u_spad` | 123,998 and 64 macros | +855.82 ps | DMA write engine read-queue pointer into `bank_wdata_q` |
| `u_array` | 5,708,669 (1,024 cells of 5,545 and the array logic) | +1,030.60 ps | post intake run-queue pointer into `credit_q` |

The whole engine is 7,538,484 cells and 78 macros, with the top-level glue at 918 cells. Every hold check meets, the closest with +44.18 ps. Layout results are listed under Running.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file lists `mar.f` (shipped configuration, top `mar_top`) and `mar_small.f` (4x4, 4 contexts, top `mar_top_small`), Verilator waivers `lint.vlt` |
| `dv/` | unit testbenches, the top-level testbench, the Python reference model, proofs and test cases |
| `doc/` | interface specification, microarchitecture, verification plan, design review, known issues |
| `sw/mar_regs.h` | register map and descriptor layout for software |
| `syn/` | timing constraints and OpenROAD flow configurations |

## Running

The test command, which `.ci/run` calls with the job count that `make jobs` prints, is:

```
make -j8 JOBS=8 lint test elab mutants
```

`make jobs` gives one job per core, but no more than one per 2 GiB of available memory.
Every target then shares one make job server, so unit tests, top-level cases, mutants and the C++ compiles of the Verilator builds run side by side.
Without `-j` the targets run one after another.
`make formal` and `make coverage` are run by hand when their units change, and are not part of the CI run until every feature is built.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the full and small builds, as four jobs |
| `test` | every unit test, the top-level simulator with one job per directed case (`top-case-<name>`), six constrained-random seeds, four of the plain profile and two of the wide one (`test-rand`, cases generated into the build folder by `dv/model/gen_random.py`), and the cases of the small configuration (`test-top-small`) |
| `elab` | Yosys `read_slang` of the whole design in two parts. `elab-top` checks `mar_top` with the array cell as a black box, and `elab-cell` checks the cell alone. Either fails on latches other than the clock gate, combinational loops, undriven and multiply driven nets |
| `formal` | the SymbiYosys proofs of `mar_pwr`, `mar_cmd` and `mar_sched` |
| `regress` | outside CI: `SEEDS` constrained-random seeds from `SEED_FIRST` of the profile `PROFILE` (`rand` or `wide`), three at a time, with a line per failing seed |
| `coverage` | every unit test and the top-level cases with Verilator coverage, line and branch figures per unit |
| `mutants` | the 38 one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its unit test. These are deliberate test bugs, never a switch in the product. Rows whose line was removed by later edits are kept in `dv/mutants/retired.tsv`, and `dv/mutants/redraw.py` draws their replacements. |
| `pnr`, `pnr-<unit>` | outside CI: layout of every unit with the OpenROAD flow, large units at the small configuration or around blocks laid out on their own, to routed design and sign-off timing at both corners |
| `power`, `synth-<unit>`, `synth` | outside CI: the gate-level power measurement, single-unit slow-corner synthesis and full-size synthesis with the OpenROAD flow |
| `gate`, `gate-synth`, `gate-rtl`, `gate-sim` | outside CI: one top-level case (`GATE_CASE`, `gemm_31x31x31` by default) on the synthesized netlist of `mar_top_small` in Icarus from unknown state, and ten cases (`GATE_RTL_CASES`) on its RTL in Verilator |

`synth-<unit>` exists for `cell`, `regs`, `sched`, `cmd`, `seq`, `seq_dual` (the pool of three instances), `dma`, `spad`, `feed`, `array` (without its cells, which are timed from the cell model), `post` and `pwr`. Each synthesizes its unit at full size with `syn/constraint.sdc`, times it at the slow corner with ideal clocks, prints the cell count and the worst slack, and fails on negative slack. It reuses the unit netlist of an earlier run while the unit's own sources and settings are unchanged.

`make pnr` lays out every unit of `mar_top` with the stock flow, from the one configuration `syn/pnr/config.mk` and the one constraint file `syn/constraint.sdc`, and fails unless every layout passes `syn/pnr/check.tcl`: every net routed, no router DRC violation, and no negative setup or hold slack at the WC and BC corners. A single layout run may hold at most 40,000 cells after synthesis, and a run past that stops with a failure. The units are laid out as follows:

| Unit | How it is laid out |
|---|---|
| `mar_cell`, `mar_seq`, `mar_pwr` | whole, at full size |
| `mar_sched`, `mar_cmd`, `mar_regs`, `mar_spad` | whole, at the small configuration (`MAR_CFG_SMALL`, the one `mar_top_small` simulates: 4x4 array, 4 contexts, 4 banks of 256 lines) |
| `mar_array` | at the small configuration, with its 16 `mar_cell` instances placed as macros from the abstract of the cell's own layout |
| `mar_dma` | at the small configuration, with `mar_dma_rd` and `mar_dma_wr` as blocks, each laid out on its own at the same configuration |
| `mar_post` | at the small configuration, with the integer lanes, the FP32 lanes and `mar_post_write` as blocks |
| `mar_feed`, `mar_seq_dual` | at the small configuration, whole: 98,841 and 112,689 cells, so `make pnr-feed` and `make pnr-seq_dual` stop at the cell limit (listed in `doc/known_issues.rst`) |

A block is laid out first, with the macro power grid and its routing kept below M6, and writes its abstract (a LEF and one timing model per corner). The unit around it is then laid out with the blocks as macros, timed at both corners through their models. Each block sees the same port delays as a unit.

Layout results, each from one run outside CI:

| Layout | Cells | Routing | Worst setup slack | Worst hold slack | Run |
|---|---|---|---|---|---|
| `mar_cell`, full size, as a block | 5,545 after synthesis, 5,704 after layout, 1,608 µm² core at 40% | every net routed, 0 router DRC violations | +236.0 ps (WC), +607.0 ps (BC) | +26.2 ps (WC), +28.5 ps (BC) | `make pnr-cell JOBS=2`, the settings of this release, 20 minutes, 2.2 GB |
| `mar_array`, small configuration | 4,092 after synthesis and 16 cell macros, 41,599 µm² core at 71% | every net routed, 0 router DRC violations | +380.4 ps (WC), +583.7 ps (BC) | +28.9 ps (WC), +17.9 ps (BC) | `make pnr-array JOBS=2`, the settings of this release, 66 minutes, 6.9 GB |
| `mar_seq`, full size | not in that run's output | every net routed, 0 router DRC violations | +250.5 ps (WC), +631.7 ps (BC) | +51.8 ps (WC), +37.1 ps (BC) | `make pnr` on commit 25d0f2c, whose `mar_seq` is that of this release |
| `mar_pwr`, full size | 1,388 after synthesis | every net routed, 0 router DRC violations | +503.7 ps (WC), +677.2 ps (BC) | +27.1 ps (WC), +31.0 ps (BC) | `make pnr-pwr JOBS=2` with the settings of this release, the same figures as its runs on 84610ad and b86a873 |

Not laid out to the end in this release: `mar_regs` (13,188 cells at the small configuration; its run was stopped in detailed routing to free memory), `mar_sched` (30,943 before this release's timing change), `mar_cmd` (21,709), `mar_spad` (24,778 and its macros), the DMA blocks (`mar_dma_rd` 30,252 and `mar_dma_wr` 30,398; both runs stopped before routing ended) and the DMA around them, and the post-processor blocks and the unit around them (28,119 cells and its block macros after synthesis). `make pnr` therefore has no passing run, and the units without a figure are listed in `doc/known_issues.rst`.

The false paths of `syn/constraint.sdc` on `qreq_n` and `pwr_ack` also match the `mar_pwr` inputs of those names, which come from synchronizers inside `mar_top`, so those two input paths of the `mar_pwr` layout are not timed.

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc and yices, Icarus Verilog for `make power`, and Python 3 with NumPy 2.4.6 and ml-dtypes 0.7.0 (installed by `.ci/run`) are needed.
The OpenROAD flow scripts (`FLOW_HOME`) and the ASAP7 platform are needed for the synthesis targets.

## CI

`.ci/run` installs the packages, prints the job count and runs the test command above with it, and prints the run time of the command at the end.
This release's clean-clone `.ci/run` (commit 68645e8, empty HOME, `taskset -c 0-5`, so `make jobs` printed 6) passed in 33 minutes 47 seconds (2,023 s for the test command) and used 11,958 seconds of processor time (11,483 s user, 475 s system), while the other two cores of the machine ran the same command on a second clean clone. The 249 directed top-level cases, the 9 small-configuration cases and the 6 random seeds passed or failed as listed in `dv/xfail.txt` (5 listed cases failed with their listed symptoms), and of the 38 mutants 30 were killed, 7 proved equivalent and M21 waived.
The same command on a clean clone of the same commit on two cores (`taskset -c 6,7`, so `make jobs` printed 2) passed in 93 minutes 33 seconds (5,607 s for the test command, 11,175 s of processor time), with the same results. The six-core run shared the machine for its first 34 minutes. The test command therefore misses the 90-minute aim of a two-core CI run by about 4 minutes and stays within the 120-minute limit. The miss is listed in `doc/known_issues.rst`. The three sequencer instances of the pool in the top-level simulator and the pool's unit test and mutants account for most of the time, and the parts were not measured one by one.
The 32x32 simulators now share one copy of the cell's code among the 1,024 cells. Verilator had replaced each cell's input ports by the array's signals, named its temporaries per instance and inlined the adder's unpack function with numbered locals per call site, so each cell had its own copy. With `-fno-gate -fno-dfg` on the two 32x32 builds and the function written as assignments, the top-level C++ shrank from 3.15 to 1.76 million lines (the cell's part from 1.34 million to 78,000). That build took 2,794 s of processor time with three jobs, and three long cases ran in 135 s against 141 s. The per-cycle C++ of the command, register, scheduler and array testbenches is compiled with `-O0`, which took 172 s off `make test-cmd`, 40 s off `test-sched`, 90 s off `test-array-feed`, 25 s off `test-regs` and 18 s off `test-array-small`, and the value-change code of the top-level trace is compiled as run-once code (7.4 s per file against 19.8 s for its 43 files). The verification plan's CI section gives the measurements.

Every Verilator build except the top-level simulator and the full-size array testbench compiles through `dv/objcache.py`, which reuses an object when the preprocessed source, the compiler and its code generation options are the same. The objects are kept in `build/objcache`, and the mutant copies use the one of the tree they were taken from, so the Verilator runtime and every testbench a mutation leaves unchanged are compiled once. `make test-regs` took 72.8 s of processor time with an empty cache and 19.8 s when rebuilt from a filled one.

`make elab` (both parts) took 10 minutes and 6.2 GB on the shipped configuration, with top-level cases running beside it. The CI section of the verification plan gives the details.
