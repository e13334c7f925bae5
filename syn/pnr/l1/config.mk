# =============================================================================
# config.mk : L1 TLB layout with 1 slice port
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# About 70,000 cells with 4 slice ports. The 48-entry array has no size
# parameter, so only the slice ports are reduced.
export DESIGN_NAME        = sst_l1_tlb
export DESIGN_NICKNAME    = l1
export VERILOG_TOP_PARAMS = L1_ID 0 N_SLICES 1
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
