# =============================================================================
# config.mk : walker pool layout at 2 walkers and 1 slice
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# About 187,000 cells at 8 walkers and 4 slices, so the pool is laid out at
# the small build's size. The three walk caches keep their full entry counts.
export DESIGN_NAME        = sst_walker_pool
export DESIGN_NICKNAME    = pool
export VERILOG_TOP_PARAMS = N_SLICES 1 N_WALKERS 2
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
