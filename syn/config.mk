# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= bs_ldpc_decoder
export DESIGN_NICKNAME = $(DESIGN_NAME)

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MACRO_NAMES := $(sort $(basename $(notdir $(wildcard $(REPO_ROOT)/rtl/macros/fake*.sv))))

# Sources come from the unit's file list without the bound checkers and the macro models, which
# the flow takes from the LEF and Liberty views.
export VERILOG_FILES = $(addprefix $(REPO_ROOT)/,$(filter-out rtl/macros/% rtl/checkers/%,\
  $(shell sed -e 's://.*$$::' -e 's:\#.*$$::' $(REPO_ROOT)/rtl/$(DESIGN_NAME).f)))
export VERILOG_INCLUDE_DIRS = $(REPO_ROOT)/rtl
export SDC_FILE = $(REPO_ROOT)/syn/constraints.sdc

# MACROS
export ADDITIONAL_LEFS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lef/$(name).lef)
export ADDITIONAL_LIBS = $(foreach name,$(MACRO_NAMES),$(PLATFORM_DIR)/lib/NLDM/$(name).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export SYNTH_HIERARCHICAL = 1
