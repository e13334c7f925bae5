# =============================================================================
# config.mk : walker pool layout at 2 walkers and 1 slice
# =============================================================================

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk

# About 187,000 cells at 8 walkers and 4 slices, and still about 170,000 at
# the small build's 2 walkers and 1 slice, because the three walk caches make
# up most of it. The pool is therefore laid out at the small build's size
# with walk caches of 8, 8 and 4 entries instead of 64, 64 and 32.
export DESIGN_NAME        = sst_walker_pool
export DESIGN_NICKNAME    = pool
export VERILOG_TOP_PARAMS = N_SLICES 1 N_WALKERS 2 VS_CACHE_ENTRIES 8 G_CACHE_ENTRIES 8 PTP_CACHE_ENTRIES 4
export SDC_FILE           = $(SST_ROOT)/syn/pnr/unit.sdc

# -----------------------------------------------------------------------------
# Floorplan
# -----------------------------------------------------------------------------
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold repaired 10 ps past zero came out at -4.9 ps at BC after routing (walk
# context input) and removal at -3.9 ps (arbiter reset), so hold is repaired
# 25 ps past zero.
export HOLD_SLACK_MARGIN  = 25
