MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_sched
export DESIGN_NICKNAME = mar_sched
export PLATFORM = asap7

export VERILOG_FILES = $(MAR_ROOT)/rtl/mar_pkg.sv \
                       $(MAR_ROOT)/rtl/mar_ram_1r1w.sv \
                       $(MAR_ROOT)/rtl/mar_sched_queue.sv \
                       $(MAR_ROOT)/rtl/mar_sched_release.sv \
                       $(MAR_ROOT)/rtl/mar_sched_first.sv \
                       $(MAR_ROOT)/rtl/mar_sched_order.sv \
                       $(MAR_ROOT)/rtl/mar_sched_decide.sv \
                       $(MAR_ROOT)/rtl/mar_sched_budget.sv \
                       $(MAR_ROOT)/rtl/mar_sched.sv
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
