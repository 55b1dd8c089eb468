REGS_BUILD := $(BUILD)/regs

.PHONY: test-regs
UNIT_TESTS += test-regs

test-regs:
	@mkdir -p $(BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --Mdir $(REGS_BUILD) --top-module tb_mar_regs -o tb_mar_regs \
	  rtl/mar_pkg.sv rtl/mar_regs_pkg.sv rtl/mar_regs_stat.sv rtl/mar_regs.sv \
	  dv/regs/tb_mar_regs.sv
	$(REGS_BUILD)/tb_mar_regs +verilator+rand+reset+2 +verilator+seed+11
