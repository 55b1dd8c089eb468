POST_BUILD := $(BUILD)/post
POST_SRCS  := rtl/mar_pkg.sv rtl/mar_fifo.sv rtl/mar_ram_1r1w.sv rtl/mar_post_lane.sv \
              rtl/mar_fp32_add.sv rtl/mar_fp32_mul.sv rtl/mar_fp32_cvt.sv rtl/mar_post_fp_lane.sv \
              rtl/mar_post_psum.sv rtl/mar_post_read.sv rtl/mar_post_line_buf.sv \
              rtl/mar_post_write.sv rtl/mar_post_load.sv rtl/mar_post_intake.sv rtl/mar_post.sv \
              dv/post/tb_mar_post.sv
FP32_SRCS  := rtl/mar_pkg.sv rtl/mar_fp32_add.sv rtl/mar_fp32_mul.sv rtl/mar_fp32_cvt.sv \
              dv/post/tb_mar_fp32.sv
POST_SEEDS := 3 17
POST_MACRO_SEED := 17
POST_MACROS := dv/ram/fakeregfile_model.sv dv/ram/fakeregfile_32x46.sv

.PHONY: test-post test-fp32
UNIT_TESTS += test-post

test-fp32:
	@mkdir -p $(POST_BUILD)
	$(VERILATOR_SIM) --Mdir $(POST_BUILD)/fp32 --top-module tb_mar_fp32 -o tb_mar_fp32 $(FP32_SRCS)
	@for seed in $(POST_SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) dv/post/fp32_vectors.py --seed $$seed --count 100000 \
	    --out $(POST_BUILD)/fp32_$$seed.txt || exit 1; \
	  $(POST_BUILD)/fp32/tb_mar_fp32 +vectors=$(POST_BUILD)/fp32_$$seed.txt || exit 1; \
	done

test-post: test-fp32
	@mkdir -p $(POST_BUILD)
	$(VERILATOR_SIM) --Mdir $(POST_BUILD)/obj --top-module tb_mar_post -o tb_mar_post $(POST_SRCS)
	@for seed in $(POST_SEEDS); do \
	  echo "seed $$seed"; \
	  $(PYTHON) dv/post/post_model.py --seed $$seed --out $(POST_BUILD)/vectors_$$seed.txt || exit 1; \
	  $(POST_BUILD)/obj/tb_mar_post +verilator+rand+reset+2 +verilator+seed+$$seed +seed=$$seed \
	    +vectors=$(POST_BUILD)/vectors_$$seed.txt || exit 1; \
	done
	@echo "seed $(POST_MACRO_SEED) on the register file macro models"
	$(VERILATOR_SIM) --Mdir $(POST_BUILD)/macros --top-module tb_mar_post -o tb_mar_post \
	  +define+MAR_FAKERAM $(POST_MACROS) $(POST_SRCS)
	$(POST_BUILD)/macros/tb_mar_post +verilator+rand+reset+2 +verilator+seed+$(POST_MACRO_SEED) \
	  +seed=$(POST_MACRO_SEED) +vectors=$(POST_BUILD)/vectors_$(POST_MACRO_SEED).txt
