ARRAY_BUILD := $(BUILD)/array
CELL_RTL    := rtl/mar_pkg.sv rtl/mar_fp8_mul.sv rtl/mar_cell_fp_add.sv rtl/mar_cell.sv
ARRAY_RTL   := rtl/mar_pkg.sv rtl/mar_clock_gate.sv rtl/mar_fifo.sv rtl/mar_reset_sync.sv rtl/mar_fp8_mul.sv \
               rtl/mar_cell_fp_add.sv rtl/mar_cell.sv rtl/mar_array.sv
FP_MODEL    := dv/array/mar_fp_model.c
ARRAY_RUN   := +verilator+rand+reset+2
FEED_ARRAY_RTL := rtl/mar_feed_fetch.sv rtl/mar_feed_transpose.sv rtl/mar_feed_decode.sv \
                  rtl/mar_feed_skew.sv rtl/mar_feed.sv

# run BINARY LOG SEED: print the cycle rate and fail unless the PASS line appears
define array_run
	@start=$$(date +%s.%N); \
	$(1) $(ARRAY_RUN) +verilator+seed+$(3) > $(2) 2>&1; status=$$?; \
	end=$$(date +%s.%N); cat $(2); \
	cycles=$$(sed -n 's/^cycles \([0-9]*\)$$/\1/p' $(2)); \
	awk -v c="$$cycles" -v s="$$start" -v e="$$end" 'BEGIN { if (c > 0) printf "simulation speed %.0f cycles per second\n", c / (e - s) }'; \
	[ $$status -eq 0 ] && grep -q '^PASS' $(2)
endef

.PHONY: test-array test-array-cell test-array-small test-array-full test-array-feed

test-array: test-array-cell test-array-small test-array-full test-array-feed

test-array-cell:
	@mkdir -p $(ARRAY_BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --top-module tb_mar_cell -GSEED=11 --Mdir $(ARRAY_BUILD)/cell -o tb_mar_cell \
	    $(CELL_RTL) dv/array/tb_mar_cell.sv $(FP_MODEL) > $(ARRAY_BUILD)/cell_build.log
	$(call array_run,$(ARRAY_BUILD)/cell/tb_mar_cell,$(ARRAY_BUILD)/cell.log,11)

test-array-small:
	@mkdir -p $(ARRAY_BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --top-module tb_mar_array -GSMALL=1 -GSEED=21 --Mdir $(ARRAY_BUILD)/small \
	    -o tb_mar_array $(ARRAY_RTL) dv/array/tb_mar_array.sv $(FP_MODEL) > $(ARRAY_BUILD)/small_build.log
	$(call array_run,$(ARRAY_BUILD)/small/tb_mar_array,$(ARRAY_BUILD)/small.log,21)

test-array-full:
	@mkdir -p $(ARRAY_BUILD)
	MAR_OBJCACHE= $(VERILATOR_SIM) $(SIM_UNOPTIMIZED) $(SIM_SHARED_CELL) --top-module tb_mar_array \
	    -GSEED=1 --Mdir $(ARRAY_BUILD)/full -o tb_mar_array $(ARRAY_RTL) dv/array/tb_mar_array.sv \
	    $(FP_MODEL) > $(ARRAY_BUILD)/full_build.log
	$(call array_run,$(ARRAY_BUILD)/full/tb_mar_array,$(ARRAY_BUILD)/full.log,1)

# feed and array together, from a reset held since power-on with the quadrants switched off
test-array-feed:
	@mkdir -p $(ARRAY_BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --top-module tb_mar_feed_array -GSMALL=1 -GSEED=5 --Mdir $(ARRAY_BUILD)/feed \
	    -o tb_mar_feed_array $(ARRAY_RTL) $(FEED_ARRAY_RTL) dv/array/tb_mar_feed_array.sv $(FP_MODEL) \
	    > $(ARRAY_BUILD)/feed_build.log
	$(call array_run,$(ARRAY_BUILD)/feed/tb_mar_feed_array,$(ARRAY_BUILD)/feed.log,5)

UNIT_TESTS += test-array
