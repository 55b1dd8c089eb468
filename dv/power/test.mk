POWER_BUILD   := $(abspath $(BUILD))/power
POWER_DIM     ?= 8
POWER_SEED    ?= 1
POWER_RTL     := rtl/mar_pkg.sv rtl/mar_clock_gate.sv rtl/mar_fifo.sv rtl/mar_reset_sync.sv rtl/mar_fp8_mul.sv rtl/mar_cell_fp_add.sv rtl/mar_cell.sv \
                 rtl/mar_array.sv dv/power/mar_array_power.sv
POWER_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
POWER_CELL    := $(POWER_BUILD)/cell/results/asap7/mar_cell/base/1_2_yosys.v
POWER_NETLIST := $(POWER_BUILD)/array.v
POWER_CASES   := dense:0 sparse:50
POWER_NAMES   := $(foreach case,$(POWER_CASES),$(firstword $(subst :, ,$(case))))

# mar_cell is synthesized once at the typical corner, and the array netlist, which leaves it as
# a black box, is linked with it in simulation and in OpenSTA. The flow stops at the netlist,
# because its database step cannot read the parameter overrides that synthesis leaves on the
# black-box instances, and they are removed for the same reason.
define power_synth
	rm -rf $(1)/cell $(1)/syn
	mkdir -p $(1)/cell $(1)/syn
	cd $(1)/cell && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/cell/config.mk WORK_HOME=$(1)/cell CORNER=TC NUM_CORES=2 synth \
	  > $(1)/cell/synth.log 2>&1
	cd $(1)/syn && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/power/config.mk WORK_HOME=$(1)/syn POWER_DIM=$(2) NUM_CORES=2 \
	  $(1)/syn/results/asap7/mar_array_power/base/1_2_yosys.v > $(1)/syn/synth.log 2>&1
	perl -0pe 's/\bmar_cell #\((\s*\.\w+\([^()]*\),?)*\s*\)/mar_cell/g' \
	  $(1)/syn/results/asap7/mar_array_power/base/1_2_yosys.v > $(1)/array.v
endef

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
	$(call power_synth,$(POWER_BUILD),$(POWER_DIM))

power-gate: power-synth
	mkdir -p $(POWER_BUILD)/gate
	iverilog -g2012 -DMAR_POWER_DIM=$(POWER_DIM) -s tb_mar_power -o $(POWER_BUILD)/gate/tb.vvp \
	    dv/power/tb_mar_power.sv $(POWER_CELL) $(POWER_NETLIST) $(sort $(wildcard $(POWER_CELLS)/*_RVT_TT_*.v)) \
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
	  POWER_NETLIST="$(POWER_CELL) $(POWER_NETLIST)" POWER_TOP=mar_array_power POWER_SDC=$(CURDIR)/syn/constraint.sdc \
	  POWER_SCOPE=tb_mar_power/u_dut POWER_VCD=$(POWER_BUILD)/gate/$$name.vcd \
	  POWER_JSON=$(POWER_BUILD)/$$name.json \
	  sta -no_init -exit $(CURDIR)/syn/power/power.tcl > $(POWER_BUILD)/$$name.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || status=1; done; \
	exit $${status:-0}

# array power from the activity of an RTL run, full size unless POWER_FULL_DIM is given, outside
# the per-landing CI
POWER_FULL_DIM     ?= 32
POWER_FULL_BUILD   := $(abspath $(BUILD))/power_full_$(POWER_FULL_DIM)
POWER_FULL_CELL    := $(POWER_FULL_BUILD)/cell/results/asap7/mar_cell/base/1_2_yosys.v
POWER_FULL_NETLIST := $(POWER_FULL_BUILD)/array.v

.PHONY: power-full power-full-rtl power-full-synth power-full-sta

power-full: power-full-sta
	$(PYTHON) syn/power/summary.py --sim rtl --min-annotated 0 $(POWER_FULL_BUILD) $(POWER_NAMES)

power-full-rtl:
	rm -rf $(POWER_FULL_BUILD)/rtl
	mkdir -p $(POWER_FULL_BUILD)/rtl
	$(VERILATOR_SIM) --timescale 1ns/1ps --trace-saif --trace-underscore --top-module tb_mar_power \
	    -DMAR_POWER_DIM=$(POWER_FULL_DIM) --Mdir $(POWER_FULL_BUILD)/rtl -o tb_mar_power $(POWER_RTL) \
	    dv/power/tb_mar_power.sv > $(POWER_FULL_BUILD)/rtl/build.log
	for case in $(POWER_CASES); do \
	  name=$${case%%:*}; \
	  $(POWER_FULL_BUILD)/rtl/tb_mar_power +verilator+rand+reset+2 +verilator+seed+$(POWER_SEED) \
	      +seed=$(POWER_SEED) +zero_pct=$${case##*:} +vcd=$(POWER_FULL_BUILD)/rtl/$$name.saif \
	      > $(POWER_FULL_BUILD)/rtl/$$name.log 2>&1 || { tail -5 $(POWER_FULL_BUILD)/rtl/$$name.log; exit 1; }; \
	  grep '^PASS' $(POWER_FULL_BUILD)/rtl/$$name.log || exit 1; \
	  start=$$(sed -n 's/^window_start_ps //p' $(POWER_FULL_BUILD)/rtl/$$name.log); \
	  $(PYTHON) syn/power/saif_activity.py $(POWER_FULL_BUILD)/rtl/$$name.saif \
	      $(POWER_FULL_BUILD)/rtl/$$name.tcl $$start 1876 tb_mar_power/u_dut u_fp32_add u_fp8_mul \
	      || exit 1; \
	  rm $(POWER_FULL_BUILD)/rtl/$$name.saif; \
	done

power-full-synth:
	$(call power_synth,$(POWER_FULL_BUILD),$(POWER_FULL_DIM))

# the two runs are read one after the other, because each holds the whole netlist
power-full-sta: power-full-rtl power-full-synth
	for name in $(POWER_NAMES); do \
	  POWER_NETLIST="$(POWER_FULL_CELL) $(POWER_FULL_NETLIST)" POWER_TOP=mar_array_power \
	  POWER_SDC=$(CURDIR)/syn/constraint.sdc POWER_ACTIVITY=$(POWER_FULL_BUILD)/rtl/$$name.tcl \
	  POWER_JSON=$(POWER_FULL_BUILD)/$$name.json \
	  sta -no_init -exit $(CURDIR)/syn/power/power_rtl.tcl > $(POWER_FULL_BUILD)/$$name.log 2>&1 \
	  || exit 1; \
	done
