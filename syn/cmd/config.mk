MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_cmd
export DESIGN_NICKNAME = mar_cmd
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/rtl/,mar_pkg.sv mar_cmd_pkg.sv mar_ram_1r1w.sv \
                       mar_fifo.sv mar_cmd_arbiter.sv mar_cmd_decode.sv mar_cmd_dma.sv mar_cmd_issue.sv \
                       mar_cmd_port.sv mar_cmd_sem.sv mar_cmd_wait.sv mar_cmd_mark.sv mar_cmd.sv)
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_FAKERAM

# descriptor buffer
MAR_MACROS = fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 131072
export ADDER_MAP_FILE :=
export CORNER = WC

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
