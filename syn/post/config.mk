MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_post
export DESIGN_NICKNAME = mar_post
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_fifo.sv mar_ram_1r1w.sv mar_fp32_add.sv mar_fp32_mul.sv mar_fp32_cvt.sv mar_post_lane.sv mar_post_fp_lane.sv mar_post_psum.sv mar_post_read.sv mar_post_line_buf.sv mar_post_write.sv mar_post_load.sv mar_post_intake.sv mar_post.sv)
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_FAKERAM

MAR_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# The 32 integer and 32 FP32 lanes are synthesized once each from syn/post_lane and
# syn/post_fp_lane. Kept as modules here, every lane's adders, multipliers and converter were
# mapped one module at a time, and the run was stopped after 58 minutes with 60 modules mapped.
export SYNTH_BLACKBOXES = mar_post_lane mar_post_fp_lane
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
