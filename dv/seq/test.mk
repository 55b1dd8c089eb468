SEQ_BUILD := $(BUILD)/seq
SEQ_SRCS  := rtl/mar_pkg.sv rtl/mar_seq_pkg.sv rtl/mar_fifo.sv rtl/mar_seq_loop.sv rtl/mar_seq_queue.sv \
             rtl/mar_seq_track.sv rtl/mar_seq_load.sv rtl/mar_seq_walk.sv rtl/mar_seq_inflight.sv \
             rtl/mar_seq_issue.sv rtl/mar_seq_out.sv rtl/mar_seq_setup.sv rtl/mar_seq.sv \
             dv/seq/tb_mar_seq_pkg.sv dv/seq/tb_mar_seq.sv

# every instance number of the pool, since every tag carries the instance in its top bits, and the
# small array
.PHONY: test-seq test-seq-inst0 test-seq-inst1 test-seq-inst2 test-seq-small
test-seq: test-seq-inst0 test-seq-inst1 test-seq-inst2 test-seq-small

test-seq-inst0: $(SEQ_BUILD)/inst0/Vtb_mar_seq
	$(SEQ_BUILD)/inst0/Vtb_mar_seq +verilator+rand+reset+2 +verilator+seed+11

test-seq-inst1: $(SEQ_BUILD)/inst1/Vtb_mar_seq
	$(SEQ_BUILD)/inst1/Vtb_mar_seq +verilator+rand+reset+2 +verilator+seed+12

test-seq-inst2: $(SEQ_BUILD)/inst2/Vtb_mar_seq
	$(SEQ_BUILD)/inst2/Vtb_mar_seq +verilator+rand+reset+2 +verilator+seed+14

test-seq-small: $(SEQ_BUILD)/small/Vtb_mar_seq
	$(SEQ_BUILD)/small/Vtb_mar_seq +verilator+rand+reset+2 +verilator+seed+13

$(SEQ_BUILD)/small/Vtb_mar_seq: $(SEQ_SRCS) dv/seq/test.mk
	@mkdir -p $(SEQ_BUILD)/small
	$(VERILATOR_SIM) --top-module tb_mar_seq -GSMALL=1 -Mdir $(SEQ_BUILD)/small -o Vtb_mar_seq \
	  $(SEQ_SRCS)

$(SEQ_BUILD)/inst%/Vtb_mar_seq: $(SEQ_SRCS) dv/seq/test.mk
	@mkdir -p $(SEQ_BUILD)/inst$*
	$(VERILATOR_SIM) --top-module tb_mar_seq -GINST=$* -Mdir $(SEQ_BUILD)/inst$* -o Vtb_mar_seq \
	  $(SEQ_SRCS)

UNIT_TESTS += test-seq
