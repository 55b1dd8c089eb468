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

- 32x32 output-stationary INT8 x INT8 array in four 16x16 quadrants, two accumulators per cell so tiles run back to back while the previous one drains, INT32 accumulation.
- Zero operands travel as flags. A cell holds its multiplier inputs, product and accumulator while the product is zero, and row-group and quadrant clock gates stop idle parts of the array.
- GEMM with M, N and K from 1 to 65,535, either layout per operand (M x K or K x M for A, K x N or N x K for B), arbitrary byte addresses and row strides, ragged edges.
- Post-processing with per-column INT32 bias, per-channel 16-bit scale with rounding shift, ReLU, clamp and saturation to INT8 or INT32 outputs.
- Tile sequencer with B-panel reuse across M blocks, a double-buffered A panel, double-buffered output blocks and strip loads issued as soon as their buffers free.
- 512 KiB scratchpad of 16 banks with an XOR bank hash, A and B in separate bank halves, feed priority and a bounded wait for every other requestor.
- 256-bit AXI4 master with 16 reads and 8 writes outstanding, 2D unaligned loads and stores, 4 KiB-safe bursts and error recovery per command.
- 32 contexts with descriptor rings, two prefetched descriptors per context, descriptor checks, NOP, FENCE, semaphores, in-order completion records, SKIPPED propagation after a failure, and interrupts.
- Scheduler with fixed-priority, rate-monotonic and EDF sorted shift arrays kept together, so the discipline can be switched while running. 48-bit wrap-safe time base with prescaler, deadline-miss flags and budget overrun detection.
- Quadrant power-switch sequencing and an AMBA Q-channel that accepts only when the engine is quiescent.
- AXI4-Lite register block with a C header, `sw/mar_regs.h`.

Descriptors that ask for a mode this release does not execute (FP8, INT4, half and quarter shapes, K chunks, FP outputs) are retired with DECODE_ERROR. Preemption, periodic release and overrun abort are not built. `doc/known_issues.rst` lists every open item.

## Measured results

Figures come from the make target named in each row, run on the shipped configuration unless the row says otherwise.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Array utilization, 256x256x1024 INT8, 200-cycle read and write latency, doorbell to record response | at least 0.90 | 0.934 (70,147 cycles against 65,536 ideal) | `make test-top` (case `bench_256x256x1024`) |
| Doorbell to scheduling decision | at most 4 cycles | at most 4 cycles in all 61 cases with a doorbell, including 32 contexts rung together under each discipline | `make test-top` |
| Dynamic power with 50% zero INT8 activations against dense random data | at least 25% lower | 35.0% lower, on an 8x8 array (gate-level simulation, TT corner, before placement) | `make power` |
| Line and branch coverage of the RTL | at least 90% each | 99.6% of lines, 98.7% of branches, every unit above 94%, all 13 plan cover points hit | `make coverage` |
| Mutants | 30 drawn, each killed or proved equivalent, at most two waived | 24 killed, 4 proved equivalent with eqy, 2 waived (M20, M21, equivalence proofs unfinished) | `make mutants` |
| Toggles in the array and post-processing while idle | none | not measured | none |
| DMA load streaming rate, 32 KiB at 200-cycle latency | 32 B per cycle peak | 32.0 B per cycle from first to last line | `make test-dma` |
| Worst setup slack at 1.876 ns, slow corner, after synthesis and before placement | 0 ps or more | `mar_cell` +343 ps, `mar_seq` +561 ps, `mar_cmd` +1 ps, `mar_sched` −358 ps (missed, see below) | `make synth-cell`, `synth-seq`, `synth-cmd`, `synth-sched` |

The proofs run by `make formal` are listed below.

| Proof | Properties | Result |
|---|---|---|
| `formal-pwr` | the Q-channel never accepts with work pending, no quadrant is gated while it holds live accumulators or operands, switch order | unbounded (abc pdr), pass |
| `formal-cmd` | every descriptor retired exactly once and in ring order (16 properties) | unbounded (abc pdr), pass |
| `formal-cmd` | the consumer index never passes the producer index, records name submitted descriptors | bounded, depth 24, pass |
| `formal-sched-bmc` | the dispatched context is the best ready one, no entry duplicated or lost | bounded, depth 10 (fixed priority, rate monotonic) and 7 (EDF), pass |

The unbounded scheduler proof (`formal-sched-prove`) is undecided within its time limit and is listed as a known issue.

The unit timing uses `syn/constraint.sdc`, which gives every input and output port 30% of the period. `mar_sched` misses by 358 ps on paths that start at its input ports (`retire_ctx` and the other scheduler inputs). Its worst register-to-register path has +75 ps. Its inputs come from registers in `mar_regs` and `mar_cmd`, but the assembled top level was not timed, so the miss stands.
Full-size synthesis and layout were not run.

## Layout

| Path | Contents |
|---|---|
| `rtl/` | RTL, file lists `mar.f` (shipped configuration, top `mar_top`) and `mar_small.f` (4x4, 4 contexts, top `mar_top_small`), Verilator waivers `lint.vlt` |
| `dv/` | unit testbenches, the top-level testbench, the Python reference model, proofs and test cases |
| `doc/` | interface specification, microarchitecture, verification plan, design review, known issues |
| `sw/mar_regs.h` | register map and descriptor layout for software |
| `syn/` | timing constraints and OpenROAD flow configurations |

## Build and test

The test command, which `.ci/run` calls, is:

```
make lint test elab mutants
```

`make formal` and `make coverage` are run by hand when their units change, and are not part of the CI run until every feature is built.

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the full and small builds |
| `test` | every unit test and the top-level tests |
| `elab` | Yosys `read_slang` of the whole design, failing on latches other than the clock gate, combinational loops, undriven and multiply driven nets |
| `formal` | the SymbiYosys proofs of `mar_pwr`, `mar_cmd` and `mar_sched` |
| `coverage` | every unit test and the top-level cases with Verilator coverage, line and branch figures per unit |
| `mutants` | the 30 one-line faults of `dv/mutants/mutants.tsv`, each applied to a copy of the design and run against its unit test. These are deliberate test bugs, never a switch in the product. |
| `power`, `synth-<unit>` | outside CI: the gate-level power measurement and single-unit slow-corner synthesis with the OpenROAD flow |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with abc and yices, Icarus Verilog for `make power`, and Python 3 with NumPy 2.4.6 and ml-dtypes 0.7.0 (installed by `.ci/run`) are needed.
The OpenROAD flow scripts (`FLOW_HOME`) and the ASAP7 platform are needed for the synthesis targets.
