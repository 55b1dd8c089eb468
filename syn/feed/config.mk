MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_feed
export DESIGN_NICKNAME = mar_feed
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_fifo.sv mar_feed_decode.sv mar_feed_fetch.sv mar_feed_transpose.sv mar_feed_skew.sv mar_feed.sv)
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(MAR_ROOT)/syn/feed/canonicalize.tcl

# The transposers are register arrays with 64 read ports and are built from flops on purpose.
export SYNTH_MEMORY_MAX_BITS = 16384
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
