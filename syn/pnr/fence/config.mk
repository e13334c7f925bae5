# =============================================================================
# config.mk : fence descriptor table of an L1 pair, full size
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

export DESIGN_NAME        = sst_fence_table
export DESIGN_NICKNAME    = fence
export VERILOG_TOP_PARAMS =
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
# The table has about 1,800 signal pins, sixteen descriptors out and one
# message in, so its die is set by the edge, as for the ring and the
# crossbar. With M4 and M6 on the left and right edges and M5 and M7 on the
# top and bottom, this die has about 4,300 pin positions.
export DIE_AREA           = 0 0 60 60
export CORE_AREA          = 2 2 58 58
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Every descriptor flop takes its data straight from the message input, and
# the arrival bits are decoded from it, so about 2,700 endpoints need hold
# buffers for the 1.5 % input minimum and the skew allowance. The CTS repair
# stopped at its default cap of 2,252 buffers, so the cap is raised.
export PRE_CTS_TCL          = $(SST_ROOT)/syn/pnr/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SST_ROOT)/syn/pnr/repair_limit.tcl
