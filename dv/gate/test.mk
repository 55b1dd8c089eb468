GATE_BUILD   := $(abspath $(BUILD))/gate
GATE_CASE    ?= gemm_31x31x31
GATE_SEED    ?= 7
GATE_CELLS    = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_CELL    := $(GATE_BUILD)/cell/results/asap7/mar_cell/base/1_2_yosys.v
GATE_SYNTH   := $(GATE_BUILD)/syn/results/asap7/mar_top_small/base/1_2_yosys.v
GATE_NETLIST := $(GATE_BUILD)/mar_top_small.v
GATE_VVP     := $(GATE_BUILD)/sim/tb.vvp
GATE_MACROS  := dv/ram/fakeram7_256x256.sv dv/ram/fakeregfile_model.sv dv/ram/fakeregfile_128x64.sv \
                dv/ram/fakeregfile_64x64.sv dv/ram/fakeregfile_32x46.sv
GATE_TB      := dv/gate/mar_gate_pkg.sv dv/gate/tb_mar_gate.sv
GATE_DIR     := $(GATE_BUILD)/case/$(GATE_CASE)
GATE_OPS     := $(GATE_BUILD)/mar_gate_ops
GATE_RTL_TB  := $(GATE_BUILD)/rtl/tb_mar_gate
# cases of the RTL run: the netlist case, cases of several N tiles per block with bias, scale and
# K chunks, and shipped cases whose windows fit the small scratchpad
GATE_RTL_CASES ?= $(GATE_CASE) small_vectors_int8 small_vectors_kchunk small_vectors_fp8 \
                  post_int32_bias_scale post_int8_all post_int8_scale shape_quarter_int8 \
                  gemm_100x70x45 int4_odd_k
gate_case_file = $(firstword $(wildcard dv/gate/cases/$(1).json dv/tests/cases/$(1).json))
GATE_TIME    := /usr/bin/time -f "%e s %M KB"

# gate-level run of mar_top_small, outside the per-landing CI
.PHONY: gate gate-synth gate-case gate-rtl gate-sim $(addprefix gate-rtl-,$(GATE_RTL_CASES))

gate: gate-rtl gate-sim

gate-synth: $(GATE_NETLIST)

# the cell is synthesized once and linked by name, as in the full-size build
$(GATE_NETLIST): $(RTL_SRCS) rtl/mar_top_small.sv syn/cell/config.mk syn/top/config_small.mk \
                 syn/feed/canonicalize.tcl
	rm -rf $(GATE_BUILD)/cell $(GATE_BUILD)/syn
	mkdir -p $(GATE_BUILD)/cell $(GATE_BUILD)/syn
	cd $(GATE_BUILD)/cell && TMPDIR=/tmp $(GATE_TIME) -o $(GATE_BUILD)/cell/time.txt \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/cell/config.mk \
	  WORK_HOME=$(GATE_BUILD)/cell NUM_CORES=$(JOBS) synth > $(GATE_BUILD)/cell/synth.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/cell/synth.log; exit 1; }
	cd $(GATE_BUILD)/syn && TMPDIR=/tmp $(GATE_TIME) -o $(GATE_BUILD)/syn/time.txt \
	  $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/top/config_small.mk \
	  WORK_HOME=$(GATE_BUILD)/syn NUM_CORES=$(JOBS) $(GATE_SYNTH) > $(GATE_BUILD)/syn/synth.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/syn/synth.log; exit 1; }
	perl -0pe 's/\b(mar_\w+) #\((\s*\.\w+\([^()]*\),?)*\s*\)/$$1/g' $(GATE_SYNTH) > $(GATE_NETLIST).tmp
	mv $(GATE_NETLIST).tmp $(GATE_NETLIST)
	@echo "gate-synth cell $$(cat $(GATE_BUILD)/cell/time.txt), mar_top_small $$(cat $(GATE_BUILD)/syn/time.txt)"

$(GATE_OPS): dv/gate/mar_gate_ops.c dv/top/mar_tb_driver.c
	@mkdir -p $(GATE_BUILD)
	gcc -O1 -I$$($(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd -Isw \
	  -o $@ dv/gate/mar_gate_ops.c dv/top/mar_tb_driver.c

# the case is expanded by the model, and its driver operations are written ahead
gate-case: $(GATE_OPS)
	rm -rf $(GATE_DIR)
	mkdir -p $(GATE_DIR)
	$(PYTHON) dv/model/mar_case.py $(call gate_case_file,$(GATE_CASE)) $(GATE_DIR)
	$(GATE_OPS) $(GATE_DIR)/stim.txt $(GATE_DIR)/ops.txt

$(GATE_RTL_TB): $(RTL_SRCS) rtl/mar_top_small.sv $(GATE_TB)
	@mkdir -p $(GATE_BUILD)/rtl
	$(VERILATOR_SIM) --timescale 1ns/1ps -f $(RTL_SMALL_F) $(GATE_TB) --top-module tb_mar_gate \
	  -Mdir $(GATE_BUILD)/rtl -o tb_mar_gate > $(GATE_BUILD)/rtl/build.log 2>&1 \
	  || { tail -20 $(GATE_BUILD)/rtl/build.log; exit 1; }

# the same testbench on the RTL of mar_top_small, one job per case
gate-rtl: $(addprefix gate-rtl-,$(GATE_RTL_CASES))

$(addprefix gate-rtl-,$(GATE_RTL_CASES)): gate-rtl-%: $(GATE_RTL_TB) $(GATE_OPS)
	rm -rf $(GATE_BUILD)/case/$*
	mkdir -p $(GATE_BUILD)/case/$*
	$(PYTHON) dv/model/mar_case.py $(call gate_case_file,$*) $(GATE_BUILD)/case/$* \
	  > $(GATE_BUILD)/case/$*/model.log 2>&1 || { tail -5 $(GATE_BUILD)/case/$*/model.log; exit 1; }
	$(GATE_OPS) $(GATE_BUILD)/case/$*/stim.txt $(GATE_BUILD)/case/$*/ops.txt
	$(GATE_RTL_TB) +case_dir=$(GATE_BUILD)/case/$* +name=$* +verilator+rand+reset+2 \
	  +verilator+seed+$(GATE_SEED) > $(GATE_BUILD)/rtl/$*.log 2>&1; \
	  grep -E '^(PASS|FAIL|%Error|mismatch)' $(GATE_BUILD)/rtl/$*.log | head -20; \
	  grep -q '^PASS test=$* ' $(GATE_BUILD)/rtl/$*.log

$(GATE_VVP): $(GATE_NETLIST) $(GATE_CELL) $(GATE_MACROS) $(GATE_TB)
	@mkdir -p $(GATE_BUILD)/sim
	$(GATE_TIME) -o $(GATE_BUILD)/sim/build_time.txt \
	  iverilog -g2012 -s tb_mar_gate -o $@.tmp $(GATE_TB) $(GATE_NETLIST) $(GATE_CELL) \
	  $(GATE_MACROS) $(sort $(wildcard $(GATE_CELLS)/*_RVT_TT_*.v)) $(GATE_CELLS)/empty.v \
	  > $(GATE_BUILD)/sim/build.log 2>&1 || { tail -20 $(GATE_BUILD)/sim/build.log; exit 1; }
	mv $@.tmp $@
	@echo "gate-sim build $$(cat $(GATE_BUILD)/sim/build_time.txt)"

# Icarus starts every net and flop unknown, so this run is also the reset check
gate-sim: $(GATE_VVP) gate-case
	$(GATE_TIME) -o $(GATE_BUILD)/sim/$(GATE_CASE).time vvp -n $(GATE_VVP) +case_dir=$(GATE_DIR) \
	  +name=$(GATE_CASE) > $(GATE_BUILD)/sim/$(GATE_CASE).log 2>&1; \
	  grep -E '^(reset|PASS|FAIL|%Error|mismatch)' $(GATE_BUILD)/sim/$(GATE_CASE).log | head -20; \
	  echo "gate-sim $(GATE_CASE) run $$(cat $(GATE_BUILD)/sim/$(GATE_CASE).time)"; \
	  grep -q '^reset test=$(GATE_CASE) outputs known' $(GATE_BUILD)/sim/$(GATE_CASE).log && \
	  grep -q '^PASS test=$(GATE_CASE) ' $(GATE_BUILD)/sim/$(GATE_CASE).log
