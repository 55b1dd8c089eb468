MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_array
export DESIGN_NICKNAME = mar_array
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_fifo.sv mar_clock_gate.sv mar_reset_sync.sv mar_fp8_mul.sv mar_cell_fp_add.sv mar_cell.sv mar_array.sv)
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_ASAP7_ICG
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# The cells are left as black boxes and timed from the model of the synthesized cell.
export SYNTH_BLACKBOXES = mar_cell

export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
