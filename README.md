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

FEATURES

## Measured results

RESULTS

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
make lint test elab formal coverage mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the full and small builds |
| `test` | every unit test and the top-level tests |
| `elab` | Yosys `read_slang` of the whole design, failing on latches other than the clock gate, combinational loops, undriven and multiply driven nets |

Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Python 3 with NumPy and ml-dtypes are needed.
The OpenROAD flow scripts (`FLOW_HOME`) and the ASAP7 platform are needed for the synthesis targets.
