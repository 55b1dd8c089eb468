CMD_BUILD := $(BUILD)/cmd
CMD_RTL   := rtl/mar_pkg.sv rtl/mar_cmd_pkg.sv rtl/mar_fifo.sv rtl/mar_ram_1r1w.sv \
             rtl/mar_cmd_arbiter.sv rtl/mar_cmd_dma.sv rtl/mar_cmd_decode.sv rtl/mar_cmd_issue.sv \
             rtl/mar_cmd_port.sv rtl/mar_cmd_sem.sv rtl/mar_cmd_wait.sv rtl/mar_cmd_mark.sv \
             rtl/mar_cmd.sv
CMD_SEEDS := 1 2 3

.PHONY: test-cmd formal-cmd
test-cmd:
	@mkdir -p $(CMD_BUILD)
	$(VERILATOR_SIM) $(SIM_UNOPTIMIZED) --top-module tb_mar_cmd -Mdir $(CMD_BUILD)/obj -o tb_mar_cmd \
	    $(CMD_RTL) dv/cmd/tb_mar_cmd.sv
	@for seed in $(CMD_SEEDS); do \
	  log=$(CMD_BUILD)/seed$$seed.log; \
	  $(CMD_BUILD)/obj/tb_mar_cmd +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    > $$log 2>&1; rc=$$?; cat $$log; \
	  if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log; then echo "FAIL test-cmd seed $$seed"; exit 1; fi; \
	done

formal-cmd:
	@mkdir -p $(CMD_BUILD)/formal
	sby -f -d $(CMD_BUILD)/formal/prove dv/formal/cmd/mar_cmd.sby prove
	sby -f -d $(CMD_BUILD)/formal/bounded dv/formal/cmd/mar_cmd.sby bounded

UNIT_TESTS += test-cmd
