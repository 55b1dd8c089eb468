FEED_BUILD := $(BUILD)/feed
FEED_SRCS  := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_feed_fetch.sv rtl/mar_feed_transpose.sv \
              rtl/mar_feed_decode.sv rtl/mar_feed_skew.sv rtl/mar_feed.sv dv/feed/tb_feed.sv
FEED_SEEDS := 1 2 3

.PHONY: test-feed
test-feed:
	@mkdir -p $(FEED_BUILD)
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_feed -Mdir $(FEED_BUILD)/full -o tb_feed $(FEED_SRCS)
	$(VERILATOR_SIM) --timescale 1ns/1ps --top-module tb_feed -DFEED_SMALL -Mdir $(FEED_BUILD)/small -o tb_feed \
	    $(FEED_SRCS)
	@for seed in $(FEED_SEEDS); do \
	    $(FEED_BUILD)/full/tb_feed +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; \
	    $(FEED_BUILD)/small/tb_feed +verilator+seed+$$seed +verilator+rand+reset+2 || exit 1; \
	done

UNIT_TESTS += test-feed
