TOP_BUILD := $(BUILD)/top
TOP_SIM   := $(TOP_BUILD)/obj/Vmar_tb_top
TOP_SRCS  := dv/top/mar_tb_pkg.sv dv/top/mar_tb_axi_mem.sv dv/top/mar_tb_pwr.sv dv/top/mar_tb_top.sv
TOP_CASES ?=

$(TOP_SIM): $(RTL_SRCS) $(TOP_SRCS) dv/top/mar_tb_driver.c dv/top/mar_tb_trace.vlt sw/mar_regs.h
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR_SIM) --timescale 1ns/1ps --trace --trace-underscore dv/top/mar_tb_trace.vlt \
	  -f $(RTL_F) $(TOP_SRCS) dv/top/mar_tb_driver.c \
	  -CFLAGS "-I$(CURDIR)/sw" --top-module mar_tb_top -Mdir $(TOP_BUILD)/obj -o Vmar_tb_top \
	  > $(TOP_BUILD)/build.log 2>&1 || (tail -40 $(TOP_BUILD)/build.log; exit 1)

.PHONY: test-top test-model top-sim
top-sim: $(TOP_SIM)

test-top: $(TOP_SIM)
	$(PYTHON) dv/top/run_cases.py --sim $(TOP_SIM) --cases dv/tests/cases --out $(TOP_BUILD)/cases \
	  --xfail dv/xfail.txt --jobs $(JOBS) $(TOP_CASES)

test-model:
	$(PYTHON) dv/model/test_model.py

TOP_TESTS += test-top
UNIT_TESTS += test-model
