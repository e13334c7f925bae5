# =============================================================================
# config.mk : shootdown ring layout at 4 cores and 1 slice
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# At 16 cores and 4 slices the detailed router outgrew the shared machine
# (9.3 GB a quarter into its first pass), so the ring is laid out at the small
# build's size, six nodes in three stages.
export DESIGN_NAME        = sst_shootdown_ring
export DESIGN_NICKNAME    = ring
export VERILOG_TOP_PARAMS = N_CORES 4 N_SLICES 1
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The ring has 1,241 signal pins at this size, a message bus to every node.
# The die is set by its edge, and the pins fill about half of the 2,436
# positions that the pin placer finds two tracks apart.
export DIE_AREA           = 0 0 60 60
export CORE_AREA          = 2 2 58 58
