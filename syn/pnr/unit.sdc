# =============================================================================
# unit.sdc : constraints of a unit laid out alone
# =============================================================================

# A unit's rst_n is driven by the block's reset synchronizer flop, so its
# release is timed for recovery and removal like any flop-driven unit input.
set ::reset_release_timed 1

# -----------------------------------------------------------------------------
# Port clock reference
# -----------------------------------------------------------------------------
# Inside the block every port is driven or received by a flop on the same
# clock tree, so port delays start from the clock arrival at one of the
# unit's own flops rather than at the clk port. After CTS that arrival is the
# reference flop's insertion delay at each corner, and before CTS it is the
# ideal clock. The 75 ps allowance stands for any other flop of the tree,
# which may be clocked earlier or later than the reference.
set register_clock_pins {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clock_pins [get_full_name $pin]
}
set ::port_reference_pin  [get_pins [lindex [lsort $register_clock_pins] 0]]
set ::port_skew_allowance 75.0

source $::env(SST_SDC_FILE)
port_delays in rst_n 0.30 0.015
