# =============================================================================
# config.mk : AXI4 memory port layout, full size
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME        = sst_axi_port
export DESIGN_NICKNAME    = axi
export VERILOG_TOP_PARAMS = N_WALKERS 8
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
