SPAD_BUILD := $(BUILD)/spad
SPAD_SRCS  := rtl/mar_pkg.sv rtl/mar_ram_sp.sv rtl/mar_spad.sv dv/spad/tb_mar_spad.sv
SPAD_SEEDS := 11 29

.PHONY: test-spad
UNIT_TESTS += test-spad

# seeds run on the flop model of the banks, and the first seed again on the macro model
test-spad:
	@mkdir -p $(SPAD_BUILD)
	$(VERILATOR_SIM) --Mdir $(SPAD_BUILD)/obj --top-module tb_mar_spad -o tb_mar_spad $(SPAD_SRCS)
	$(VERILATOR_SIM) --Mdir $(SPAD_BUILD)/macro --top-module tb_mar_spad -o tb_mar_spad \
	  +define+MAR_FAKERAM dv/ram/fakeram7_256x256.sv $(SPAD_SRCS)
	@for seed in $(SPAD_SEEDS); do \
	  echo "seed $$seed"; \
	  $(SPAD_BUILD)/obj/tb_mar_spad +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
	@echo "seed $(firstword $(SPAD_SEEDS)), macro model"
	$(SPAD_BUILD)/macro/tb_mar_spad +verilator+rand+reset+2 +verilator+seed+$(firstword $(SPAD_SEEDS)) \
	  +seed=$(firstword $(SPAD_SEEDS))
