# =============================================================================
# sst.sdc : Seedsnipe-TLB clock and port constraints
# =============================================================================

# ASAP7 libraries count time in picoseconds and load in femtofarads
set period 2500

# -----------------------------------------------------------------------------
# Clock and reset
# -----------------------------------------------------------------------------
create_clock -name clk -period $period [get_ports clk]

# Reset assertion is asynchronous and its release is synchronized inside the
# block, so the port carries no input delay and no timed path.
set_false_path -from [get_ports rst_n]

proc port_delays {direction pattern share} {
  set ports [get_ports -quiet -filter "direction == ${direction}put" $pattern]
  if {[llength $ports] == 0} {
    return
  }
  if {$direction eq "in"} {
    set_input_delay -clock clk [expr {$share * $::period}] $ports
  } else {
    set_output_delay -clock clk [expr {$share * $::period}] $ports
  }
}

# -----------------------------------------------------------------------------
# Block ports
# -----------------------------------------------------------------------------
# lookup and fence channels
port_delays in  core_*     0.30
port_delays out *_core_*   0.30

# AXI4 master and APB4 slave
port_delays in  m_axi_*    0.50
port_delays out m_axi_*    0.50
port_delays in  s_apb_*    0.50
port_delays out s_apb_*    0.50

port_delays out fault_irq  0.50

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# Ports between units exist only when one unit is timed alone. Each side of
# such a port gets half the period, because the block specification gives
# them no budget of their own.
port_delays in  xbar_*     0.50
port_delays out *_xbar_*   0.50
port_delays in  ring_*     0.50
port_delays in  cfg*       0.50

# -----------------------------------------------------------------------------
# Port environment
# -----------------------------------------------------------------------------
# outputs load about four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
