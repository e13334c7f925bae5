# =============================================================================
# config.mk : L2 slice layout with its register-file macros
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# The slice has no size parameter, so it can only be laid out whole or split
# by submodule, and the specification gives no port budgets inside a slice.
# It is laid out whole, which needs the small arrays in row-wide macros first.
export DESIGN_NAME        = sst_l2_slice
export DESIGN_NICKNAME    = slice
export VERILOG_TOP_PARAMS = SLICE_ID 0
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

export ADDITIONAL_LEFS    = $(SST_MACRO_LEFS)
export ADDITIONAL_LIBS    = $(SST_MACRO_LIBS)

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 4
