MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_cell
export DESIGN_NICKNAME = mar_cell
export PLATFORM = asap7

export VERILOG_FILES = $(MAR_ROOT)/rtl/mar_pkg.sv \
                       $(MAR_ROOT)/rtl/mar_clock_gate.sv \
                       $(MAR_ROOT)/rtl/mar_fp8_mul.sv \
                       $(MAR_ROOT)/rtl/mar_cell_fp_add.sv \
                       $(MAR_ROOT)/rtl/mar_cell.sv
export VERILOG_DEFINES = -DMAR_ASAP7_ICG -DSYNTHESIS
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
