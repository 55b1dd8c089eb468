PWR_BUILD := $(BUILD)/pwr

.PHONY: test-pwr formal-pwr
UNIT_TESTS += test-pwr

test-pwr:
	@mkdir -p $(PWR_BUILD)
	$(VERILATOR_SIM) --top-module tb_mar_pwr -GSEED=5 --Mdir $(PWR_BUILD)/sim -o tb_mar_pwr \
	    rtl/mar_pkg.sv rtl/mar_regs_pkg.sv rtl/mar_pwr.sv dv/pwr/tb_mar_pwr.sv > $(PWR_BUILD)/sim_build.log
	$(PWR_BUILD)/sim/tb_mar_pwr +verilator+rand+reset+2 +verilator+seed+5 > $(PWR_BUILD)/sim.log 2>&1; \
	    status=$$?; cat $(PWR_BUILD)/sim.log; [ $$status -eq 0 ] && grep -q '^PASS' $(PWR_BUILD)/sim.log

# unbounded proof (abc pdr) of the Q-channel and quadrant switch properties
formal-pwr:
	@mkdir -p $(PWR_BUILD)
	sby -f -d $(PWR_BUILD)/formal dv/formal/pwr/pwr.sby > $(PWR_BUILD)/formal.log 2>&1; \
	    status=$$?; tail -n 4 $(PWR_BUILD)/formal.log; \
	    [ $$status -eq 0 ] && grep -q 'DONE (PASS' $(PWR_BUILD)/formal.log
