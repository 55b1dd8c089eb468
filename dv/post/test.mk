POST_BUILD := $(BUILD)/post
POST_SRCS  := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_post_lane.sv rtl/mar_post.sv dv/post/tb_mar_post.sv
POST_SEEDS := 3 17

.PHONY: test-post
UNIT_TESTS += test-post

test-post:
	@mkdir -p $(POST_BUILD)
	$(VERILATOR_SIM) --Mdir $(POST_BUILD)/obj --top-module tb_mar_post -o tb_mar_post $(POST_SRCS)
	@for seed in $(POST_SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) dv/post/post_model.py --seed $$seed --out $(POST_BUILD)/vectors_$$seed.txt || exit 1; \
	  $(POST_BUILD)/obj/tb_mar_post +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +vectors=$(POST_BUILD)/vectors_$$seed.txt || exit 1; \
	done
