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
# The ring has 4,506 signal pins (a message bus to every L1 pair, slice and
# the pool), so the die is sized for its edge rather than its cells. At 30 %
# the pin placer finds 4,072 positions two tracks apart, and 18 % gives about
# 5,200.
export CORE_UTILIZATION   = 18
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
