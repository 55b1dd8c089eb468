# The layout of every unit runs from this file, which reads the unit's own synthesis
# settings and adds the corners that sign-off needs.
PNR_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
MAR_UNIT ?= cell
include $(PNR_DIR)../$(MAR_UNIT)/config.mk

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Units past 40,000 cells at full size are laid out in the small configuration, the one that
# mar_top_small simulates, with every instance of the unit kept in the layout.
PNR_SMALL_UNITS := sched cmd dma feed post regs spad array seq_dual
ifneq ($(filter $(MAR_UNIT),$(PNR_SMALL_UNITS)),)
export VERILOG_TOP_PARAMS = CFG mar_pkg::MAR_CFG_SMALL
export SYNTH_BLACKBOXES =
# the small buffers map onto the smaller register-file macros
MAR_MACROS := $(sort $(MAR_MACROS) fakeregfile_32x46 fakeregfile_64x64)
endif
