SEQ_BUILD := $(BUILD)/seq
SEQ_SRCS  := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_seq_loop.sv rtl/mar_seq_track.sv \
             rtl/mar_seq_load.sv rtl/mar_seq_queue.sv rtl/mar_seq_issue.sv rtl/mar_seq_out.sv rtl/mar_seq.sv \
             dv/seq/tb_mar_seq.sv

.PHONY: test-seq
test-seq: $(SEQ_BUILD)/Vtb_mar_seq
	$(SEQ_BUILD)/Vtb_mar_seq +verilator+rand+reset+2 +verilator+seed+11

$(SEQ_BUILD)/Vtb_mar_seq: $(SEQ_SRCS) dv/seq/test.mk
	@mkdir -p $(SEQ_BUILD)
	$(VERILATOR_SIM) --top-module tb_mar_seq -Mdir $(SEQ_BUILD) -o Vtb_mar_seq $(SEQ_SRCS)

UNIT_TESTS += test-seq
