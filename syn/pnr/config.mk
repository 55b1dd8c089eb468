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
