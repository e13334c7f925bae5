# =============================================================================
# config.mk : request crossbar layout at 4 cores and 1 slice
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# About 145,000 cells at 16 cores and 4 slices, so the crossbar is laid out
# at the small build's size, one request lane of eight L1s.
export DESIGN_NAME        = sst_xbar
export DESIGN_NICKNAME    = xbar
export VERILOG_TOP_PARAMS = N_CORES 4 N_SLICES 1
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
