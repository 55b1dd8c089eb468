SPAD_BUILD := $(BUILD)/spad
SPAD_SRCS  := rtl/mar_pkg.sv rtl/mar_ram_sp.sv rtl/mar_spad.sv dv/spad/tb_mar_spad.sv
SPAD_SEEDS := 11 29

.PHONY: test-spad
UNIT_TESTS += test-spad

test-spad:
	@mkdir -p $(SPAD_BUILD)
	$(VERILATOR_SIM) --Mdir $(SPAD_BUILD)/obj --top-module tb_mar_spad -o tb_mar_spad $(SPAD_SRCS)
	@for seed in $(SPAD_SEEDS); do \
	  echo "seed $$seed"; \
	  $(SPAD_BUILD)/obj/tb_mar_spad +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed || exit 1; \
	done
