# DESIGN
export PLATFORM = asap7
export DESIGN_NAME ?= bs_ldpc_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

REPO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MACRO_NAMES := $(sort $(basename $(notdir $(wildcard $(REPO_ROOT)/rtl/macros/fake*.sv))))

# NETLIST
# Synthesis runs ahead of the flow and hands it one netlist, so the flow's own synthesis step only
# copies it. The sources are not read here.
ifeq ($(SYNTH_NETLIST_FILES),)
$(error SYNTH_NETLIST_FILES must name the synthesized netlist)
endif
export SYNTH_NETLIST_FILES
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

# Each corner is timed in its own mode, see the script. The platform sets this variable after the
# design's config, hence the override.
override export PLATFORM_TCL = $(REPO_ROOT)/syn/corner_modes.tcl

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# The slot buffer alone brings every plane of its six client ports out as pins, about 18,500 in
# all, so its die is sized for the pins rather than the cells.
ifeq ($(DESIGN_NAME),bs_slot_buffer)
export CORE_UTILIZATION = 25
endif

# The whole block at Z = 16 has about 250,000 cells. With the timing and routability passes its
# global placement had not ended after 20 minutes, and without them it takes about a minute.
# Timing is repaired after placement and again after the clock tree.
ifeq ($(DESIGN_NAME),bs_ldpc_top)
export GPL_TIMING_DRIVEN = 0
export GPL_ROUTABILITY_DRIVEN = 0
endif

# The flow's own repair after the clock tree stopped at its cap of 20 % new buffers on the whole
# block, and syn/cts_repair.tcl then repaired hold and setup again, so only the hook's pass runs.
ifeq ($(DESIGN_NAME),bs_ldpc_top)
export SKIP_CTS_REPAIR_TIMING = 1
endif

# A 5 um halo gives the pin edges of the macros wide channels on the whole block. With 2 um the
# macros stood about 2.4 um apart.
ifeq ($(DESIGN_NAME),bs_ldpc_top)
export MACRO_PLACE_HALO = 5 5
endif

# One 1R1W RAM wrapper at the size of the decoder's APP RAM at Z = 16 (96 x 144, four register-file
# macros of 128 x 64) is laid out on its own to find settings under which these macros route.
ifeq ($(DESIGN_NAME),bs_ram_1r1w)
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 5 5
endif

# Every register-file macro gets a strip without M5 along its pin edge, see the script.
export POST_MACRO_PLACE_TCL = $(REPO_ROOT)/syn/macro_pin_access.tcl

# CLOCK TREE
export POST_CTS_TCL = $(REPO_ROOT)/syn/cts_repair.tcl

# CHECKS
# The hook reports each corner's slack and its pins over their transition or capacitance limit, the
# unrouted nets and the router's DRC count after the final extraction.
export POST_FINAL_REPORT_TCL = $(REPO_ROOT)/syn/final_checks.tcl
