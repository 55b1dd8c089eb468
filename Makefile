BUILD    ?= build
VERILATOR ?= verilator
SLANG    ?= slang
YOSYS    ?= yosys
PYTHON   ?= python3
JOBS     ?= $(shell nproc)

RTL_F       := rtl/mar.f
RTL_SMALL_F := rtl/mar_small.f
RTL_SRCS    := $(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(RTL_F))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall -Wpedantic rtl/lint.vlt
VERILATOR_SIM  := $(VERILATOR) --binary --timing --assert -j $(JOBS) \
                  -Wno-fatal -Wno-lint -Wno-style rtl/lint.vlt \
                  --x-assign unique --x-initial unique

UNIT_TESTS :=
TOP_TESTS  :=

.PHONY: all lint lint-full lint-small test elab clean
all: lint test elab

include $(sort $(wildcard dv/*/test.mk))

lint: lint-full lint-small

lint-full:
	$(VERILATOR_LINT) -f $(RTL_F) --top-module mar_top
	$(SLANG) -q -f $(RTL_F) --top mar_top

lint-small:
	$(VERILATOR_LINT) -f $(RTL_SMALL_F) --top-module mar_top_small
	$(SLANG) -q -f $(RTL_SMALL_F) --top mar_top_small

test: $(UNIT_TESTS) $(TOP_TESTS)

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

clean:
	rm -rf $(BUILD)
