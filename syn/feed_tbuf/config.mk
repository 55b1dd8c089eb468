MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_feed_tbuf
export DESIGN_NICKNAME = mar_feed_tbuf
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_feed_tbuf.sv)
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
