COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_DATA  := $(abspath $(COVERAGE_BUILD))/data
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_SIM   := $(VERILATOR_SIM) $(COVERAGE_FLAGS) -CFLAGS -DVL_USER_FINISH \
                  $(CURDIR)/dv/coverage/mar_cov_finish.cpp

# every unit's own test target, and the top-level cases unless COVERAGE_TOP=0
COVERAGE_TOP   ?= 1
COVERAGE_DEFINED := $(shell sed -n 's/^\(test-[a-z]*\):.*/\1/p' dv/*/test.mk)
COVERAGE_UNITS := $(filter $(COVERAGE_DEFINED),$(patsubst dv/%/test.mk,test-%,$(wildcard dv/*/test.mk)))
COVERAGE_TESTS ?= $(filter-out $(if $(filter 1,$(COVERAGE_TOP)),,test-top),$(COVERAGE_UNITS))

.PHONY: coverage

coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_BUILD)/annotate $(COVERAGE_BUILD)/points.dat \
	  $(COVERAGE_BUILD)/merged.dat
	@mkdir -p $(COVERAGE_DATA)
	@start=$$(date +%s); status=0; \
	echo "coverage: every point of the shipped design"; \
	$(VERILATOR_SIM) $(COVERAGE_FLAGS) -f $(RTL_SMALL_F) dv/coverage/mar_cov_points.sv \
	  --top-module mar_cov_points \
	  -Mdir $(COVERAGE_BUILD)/points -o mar_points > $(COVERAGE_BUILD)/points.log 2>&1 \
	  && $(COVERAGE_BUILD)/points/mar_points +verilator+coverage+file+$(COVERAGE_BUILD)/points.dat \
	  >> $(COVERAGE_BUILD)/points.log 2>&1 \
	  || { tail -20 $(COVERAGE_BUILD)/points.log; status=1; }; \
	for test in $(COVERAGE_TESTS); do \
	  log=$(COVERAGE_BUILD)/$$test.log; \
	  MAR_COVERAGE_DIR=$(COVERAGE_DATA) $(MAKE) --no-print-directory $$test \
	    BUILD=$(COVERAGE_BUILD) VERILATOR_SIM="$(COVERAGE_SIM)" > $$log 2>&1; \
	  if [ $$? -eq 0 ]; then echo "coverage: $$test passed"; \
	  else tail -20 $$log; echo "coverage: $$test FAILED, see $$log"; status=1; fi; \
	done; \
	verilator_coverage --write $(COVERAGE_BUILD)/merged.dat $(COVERAGE_DATA)/*.dat || status=1; \
	verilator_coverage --annotate $(COVERAGE_BUILD)/annotate --annotate-min 1 \
	  $(COVERAGE_BUILD)/merged.dat > /dev/null || status=1; \
	$(PYTHON) dv/coverage/mar_coverage.py --data $(COVERAGE_BUILD)/merged.dat \
	  --points $(COVERAGE_BUILD)/points.dat \
	  --exclusions dv/coverage/exclusions --plan doc/verification.rst \
	  --top-log $(if $(filter test-top,$(COVERAGE_TESTS)),$(COVERAGE_BUILD)/test-top.log,none) \
	  --uncovered $(COVERAGE_BUILD)/uncovered.txt || status=1; \
	echo "coverage: runtime $$(( $$(date +%s) - start )) s"; \
	exit $$status
