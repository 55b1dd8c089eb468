POWER_BUILD   := $(abspath $(BUILD))/power
POWER_DIM     ?= 8
POWER_SEED    ?= 1
POWER_RTL     := rtl/mar_pkg.sv rtl/mar_clock_gate.sv rtl/mar_fifo.sv rtl/mar_fp8_mul.sv rtl/mar_cell_fp_add.sv rtl/mar_cell.sv \
                 rtl/mar_array.sv dv/power/mar_array_power.sv
POWER_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
POWER_NETLIST := $(POWER_BUILD)/syn/results/asap7/mar_array_power/base/1_2_yosys.v
POWER_CASES   := dense:0 sparse:50
POWER_NAMES   := $(foreach case,$(POWER_CASES),$(firstword $(subst :, ,$(case))))

# array power from gate-level activity, outside the per-landing CI
.PHONY: power power-rtl power-synth power-gate power-sta

power: power-sta
	$(PYTHON) syn/power/summary.py $(POWER_BUILD) $(POWER_NAMES)

power-rtl:
	rm -rf $(POWER_BUILD)
	mkdir -p $(POWER_BUILD)/rtl
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_mar_power -DMAR_POWER_DIM=$(POWER_DIM) \
	    --Mdir $(POWER_BUILD)/rtl -o tb_mar_power $(POWER_RTL) dv/power/tb_mar_power.sv \
	    > $(POWER_BUILD)/rtl/build.log
	for case in $(POWER_CASES); do \
	  name=$${case%%:*}; \
	  $(POWER_BUILD)/rtl/tb_mar_power +verilator+rand+reset+2 +verilator+seed+$(POWER_SEED) \
	      +seed=$(POWER_SEED) +zero_pct=$${case##*:} > $(POWER_BUILD)/rtl/$$name.log 2>&1 \
	      || { cat $(POWER_BUILD)/rtl/$$name.log; exit 1; }; \
	  grep '^PASS' $(POWER_BUILD)/rtl/$$name.log || exit 1; \
	done

power-synth: power-rtl
	mkdir -p $(POWER_BUILD)/syn
	cd $(POWER_BUILD)/syn && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/power/config.mk WORK_HOME=$(POWER_BUILD)/syn \
	  POWER_DIM=$(POWER_DIM) NUM_CORES=2 synth > $(POWER_BUILD)/syn/synth.log 2>&1

power-gate: power-synth
	mkdir -p $(POWER_BUILD)/gate
	iverilog -g2012 -DMAR_POWER_DIM=$(POWER_DIM) -s tb_mar_power -o $(POWER_BUILD)/gate/tb.vvp \
	    dv/power/tb_mar_power.sv $(POWER_NETLIST) $(sort $(wildcard $(POWER_CELLS)/*_RVT_TT_*.v)) \
	    $(POWER_CELLS)/empty.v > $(POWER_BUILD)/gate/build.log 2>&1
	pids=; for case in $(POWER_CASES); do \
	  name=$${case%%:*}; \
	  vvp -n $(POWER_BUILD)/gate/tb.vvp +seed=$(POWER_SEED) +zero_pct=$${case##*:} \
	      +vcd=$(POWER_BUILD)/gate/$$name.vcd > $(POWER_BUILD)/gate/$$name.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	for name in $(POWER_NAMES); do \
	  grep '^PASS' $(POWER_BUILD)/gate/$$name.log || { tail -5 $(POWER_BUILD)/gate/$$name.log; status=1; }; \
	done; \
	exit $${status:-0}

power-sta: power-gate
	pids=; for name in $(POWER_NAMES); do \
	  POWER_NETLIST=$(POWER_NETLIST) POWER_TOP=mar_array_power POWER_SDC=$(CURDIR)/syn/constraint.sdc \
	  POWER_SCOPE=tb_mar_power/u_dut POWER_VCD=$(POWER_BUILD)/gate/$$name.vcd \
	  POWER_JSON=$(POWER_BUILD)/$$name.json \
	  sta -no_init -exit $(CURDIR)/syn/power/power.tcl > $(POWER_BUILD)/$$name.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $${status:-0}
