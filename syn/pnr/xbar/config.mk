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
# The crossbar has 7,499 signal pins at this size, a request and two response
# lanes for every L1, so the die is set by its edge. The pin placer puts
# about 10 pins on each micron of edge two tracks apart.
export DIE_AREA           = 0 0 200 200
export CORE_AREA          = 2 2 198 198
