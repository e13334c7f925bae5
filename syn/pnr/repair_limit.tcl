# =============================================================================
# repair_limit.tcl : larger hold-buffer allowance for the repair steps
# =============================================================================

# A unit whose inputs reach its flops or outputs through little logic needs
# up to about 110 ps of hold delay per path at BC for the port minimum
# delays, so its hold repair needs more buffers than the default cap of 20 %
# of the instances. The cap is raised to 50 % for the CTS and global-route
# repairs.
rename repair_timing repair_timing_stock

proc repair_timing { args } {
  repair_timing_stock -max_buffer_percent 50 {*}$args
}
