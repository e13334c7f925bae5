# =============================================================================
# common.mk : stock-flow settings shared by every layout unit
# =============================================================================

SST_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

# -----------------------------------------------------------------------------
# Design sources
# -----------------------------------------------------------------------------
export PLATFORM           = asap7
export VERILOG_FILES      = $(addprefix $(SST_ROOT)/,$(shell cat $(SST_ROOT)/rtl/sst.f))
export SST_SDC_FILE       = $(SST_ROOT)/syn/sst.sdc

# The flow looks for clk_period or a literal -period, and the shared SDC sets
# the period through a variable, so ABC is given the value directly.
export ABC_CLOCK_PERIOD_IN_PS = $(shell sed -n 's/^set period *\([0-9.]*\).*/\1/p' $(SST_SDC_FILE))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
# Setup and hold are repaired and reported at the slow (WC) and fast (BC)
# corners together.
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired 10 ps past zero in the CTS and global-route steps, because
# their parasitic estimate is up to a few ps optimistic against the routed
# extraction that sign-off reads.
export HOLD_SLACK_MARGIN  = 10

# -----------------------------------------------------------------------------
# Register-file macros
# -----------------------------------------------------------------------------
SST_MACROS                = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SST_MACRO_LEFS            = $(foreach macro,$(SST_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
SST_MACRO_LIBS            = $(foreach macro,$(SST_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*
