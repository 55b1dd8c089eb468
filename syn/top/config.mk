MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_top
export DESIGN_NICKNAME = mar_top
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MAR_ROOT)/rtl/mar.f))
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_FAKERAM -DMAR_ASAP7_ICG
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

# the macros of the unit sources, which the frontend reads as black boxes
MAR_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Every unit is synthesized on its own with the settings in syn/<unit>, and the timing run links
# those netlists under this one. A single Yosys run over the whole engine was stopped after an
# hour in its whole-design passes, before cell mapping, at over 5 GB.
export SYNTH_CANONICALIZE_TCL = $(MAR_ROOT)/syn/top/canonicalize.tcl
# units and the larger modules of the others, which are not elaborated here
export SYNTH_BLACKBOXES = mar_sched mar_cmd mar_seq_dual mar_array mar_pwr mar_regs_stat \
                          mar_ram_sp mar_ram_1r1w mar_feed_transpose mar_feed_skew \
                          mar_feed_decode mar_post_lane mar_post_fp_lane mar_post_line_buf \
                          mar_post_psum
export ADDER_MAP_FILE :=

export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
