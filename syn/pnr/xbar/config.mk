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
# lanes for every L1, so the die is set by its edge, not its cells. The pin
# placer keeps two tracks between pins on a layer: 10.4 pins per micron of
# edge on M4 and M5 (48 nm pitch) and 7.8 on M6 and M7 (64 nm). With M4 and
# M6 on the left and right edges and M5 and M7 on the top and bottom, this
# die has 10,812 positions, 69 % used. The first run had M4 and M5 only on a
# 200 um die, 91 % used, and its detailed routing outgrew the machine.
#
# Every input-to-output path needs about 110 ps at BC for the port minimum
# delays, and hold buffers give most of it, about 3,500 of them. On a 140 um
# die the CTS repair stopped at its buffer limit (20 % of the instances)
# short of the 10 ps hold margin. The core is under 10 % filled.
export DIE_AREA           = 0 0 150 150
export CORE_AREA          = 2 2 148 148
export IO_PLACER_H        = M4 M6
export IO_PLACER_V        = M5 M7

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold buffers on the slice-to-landing select set the first run's setup miss,
# so the second to fourth runs repaired setup 40 ps past zero.

# Routed extraction takes more hold slack on the input-to-output paths than
# the repair's estimate (5.6 ps short at BC with a 10 ps margin, 1.0 ps with
# 20 ps), so hold is repaired 30 ps past zero. At that margin the repair
# stops at its default cap of 20 % of the instances, so the cap is raised
# to 50 % (repair_limit.tcl; at 35 % the repair met a 20 ps margin with
# 4,121 buffers), and setup is repaired 25 ps past zero to leave the
# hold repair room on the input-to-output paths.
export HOLD_SLACK_MARGIN    = 30
export SETUP_SLACK_MARGIN   = 25
export PRE_CTS_TCL          = $(SST_ROOT)/syn/pnr/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SST_ROOT)/syn/pnr/repair_limit.tcl

# -----------------------------------------------------------------------------
# Placement
# -----------------------------------------------------------------------------
# The core is under 10 % filled, but the cells and the hold buffers that CTS
# adds crowd towards the pins. On the 150 um die with the stock density of
# 0.6 the router's violations after three passes were almost all on M2
# (end-of-line keep-out, shorts and spacing beside the cells), so the cells
# are spread with a lower target density and padding.
export PLACE_DENSITY                      = 0.30
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = 4
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = 2

# -----------------------------------------------------------------------------
# Detailed routing
# -----------------------------------------------------------------------------
# A router pass over this die takes about 13 to 15 minutes here, so the
# router stops after 10 passes and the run ends in about three hours. A run
# that stops with violations left is a miss.
export DETAILED_ROUTE_END_ITERATION = 10
