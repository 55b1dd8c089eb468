MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_top_small
export DESIGN_NICKNAME = mar_top_small
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MAR_ROOT)/rtl/mar.f)) \
                       $(MAR_ROOT)/rtl/mar_top_small.sv
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_FAKERAM -DMAR_ASAP7_ICG
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

# scratchpad banks, descriptor buffer and the small build's queues
MAR_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# the array cell is synthesized once on its own, as in the full-size build
export SYNTH_BLACKBOXES = mar_cell
export SYNTH_MINIMUM_KEEP_SIZE =
# merges the copies of the transposer buffer select before the first check, as for the feed
export SYNTH_CANONICALIZE_TCL = $(MAR_ROOT)/syn/feed/canonicalize.tcl
export ADDER_MAP_FILE :=

# This netlist is only simulated, so abc maps it with the area script, one pass against the five
# of the delay script, to shorten the mapping of the feed transposers.
export ABC_AREA = 1
export SYNTH_MEMORY_MAX_BITS = 16384

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
