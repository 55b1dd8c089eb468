`verilator_config
// the clock gate model holds its enable in a latch while the clock is low
lint_off -rule LATCH -file "*/mar_clock_gate.sv"
lint_off -rule COMBDLY -file "*/mar_clock_gate.sv"
// the package carries constants for every unit, and no single build uses them all
lint_off -rule UNUSEDPARAM -file "*/mar_pkg.sv"
// feature bit positions are named for software even where this release leaves them clear
lint_off -rule UNUSEDPARAM -file "*/mar_regs_pkg.sv"
// assertions read the asynchronous reset in their disable clause
lint_off -rule SYNCASYNCNET
// scheduler ids are CTX_ID_W wide in every build and stay below NUM_CTX, so the four-context build indexes with spare bits
lint_off -rule WIDTHTRUNC -file "*/mar_sched*.sv" -match "Bit extraction of *requires 2 bit index, not 5 bits*"
