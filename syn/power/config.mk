MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
POWER_DIM ?= 8

export DESIGN_NAME = mar_array_power
export DESIGN_NICKNAME = mar_array_power
export PLATFORM = asap7

export VERILOG_FILES = $(MAR_ROOT)/rtl/mar_pkg.sv \
                       $(MAR_ROOT)/rtl/mar_clock_gate.sv \
                       $(MAR_ROOT)/rtl/mar_fifo.sv \
                       $(MAR_ROOT)/rtl/mar_reset_sync.sv \
                       $(MAR_ROOT)/rtl/mar_fp8_mul.sv \
                       $(MAR_ROOT)/rtl/mar_cell_fp_add.sv \
                       $(MAR_ROOT)/rtl/mar_cell.sv \
                       $(MAR_ROOT)/rtl/mar_array.sv \
                       $(MAR_ROOT)/dv/power/mar_array_power.sv
export VERILOG_DEFINES = -DMAR_ASAP7_ICG -DSYNTHESIS -DMAR_POWER_DIM=$(POWER_DIM)
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The slang frontend names every instance's module apart, so the array cells would be synthesized
# one by one. The cell is left as a black box and synthesized once on its own.
export SYNTH_BLACKBOXES = mar_cell
export SYNTH_MINIMUM_KEEP_SIZE =
export ADDER_MAP_FILE :=

# power is read at the typical corner
export CORNER = TC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
