MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_seq
export DESIGN_NICKNAME = mar_seq
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_seq_pkg.sv mar_fifo.sv mar_seq_loop.sv \
                       mar_seq_queue.sv mar_seq_track.sv mar_seq_load.sv mar_seq_walk.sv mar_seq_inflight.sv \
                       mar_seq_issue.sv mar_seq_out.sv mar_seq_setup.sv mar_seq.sv)
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
