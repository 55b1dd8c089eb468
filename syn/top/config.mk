MAR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export DESIGN_NAME = mar_top
export DESIGN_NICKNAME = mar_top
export PLATFORM = asap7

export VERILOG_FILES = $(addprefix $(MAR_ROOT)/,$(shell sed -n 's/^\(rtl\/.*\.sv\)$$/\1/p' $(MAR_ROOT)/rtl/mar.f))
export VERILOG_DEFINES = -DSYNTHESIS -DMAR_FAKERAM -DMAR_ASAP7_ICG
export SDC_FILE = $(MAR_ROOT)/syn/constraint.sdc

# scratchpad banks and descriptor buffer
MAR_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MAR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The slang frontend names every instance's module apart, so the 1,024 array cells would be
# synthesized one by one. The cell is left as a black box here and synthesized once on its own.
export SYNTH_BLACKBOXES = mar_cell
# every other module is kept, since the size estimate has no cost for the black box
export SYNTH_MINIMUM_KEEP_SIZE =
export ADDER_MAP_FILE :=

# The feed transposers (2 x 8,192 bits, 64 read ports) are register arrays with no macro
# equivalent and are built from flops on purpose.
export SYNTH_MEMORY_MAX_BITS = 16384

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2
