`verilator_config
// the clock gate model holds its enable in a latch while the clock is low
lint_off -rule LATCH -file "*/mar_clock_gate.sv"
lint_off -rule COMBDLY -file "*/mar_clock_gate.sv"
