# =============================================================================
# config.mk : shootdown ring layout, full size
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME        = sst_shootdown_ring
export DESIGN_NICKNAME    = ring
export VERILOG_TOP_PARAMS = N_CORES 16 N_SLICES 4
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The ring has over 4,000 signal pins (a message bus to every L1 pair, slice
# and the pool), so the core is sized for the pin edge rather than the cells.
export CORE_UTILIZATION   = 30
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
