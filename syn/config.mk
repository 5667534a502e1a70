# ============================================================================
# config.mk : OpenROAD flow settings for every unit on ASAP7
# ============================================================================
export DESIGN_NAME          = mdc_top
export DESIGN_NICKNAME      = mdc_top
export PLATFORM             = asap7

REPO                       := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export VERILOG_FILES        = $(addprefix $(REPO)/,$(shell grep -v '^\s*//' $(REPO)/rtl/mdc.f))
export VERILOG_INCLUDE_DIRS = $(REPO)/rtl/include
export VERILOG_DEFINES      = -D MDC_RAM_MACROS
export SDC_FILE             = $(REPO)/syn/constraints.sdc

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc
export SYNTH_HIERARCHICAL   = 1
export ADDER_MAP_FILE       =

# ----------------------------------------------------------------------------
# Register-file macros and corners
# ----------------------------------------------------------------------------
export ADDITIONAL_LEFS      = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                              $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                              $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS      = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_32x46.lib \
                              $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
                              $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION     = 40
export PLACE_DENSITY        = 0.55
export MACRO_PLACE_HALO     = 2 2

# The sequencer has 1,232 pins on about 740 cells, mostly its mode-register
# table port, so its die is set by the pins. At 40% the perimeter holds 736
# pins at the flow's two-track spacing, and 12% gives it room for all of them.
ifeq ($(DESIGN_NAME),mdc_fsp_seq)
export CORE_UTILIZATION     = 12
endif

# The loop wrapper for placement timing lives under syn/, outside the design's
# file list.
ifeq ($(DESIGN_NAME),mdc_pick_loop)
export VERILOG_FILES       += $(REPO)/syn/mdc_pick_loop.v
endif

# The port delays are referred to the register clocks only after clock-tree
# synthesis (reset_timing.tcl), so timing is first repaired after global
# routing, where those delays are in force.
export SKIP_CTS_REPAIR_TIMING = 1

# Hold is repaired on global-route parasitics, and the extracted ones can move
# a path by a few picoseconds, so hold is over-fixed by 20 ps.
export HOLD_SLACK_MARGIN    = 20

# ----------------------------------------------------------------------------
# Reset timing and sign-off report
# ----------------------------------------------------------------------------
export POST_CTS_TCL          = $(REPO)/syn/reset_timing.tcl
export POST_FINAL_REPORT_TCL = $(REPO)/syn/signoff.tcl

# Hold into the register-file macros is repaired with extra margin on
# global-route parasitics, and the margin is taken off before routing
# (macro_hold.tcl).
export PRE_GLOBAL_ROUTE_TCL  = $(REPO)/syn/macro_hold.tcl
