BUILD    ?= build
VERILATOR ?= verilator
SLANG    ?= slang
YOSYS    ?= yosys
PYTHON   ?= python3

# one job per core, and no more than one per 2 GiB of available memory
JOB_MEMORY_KB := 2097152
ifeq ($(origin JOBS),undefined)
JOBS := $(shell awk -v cores=$$(nproc) -v share=$(JOB_MEMORY_KB) \
          '/^MemAvailable:/ {jobs = int($$2 / share); if (jobs > cores) jobs = cores; \
           if (jobs < 1) jobs = 1; print jobs}' /proc/meminfo)
endif

RTL_F       := rtl/mar.f
RTL_SMALL_F := rtl/mar_small.f
RTL_SRCS    := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Wpedantic rtl/lint.vlt
# Under make -j the C++ compile of every build takes its jobs from the make job server, and
# the constructors and other run-once code are compiled without optimization.
VERILATOR_SIM  := $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                  -Wno-fatal -Wno-lint -Wno-style rtl/lint.vlt \
                  --x-assign unique --x-initial unique -MAKEFLAGS OPT_SLOW=-O0 \
                  -MAKEFLAGS OBJCACHE=$(CURDIR)/dv/objcache.py
# Testbenches whose C++ compiles for minutes and runs for seconds add this, so that their
# per-cycle code is not optimized either.
SIM_UNOPTIMIZED := -MAKEFLAGS OPT_FAST=-O0
# In the 32x32 builds Verilator would replace each cell's input ports by the array's signals and
# name its temporaries per instance, which gives every cell its own copy of the cell's code. These
# options keep one shared copy, which cuts the generated C++ by almost half.
SIM_SHARED_CELL := -fno-gate -fno-dfg

# Builds and mutant copies share compiled objects, most of all the Verilator runtime, which
# every build compiles again with the same options.
OBJCACHE_DIR ?= $(abspath $(BUILD))/objcache
export MAR_OBJCACHE := $(OBJCACHE_DIR)

UNIT_TESTS :=
TOP_TESTS  :=
FORMAL_TARGETS := formal-pwr formal-cmd formal-sched-bmc

.PHONY: all lint lint-full lint-small test elab elab-top elab-cell formal mutants mutants-draw clean jobs
all: lint test elab

include $(sort $(wildcard dv/*/test.mk))

lint: lint-full lint-small
lint-full: lint-verilator-full lint-slang-full
lint-small: lint-verilator-small lint-slang-small

.PHONY: lint-verilator-full lint-slang-full lint-verilator-small lint-slang-small
lint-verilator-full:
	$(VERILATOR_LINT) -f $(RTL_F) --top-module mar_top

lint-slang-full:
	$(SLANG) -q -f $(RTL_F) --top mar_top

lint-verilator-small:
	$(VERILATOR_LINT) -f $(RTL_SMALL_F) --top-module mar_top_small

lint-slang-small:
	$(SLANG) -q -f $(RTL_SMALL_F) --top mar_top_small

# the top level goes first, since its build and cases are the longest chain
test: $(TOP_TESTS) $(UNIT_TESTS)

formal: $(FORMAL_TARGETS)

# the share of a unit joins once its own tests pass
MUTANT_UNITS ?= regs sched cmd seq seq_dual dma pwr spad feed cell array post

# the runner takes one make job per mutant, and JOBS mutants without a job server
mutants:
	+$(PYTHON) dv/mutants/run.py --units "$(MUTANT_UNITS)" --work $(abspath $(BUILD))/mutants \
	  --parallel $(JOBS)

mutants-draw:
	dv/mutants/draw.sh

elab: elab-top elab-cell

elab-top:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/top.log -s syn/elab.ys

elab-cell:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/cell.log -s syn/elab_cell.ys

jobs:
	@echo $(JOBS)

clean:
	rm -rf $(BUILD)

# slow-corner synthesis of single units, outside the per-landing CI
SYN_WORK := $(abspath $(BUILD))/syn
SYN_UNITS := cell regs sched cmd seq seq_dual dma spad feed array post pwr
# units of mar_top, the largest first, so the scheduler runs beside all the others
SYN_TOP_UNITS := sched feed post dma spad cmd regs seq_dual array pwr
SYN_MACRO_LIBS := $(foreach m,fakeram7_256x256 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64,\
  $(FLOW_HOME)/platforms/asap7/lib/NLDM/$(m).lib)
SYN_CELL_SOURCES := $(addprefix rtl/,mar_pkg.sv mar_clock_gate.sv mar_fp8_mul.sv mar_cell_fp_add.sv mar_cell.sv)
SYN_CELL_LIB := $(SYN_WORK)/cell_model/mar_cell.lib
SYN_FLOW = TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile NUM_CORES=$(JOBS)
SYN_DESIGN = $$(sed -n 's/^export DESIGN_NAME = //p' $(CURDIR)/syn/$(1)/config.mk)
SYN_TOP_NETLISTS := $(foreach u,$(SYN_TOP_UNITS) top,$(SYN_WORK)/$(u)/netlist.v)

# The flow's database step and OpenSTA refuse the parameters that synthesis leaves on black-box
# instances, so every unit stops at the netlist and the parameters are removed. The cell has no
# parameter, but the frontend still writes its local parameters on every cell instance.
BLACK_BOX_PARAMS := perl -0pe 's/\b(mar_\w+) \#\((\s*\.\w+\([^()]*\),?)*\s*\)/$$1/g'
define syn_netlist
cd $(SYN_WORK)/$(1) && design=$(call SYN_DESIGN,$(2)) && \
  $(SYN_FLOW) DESIGN_CONFIG=$(CURDIR)/syn/$(2)/config.mk WORK_HOME=$(SYN_WORK)/$(1) \
  $(SYN_WORK)/$(1)/results/asap7/$$design/base/1_2_yosys.v > flow.log 2>&1 && \
  $(BLACK_BOX_PARAMS) results/asap7/$$design/base/1_2_yosys.v > netlist.v
endef

# timing model of the synthesized array cell, for the array and the top level
$(SYN_CELL_LIB): $(SYN_CELL_SOURCES) syn/cell/config.mk syn/constraint.sdc syn/cell_model.tcl
	rm -rf $(SYN_WORK)/cell_model
	mkdir -p $(SYN_WORK)/cell_model
	$(call syn_netlist,cell_model,cell)
	cd $(SYN_WORK)/cell_model && STA_NETLIST=netlist.v STA_TOP=mar_cell \
	  STA_SDC=$(CURDIR)/syn/constraint.sdc STA_MODEL=$@ \
	  sta -no_init -exit $(CURDIR)/syn/cell_model.tcl > model.log 2>&1
	@awk '/^worst slack max/ {print "mar_cell inside worst_slack_ps=" $$4}' $(SYN_WORK)/cell_model/model.log

# netlist of one unit, kept while its own sources and its settings are unchanged
SYN_SOURCES = $(shell MAKEFLAGS= $(MAKE) -s --no-print-directory -f syn/$(1)/config.mk \
  --eval 'sources: ; @echo $$(VERILOG_FILES)' sources)
# Blocks that a unit instantiates many times are synthesized once from syn/<block> and left as
# black boxes in the unit, and their netlists are appended to the unit's, so every timing run and
# cell count that reads the unit's netlist sees them.
SYN_BLOCKS_post := post_lane post_fp_lane
.SECONDEXPANSION:
$(SYN_WORK)/%/netlist.v: $$(call SYN_SOURCES,$$*) syn/%/config.mk
	rm -rf $(SYN_WORK)/$*
	mkdir -p $(SYN_WORK)/$*
	$(call syn_netlist,$*,$*)
	$(if $(SYN_BLOCKS_$*),cat $(foreach b,$(SYN_BLOCKS_$*),$(SYN_WORK)/$(b)/netlist.v) >> $@)

$(SYN_WORK)/top/netlist.v: syn/top/canonicalize.tcl
$(SYN_WORK)/post/netlist.v: $(foreach b,$(SYN_BLOCKS_post),$(SYN_WORK)/$(b)/netlist.v)
$(SYN_WORK)/feed/netlist.v: syn/feed/canonicalize.tcl

.PHONY: $(addprefix synth-,$(SYN_UNITS))
synth-array: $(SYN_CELL_LIB)
$(addprefix synth-,$(SYN_UNITS)): synth-%: $(SYN_WORK)/%/netlist.v
	cd $(SYN_WORK)/$* && STA_NETLIST=netlist.v STA_TOP=$(call SYN_DESIGN,$*) \
	  STA_SDC=$(CURDIR)/syn/constraint.sdc \
	  STA_EXTRA_LIBS="$(SYN_MACRO_LIBS) $(if $(filter array,$*),$(SYN_CELL_LIB))" \
	  sta -no_init -exit $(CURDIR)/syn/sta_synth.tcl > sta.log 2>&1
	@$(PYTHON) syn/top/cell_count.py $(call SYN_DESIGN,$*) $(SYN_WORK)/$*/netlist.v \
	  | awk '$$1 == "total" {print "synth-$* cells=" $$2 " macros=" $$3}'
	@awk '/^worst slack max/ {found = 1; print "synth-$* worst_slack_ps=" $$4; if ($$4 < 0) bad = 1} \
	  END {if (!found) {print "synth-$*: no slack in the report"; exit 1} if (bad) exit 1}' $(SYN_WORK)/$*/sta.log

# Slow-corner synthesis of the whole engine. Every unit is synthesized on its own as in
# synth-<unit>, the top level with the units as black boxes, and the timing run links them all,
# with the array cell timed from its model.
.PHONY: synth
synth: $(SYN_TOP_NETLISTS) $(SYN_CELL_LIB)
	cd $(SYN_WORK)/top && STA_NETLIST="$(SYN_TOP_NETLISTS)" STA_SDC=$(CURDIR)/syn/constraint.sdc \
	  STA_EXTRA_LIBS="$(SYN_MACRO_LIBS) $(SYN_CELL_LIB)" \
	  sta -no_init -exit $(CURDIR)/syn/top/sta.tcl > sta.log 2>&1
	$(PYTHON) syn/top/cell_count.py mar_top $(SYN_WORK)/cell_model/netlist.v $(SYN_TOP_NETLISTS) \
	  > $(SYN_WORK)/top/cells.txt
	@cat $(SYN_WORK)/top/cells.txt
	@awk '/^worst slack max/ {found = 1; print "synth worst_slack_ps=" $$4; if ($$4 < 0) bad = 1} \
	  END {if (!found) {print "synth: no slack in the report"; exit 1} if (bad) exit 1}' $(SYN_WORK)/top/sta.log

# layout of single units with the stock flow from syn/pnr/config.mk, outside the per-landing CI
PNR_WORK      := $(abspath $(BUILD))/pnr
PNR_UNITS     ?= cell seq sched cmd pwr regs spad array dma seq_dual post feed
PNR_MAX_CELLS := 40000

# Blocks of a unit are laid out first, each on its own, and the unit places them as macros.
PNR_BLOCKS_array := cell
PNR_BLOCKS_dma   := dma_rd dma_wr
PNR_BLOCKS_post  := post_lane post_fp_lane post_write
PNR_BLOCK_UNITS   = $(sort $(foreach u,$(PNR_UNITS),$(PNR_BLOCKS_$(u))))
PNR_TARGETS       = $(sort $(PNR_UNITS) $(PNR_BLOCK_UNITS))

PNR_FLOW = cd $(PNR_WORK)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk MAR_UNIT=$* WORK_HOME=$(PNR_WORK)/$* NUM_CORES=$(JOBS) \
  MAR_PNR_WORK=$(PNR_WORK) MAR_BLOCKS="$(PNR_BLOCKS_$*)" \
  MAR_AS_BLOCK=$(if $(filter $*,$(PNR_BLOCK_UNITS)),1,0)
PNR_RESULTS = $(PNR_WORK)/$*/results/asap7/$(call SYN_DESIGN,$*)/base

.PHONY: pnr $(addprefix pnr-,$(PNR_TARGETS))
.NOTPARALLEL: pnr
pnr: $(addprefix pnr-,$(PNR_BLOCK_UNITS) $(PNR_UNITS))

$(foreach u,$(PNR_UNITS),$(eval pnr-$(u): $(addprefix pnr-,$(PNR_BLOCKS_$(u)))))

# The abstract of a block is written once per corner, because a model written with both corners
# loaded gives the outputs of the fast corner the clock-to-output delays of the slow one.
# A unit with blocks stops after Yosys, so that the parameters on the block instances can be
# removed before the database step reads the netlist.
$(addprefix pnr-,$(PNR_TARGETS)): pnr-%:
	rm -rf $(PNR_WORK)/$*
	mkdir -p $(PNR_WORK)/$*
	$(if $(PNR_BLOCKS_$*),$(PNR_FLOW) $(PNR_RESULTS)/1_2_yosys.v > $(PNR_WORK)/$*/flow.log 2>&1 && \
	  $(BLACK_BOX_PARAMS) -i $(PNR_RESULTS)/1_2_yosys.v || { tail -20 $(PNR_WORK)/$*/flow.log; exit 1; })
	$(PNR_FLOW) synth >> $(PNR_WORK)/$*/flow.log 2>&1 || { tail -20 $(PNR_WORK)/$*/flow.log; exit 1; }
	@awk -v limit=$(PNR_MAX_CELLS) '$$NF == "cells" {cells = $$1} \
	  END {if (cells == "") {print "pnr-$*: no cell count in the synthesis report"; exit 1} \
	  print "pnr-$* cells=" cells; if (cells > limit) {print "pnr-$*: over " limit " cells"; exit 1}}' \
	  $(PNR_WORK)/$*/reports/asap7/*/base/synth_stat.txt
	$(PNR_FLOW) >> $(PNR_WORK)/$*/flow.log 2>&1 || { tail -20 $(PNR_WORK)/$*/flow.log; exit 1; }
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl > $(PNR_WORK)/$*/check.log 2>&1; \
	  status=$$?; grep '^pnr-check' $(PNR_WORK)/$*/check.log; \
	  [ $$status -eq 0 ] && grep -q '^pnr-check: pass' $(PNR_WORK)/$*/check.log
	$(if $(filter $*,$(PNR_BLOCK_UNITS)),for corner in WC BC; do \
	  $(PNR_FLOW) CORNERS=$$corner generate_abstract >> $(PNR_WORK)/$*/flow.log 2>&1 || \
	  { tail -20 $(PNR_WORK)/$*/flow.log; exit 1; }; done)
