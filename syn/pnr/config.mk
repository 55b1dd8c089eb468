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
PNR_SMALL_UNITS := sched cmd dma feed post regs spad array seq_dual dma_rd dma_wr \
                   post_lane post_write
ifneq ($(filter $(MAR_UNIT),$(PNR_SMALL_UNITS)),)
export VERILOG_TOP_PARAMS = CFG mar_pkg::MAR_CFG_SMALL
export SYNTH_BLACKBOXES =
# the small buffers map onto the smaller register-file macros
MAR_MACROS := $(sort $(MAR_MACROS) fakeregfile_32x46 fakeregfile_64x64)
endif

# Blocks are laid out on their own with the macro power grid, which stops at M5 and has its pins
# there, so their routing keeps below M6, where the parent's grid crosses them.
ifeq ($(MAR_AS_BLOCK),1)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# A parent places its blocks as macros from the abstracts that their layouts write, a LEF and
# one timing model per corner. Yosys keeps the blocks as black boxes without reading the models,
# because it refuses the parameters that the frontend leaves on the block instances, and the
# layout rule of the Makefile strips those parameters before the database step.
ifneq ($(MAR_BLOCKS),)
MAR_BLOCK_STEMS := $(foreach b,$(MAR_BLOCKS),$(shell \
  design=$$(sed -n 's/^export DESIGN_NAME = //p' $(PNR_DIR)../$(b)/config.mk) && \
  echo $(MAR_PNR_WORK)/$(b)/results/asap7/$$design/base/$$design))
MAR_BLOCK_DESIGNS := $(notdir $(MAR_BLOCK_STEMS))
MAR_TYPED_DESIGNS := $(foreach d,$(MAR_BLOCK_DESIGNS),\
  $(if $(shell grep -l 'parameter type' $(PNR_DIR)../../rtl/$(d).sv),$(d)))
export SYNTH_BLACKBOXES = $(filter-out $(MAR_TYPED_DESIGNS),$(MAR_BLOCK_DESIGNS))
export MAR_ELABORATED_BLOCKS = $(MAR_TYPED_DESIGNS)
ifneq ($(MAR_TYPED_DESIGNS),)
export MAR_UNIT_CANONICALIZE_TCL := $(SYNTH_CANONICALIZE_TCL)
export SYNTH_CANONICALIZE_TCL = $(PNR_DIR)blocks.tcl
endif
# the hierarchy pass needs a cost for every black box, which blocks do not have
export SYNTH_HIERARCHICAL = 0
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
# the ring of that grid sits outside the core
export CORE_MARGIN = 2
export ADDITIONAL_LEFS += $(addsuffix .lef,$(MAR_BLOCK_STEMS))
export ADDITIONAL_GDS = $(foreach s,$(MAR_BLOCK_STEMS),$(dir $(s))6_final.gds)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _WC.lib,$(MAR_BLOCK_STEMS))
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(addsuffix _BC.lib,$(MAR_BLOCK_STEMS))
endif

# The cells are placed in array order. Every row between them carries M1 and M2 rails joined by
# vias along their whole length, so the core is kept dense. At 40% and 55% the detailed router
# passed 10 GB before its first pass ended, at 55% with 1.9 million V1 shapes.
ifeq ($(MAR_UNIT),array)
export MACRO_PLACEMENT_TCL = $(PNR_DIR)array_macros.tcl
export CORE_UTILIZATION = 70
endif
