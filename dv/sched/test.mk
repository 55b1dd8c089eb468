SCHED_BUILD := $(BUILD)/sched
SCHED_SRCS  := rtl/mar_pkg.sv rtl/mar_ram_1r1w.sv rtl/mar_sched_queue.sv rtl/mar_sched_release.sv \
               rtl/mar_sched_first.sv rtl/mar_sched_order.sv rtl/mar_sched_decide.sv \
               rtl/mar_sched_budget.sv rtl/mar_sched.sv dv/sched/tb_mar_sched.sv

.PHONY: test-sched formal-sched formal-sched-bmc formal-sched-prove formal-sched-induct

test-sched:
	@mkdir -p $(SCHED_BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --timescale 1ns/10ps --top-module tb_mar_sched -Mdir $(SCHED_BUILD)/obj $(SCHED_SRCS)
	$(SCHED_BUILD)/obj/Vtb_mar_sched +verilator+rand+reset+2 +verilator+seed+7 +seed=7

SCHED_FORMAL_FILES := rtl/mar_pkg.sv rtl/mar_ram_1r1w.sv rtl/mar_sched_queue.sv \
                      rtl/mar_sched_release.sv rtl/mar_sched_first.sv rtl/mar_sched_order.sv \
                      rtl/mar_sched_decide.sv rtl/mar_sched_budget.sv rtl/mar_sched.sv \
                      dv/formal/sched/mar_sched_formal.sv dv/formal/sched/sched.sby

formal-sched: formal-sched-bmc formal-sched-prove

# bounded proofs, depths in sched.sby
formal-sched-bmc:
	@mkdir -p $(SCHED_BUILD)/formal
	cp $(SCHED_FORMAL_FILES) $(SCHED_BUILD)/formal/
	cd $(SCHED_BUILD)/formal && sby -f sched.sby bmc_fp bmc_rm bmc_edf

# unbounded proof, undecided within its timeout and listed as a known issue
formal-sched-prove:
	@mkdir -p $(SCHED_BUILD)/formal
	cp $(SCHED_FORMAL_FILES) $(SCHED_BUILD)/formal/
	cd $(SCHED_BUILD)/formal && sby -f sched.sby prove

# k-induction, whose step fails on a state that no reset reaches, listed as a known issue
formal-sched-induct:
	@mkdir -p $(SCHED_BUILD)/formal
	cp $(SCHED_FORMAL_FILES) $(SCHED_BUILD)/formal/
	cd $(SCHED_BUILD)/formal && sby -f sched.sby induct

UNIT_TESTS += test-sched
