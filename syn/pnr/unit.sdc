# =============================================================================
# unit.sdc : constraints of a unit laid out alone
# =============================================================================

# A unit's rst_n is driven by the block's reset synchronizer flop, so its
# release is timed for recovery and removal like any flop-driven unit input.
set ::reset_release_timed 1
source $::env(SST_SDC_FILE)
port_delays in rst_n 0.30 0.015
