TOP_BUILD := $(BUILD)/top
TOP_SIM   := $(TOP_BUILD)/obj/Vmar_tb_top
TOP_SRCS  := dv/top/mar_tb_pkg.sv dv/top/mar_tb_axi_mem.sv dv/top/mar_tb_pwr.sv dv/top/mar_tb_top.sv
TOP_CASES ?=

# every case is a make job of its own, and the three benchmarks, the largest GEMMs, start first
TOP_ALL_CASES := $(sort $(basename $(notdir $(wildcard dv/tests/cases/*.json))))
TOP_RUN_CASES := $(or $(TOP_CASES),$(filter bench_%,$(TOP_ALL_CASES)) \
                   $(filter-out bench_%,$(TOP_ALL_CASES)))
TOP_RESULTS   := $(TOP_BUILD)/results

# A single build with nothing to share, so the object cache is left out. The value-change code
# of the trace is compiled as run-once code (dv/top/verilated_trace.mk).
$(TOP_SIM): $(RTL_SRCS) $(TOP_SRCS) dv/top/mar_tb_driver.c dv/top/mar_tb_trace.vlt sw/mar_regs.h \
            dv/top/verilated_trace.mk
	@mkdir -p $(TOP_BUILD)
	MAR_OBJCACHE= $(VERILATOR_SIM) $(SIM_SHARED_CELL) --timescale 1ns/1ps --trace --trace-underscore dv/top/mar_tb_trace.vlt \
	  -MAKEFLAGS "-f $(CURDIR)/dv/top/verilated_trace.mk" \
	  -f $(RTL_F) $(TOP_SRCS) dv/top/mar_tb_driver.c \
	  -CFLAGS "-I$(CURDIR)/sw" --top-module mar_tb_top -Mdir $(TOP_BUILD)/obj -o Vmar_tb_top \
	  > $(TOP_BUILD)/build.log 2>&1 || (tail -40 $(TOP_BUILD)/build.log; exit 1)

.PHONY: test-top test-model top-sim $(addprefix top-case-,$(TOP_RUN_CASES))
top-sim: $(TOP_SIM)

# A case job records its verdict and always succeeds, so that every case runs. test-top then
# fails on any case without a PASS or XFAIL line.
$(addprefix top-case-,$(TOP_RUN_CASES)): top-case-%: $(TOP_SIM)
	@mkdir -p $(TOP_RESULTS)
	@start=$$(date +%s); \
	$(PYTHON) dv/top/run_cases.py --sim $(TOP_SIM) --cases dv/tests/cases --out $(TOP_BUILD)/cases \
	  --xfail dv/xfail.txt --jobs 1 $* > $(TOP_RESULTS)/$*.log 2>&1; \
	grep -v '^[A-Z]* test-top ' $(TOP_RESULTS)/$*.log; \
	echo "case $* ran $$(( $$(date +%s) - start )) s"

test-top: $(addprefix top-case-,$(TOP_RUN_CASES))
	@failed=0; \
	for name in $(TOP_RUN_CASES); do \
	  grep -q -E "^(PASS|XPASS|XFAIL) $$name( |:|$$)" $(TOP_RESULTS)/$$name.log || failed=$$((failed + 1)); \
	done; \
	$(PYTHON) dv/top/run_cases.py --summary --out $(TOP_RESULTS) $(TOP_RUN_CASES); \
	echo "$$( [ $$failed -eq 0 ] && echo PASS || echo FAIL) test-top cases=$(words $(TOP_RUN_CASES)) failed=$$failed"; \
	[ $$failed -eq 0 ]

test-model:
	$(PYTHON) dv/model/test_model.py

TOP_TESTS += test-top
UNIT_TESTS += test-model

# Constrained-random cases are generated from a seed into the build folder. The seeds below run
# in CI as case jobs of their own, and make regress runs SEEDS more outside CI.
RAND_BUILD     := $(TOP_BUILD)/rand
RAND_CI_SEEDS  := 10 11 112 113
WIDE_CI_SEEDS  := 3 37
RAND_CI_CASES  := $(addprefix rand_,$(RAND_CI_SEEDS)) $(addprefix wide_,$(WIDE_CI_SEEDS))
RAND_SOURCES   := dv/model/gen_random.py dv/model/mar_case.py dv/model/mar_model.py
SEEDS          ?= 200
SEED_FIRST     ?= 1
REGRESS_JOBS   ?= 3
PROFILE        ?= rand

$(RAND_BUILD)/ci/rand_%.json: $(RAND_SOURCES)
	@mkdir -p $(@D)
	@$(PYTHON) dv/model/gen_random.py --seed $* --out $(@D)

$(RAND_BUILD)/ci/wide_%.json: $(RAND_SOURCES)
	@mkdir -p $(@D)
	@$(PYTHON) dv/model/gen_random.py --wide --seed $* --out $(@D)

.PHONY: test-rand regress $(addprefix top-case-,$(RAND_CI_CASES))
$(addprefix top-case-,$(RAND_CI_CASES)): top-case-%: $(TOP_SIM) $(RAND_BUILD)/ci/%.json
	@mkdir -p $(TOP_RESULTS)
	@start=$$(date +%s); \
	$(PYTHON) dv/top/run_cases.py --sim $(TOP_SIM) --cases $(RAND_BUILD)/ci --out $(TOP_BUILD)/cases \
	  --xfail dv/xfail.txt --jobs 1 $* > $(TOP_RESULTS)/$*.log 2>&1; \
	grep -E '^(PASS|XPASS|XFAIL|FAIL) |^hits |^start_bound ' $(TOP_RESULTS)/$*.log | grep -v '^[A-Z]* test-top '; \
	echo "case $* ran $$(( $$(date +%s) - start )) s"

test-rand: $(addprefix top-case-,$(RAND_CI_CASES))
	@failed=0; \
	for name in $(RAND_CI_CASES); do \
	  grep -q -E "^(PASS|XPASS|XFAIL) $$name( |:|$$)" $(TOP_RESULTS)/$$name.log || failed=$$((failed + 1)); \
	done; \
	echo "$$( [ $$failed -eq 0 ] && echo PASS || echo FAIL) test-rand seeds=$(words $(RAND_CI_CASES)) failed=$$failed"; \
	[ $$failed -eq 0 ]

# every failing seed is printed with its reason, and the per-seed histograms stay in the log
regress: $(TOP_SIM)
	@rm -rf $(RAND_BUILD)/regress
	@mkdir -p $(RAND_BUILD)/regress
	@$(PYTHON) dv/model/gen_random.py $(if $(filter wide,$(PROFILE)),--wide) --first $(SEED_FIRST) --count $(SEEDS) \
	  --out $(RAND_BUILD)/regress/cases \
	  > $(RAND_BUILD)/regress/stimulus.log
	@$(PYTHON) dv/top/run_cases.py --sim $(TOP_SIM) --cases $(RAND_BUILD)/regress/cases \
	  --out $(RAND_BUILD)/regress/out --xfail dv/xfail.txt --jobs $(REGRESS_JOBS) \
	  > $(RAND_BUILD)/regress/run.log 2>&1; \
	status=$$?; \
	grep -E '^(FAIL|XFAIL|XPASS) $(PROFILE)_' $(RAND_BUILD)/regress/run.log; \
	tail -1 $(RAND_BUILD)/regress/run.log | sed 's/test-top cases=/regress seeds=/'; \
	exit $$status

TOP_TESTS += test-rand

# The small configuration (mar_top_small) on the same testbench, with cases of its own that the
# case generators write into dv/tests/cases_small.
TOP_SMALL_BUILD   := $(BUILD)/top_small
TOP_SMALL_SIM     := $(TOP_SMALL_BUILD)/obj/Vmar_tb_top
TOP_SMALL_CASES   := $(sort $(basename $(notdir $(wildcard dv/tests/cases_small/*.json))))
TOP_SMALL_RESULTS := $(TOP_SMALL_BUILD)/results

$(TOP_SMALL_SIM): $(RTL_SRCS) rtl/mar_top_small.sv $(TOP_SRCS) dv/top/mar_tb_driver.c \
                  dv/top/mar_tb_trace.vlt sw/mar_regs.h dv/top/verilated_trace.mk
	@mkdir -p $(TOP_SMALL_BUILD)
	MAR_OBJCACHE= $(VERILATOR_SIM) --timescale 1ns/1ps --trace --trace-underscore dv/top/mar_tb_trace.vlt \
	  -MAKEFLAGS "-f $(CURDIR)/dv/top/verilated_trace.mk" -DMAR_TB_SMALL \
	  -f $(RTL_SMALL_F) $(TOP_SRCS) dv/top/mar_tb_driver.c \
	  -CFLAGS "-I$(CURDIR)/sw" --top-module mar_tb_top -Mdir $(TOP_SMALL_BUILD)/obj -o Vmar_tb_top \
	  > $(TOP_SMALL_BUILD)/build.log 2>&1 || (tail -40 $(TOP_SMALL_BUILD)/build.log; exit 1)

.PHONY: test-top-small top-small-sim $(addprefix top-small-case-,$(TOP_SMALL_CASES))
top-small-sim: $(TOP_SMALL_SIM)

$(addprefix top-small-case-,$(TOP_SMALL_CASES)): top-small-case-%: $(TOP_SMALL_SIM)
	@mkdir -p $(TOP_SMALL_RESULTS)
	@start=$$(date +%s); \
	$(PYTHON) dv/top/run_cases.py --sim $(TOP_SMALL_SIM) --cases dv/tests/cases_small \
	  --out $(TOP_SMALL_BUILD)/cases --xfail dv/xfail.txt --jobs 1 $* > $(TOP_SMALL_RESULTS)/$*.log 2>&1; \
	grep -v '^[A-Z]* test-top ' $(TOP_SMALL_RESULTS)/$*.log; \
	echo "case $* ran $$(( $$(date +%s) - start )) s"

test-top-small: $(addprefix top-small-case-,$(TOP_SMALL_CASES))
	@failed=0; \
	for name in $(TOP_SMALL_CASES); do \
	  grep -q -E "^(PASS|XPASS|XFAIL) $$name( |:|$$)" $(TOP_SMALL_RESULTS)/$$name.log || failed=$$((failed + 1)); \
	done; \
	echo "$$( [ $$failed -eq 0 ] && echo PASS || echo FAIL) test-top-small cases=$(words $(TOP_SMALL_CASES)) failed=$$failed"; \
	[ $$failed -eq 0 ]

TOP_TESTS += test-top-small
