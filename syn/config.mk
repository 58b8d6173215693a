# ----------------------------------------------------------------------------
# config.mk : layout settings of each unit on ASAP7
# ----------------------------------------------------------------------------

# The unit is chosen by DESIGN_NAME on the make line, such as DESIGN_NAME=ksc_gate.
# PNR_NETLIST names the synthesized netlist of that unit.

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
REPO    := $(abspath $(SYN_DIR)/..)

# ============================================================================
# Design and constraints
# ============================================================================

export PLATFORM          = asap7
export DESIGN_NAME      ?= ksc_gate
export DESIGN_NICKNAME   = $(DESIGN_NAME)
export VERILOG_FILES     = $(addprefix $(REPO)/,$(filter-out $(MACRO_MODELS),$(RTL_FILES)))
export SDC_FILE          = $(SYN_DIR)/ksc_top.sdc
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)

# The largest constant table of ksc_code_build, the reliability sequence at N = 1,024,
# holds 10,240 bits
export SYNTH_MEMORY_MAX_BITS = 10240

RTL_FILES               := $(shell grep -v '^\#' $(REPO)/rtl/ksc_rtl.f)

# ============================================================================
# Soft-bit RAM macros
# ============================================================================

# The macros are cells of their Liberty and LEF, so their simulation models are not read
MACROS                   = fakeram7_256x32
MACRO_MODELS             = $(addprefix rtl/lib/macros/,$(addsuffix .sv,$(MACROS)))
export ADDITIONAL_LEFS   = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS   = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO  = 2 2
export GDS_ALLOW_EMPTY   = fake.*

# ============================================================================
# Corners
# ============================================================================

export CORNER            = WC
export CORNERS           = WC BC
export WC_LIB_FILES      = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES      = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ============================================================================
# Floorplan and placement
# ============================================================================

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The scheduler has 8,616 pins, more than the default pin spacing fits on its die edge at this
# utilisation, so its pins take every track
ifeq ($(DESIGN_NAME),ksc_sched)
export PLACE_PINS_ARGS   = -min_distance 1 -min_distance_in_tracks
endif

# Hold is repaired with room for the change from estimated to extracted wires, which
# left 4 ps of hold violation at the fast corner without it. The tool flow repairs hold and
# setup once more on extracted wires after detailed route (Tool Flow, section 2).
export HOLD_SLACK_MARGIN ?= 20
export POST_CTS_TCL      = $(SYN_DIR)/hold.tcl

# ============================================================================
# Sign-off report
# ============================================================================

export POST_FINAL_REPORT_TCL = $(SYN_DIR)/signoff.tcl
