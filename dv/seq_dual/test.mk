SEQ_DUAL_BUILD := $(BUILD)/seq_dual
SEQ_DUAL_SRCS  := rtl/mar_pkg.sv rtl/mar_seq_pkg.sv rtl/mar_fifo.sv rtl/mar_seq_loop.sv \
                  rtl/mar_seq_queue.sv rtl/mar_seq_track.sv rtl/mar_seq_load.sv rtl/mar_seq_walk.sv \
                  rtl/mar_seq_inflight.sv rtl/mar_seq_issue.sv rtl/mar_seq_out.sv \
                  rtl/mar_seq_setup.sv rtl/mar_seq.sv rtl/mar_seq_dual.sv \
                  dv/seq/tb_mar_seq_pkg.sv dv/seq_dual/tb_mar_seq_dual.sv

.PHONY: test-seq-dual
# Seed 17 is the first run, and seeds 1 and 2 stalled once after a dropped standby.
SEQ_DUAL_SEEDS := 17 1 2
# A failing seed passes as XFAIL only when test-seq-dual is listed in dv/xfail.txt, the run
# ends on the testbench's error summary and every failure line matches a listed symptom.
test-seq-dual: $(SEQ_DUAL_BUILD)/Vtb_mar_seq_dual
	@for seed in $(SEQ_DUAL_SEEDS); do \
	  log=$(SEQ_DUAL_BUILD)/run_$$seed.log; \
	  $(SEQ_DUAL_BUILD)/Vtb_mar_seq_dual +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $$log 2>&1; status=$$?; echo "seed $$seed"; cat $$log; \
	  $(PYTHON) dv/xfail.py --list dv/xfail.txt --name test-seq-dual --status $$status \
	    --end 'tb_mar_seq_dual\.sv:[0-9]+: .*: FAIL: [0-9]+ errors$$' $$log || exit 1; \
	done

$(SEQ_DUAL_BUILD)/Vtb_mar_seq_dual: $(SEQ_DUAL_SRCS) dv/seq_dual/test.mk
	@mkdir -p $(SEQ_DUAL_BUILD)
	$(VERILATOR_SIM) --top-module tb_mar_seq_dual -Mdir $(SEQ_DUAL_BUILD) -o Vtb_mar_seq_dual \
	  $(SEQ_DUAL_SRCS)

UNIT_TESTS += test-seq-dual
