DUAL_BUILD := $(BUILD)/dual
DUAL_RTL   := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_seq_loop.sv rtl/mar_seq_track.sv \
              rtl/mar_seq_load.sv rtl/mar_seq_queue.sv rtl/mar_seq_issue.sv rtl/mar_seq_out.sv \
              rtl/mar_seq.sv rtl/mar_seq_dual.sv
DUAL_SRCS  := $(DUAL_RTL) dv/dual/tb_mar_seq_dual.sv

.PHONY: test-dual
test-dual: $(DUAL_BUILD)/Vtb_mar_seq_dual
	$(DUAL_BUILD)/Vtb_mar_seq_dual +verilator+rand+reset+2 +verilator+seed+5

$(DUAL_BUILD)/Vtb_mar_seq_dual: $(DUAL_SRCS) dv/dual/test.mk
	@mkdir -p $(DUAL_BUILD)
	$(VERILATOR_SIM) --top-module tb_mar_seq_dual -Mdir $(DUAL_BUILD) -o Vtb_mar_seq_dual $(DUAL_SRCS)

UNIT_TESTS += test-dual
