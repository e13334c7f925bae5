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
# block, so the port carries no input delay and no timed path. A unit laid out
# alone sets reset_release_timed before reading this file, because its rst_n
# comes from the synchronizer flop and its release is timed.
if {![info exists ::reset_release_timed]} {
  set_false_path -from [get_ports rst_n]
}

# max_share is the fraction of the period used outside the block (setup), and
# min_share the earliest change after the edge (inputs) or the hold need of
# the receiver (outputs), both from the port budget of the interface
# specification.
#
# A unit laid out alone sets port_reference_pin and port_skew_allowance before
# reading this file. Port delays then start from the clock arrival at that
# flop pin, widened by the allowance towards the failing side of every check.
proc port_delays {direction pattern max_share min_share {widen 1}} {
  set ports [get_ports -quiet -filter "direction == ${direction}put" $pattern]
  if {[llength $ports] == 0} {
    return
  }
  set reference {}
  set allowance 0.0
  if {[info exists ::port_reference_pin]} {
    set reference [list -reference_pin $::port_reference_pin]
    if {$widen} {
      set allowance $::port_skew_allowance
    }
  }
  set max_delay [expr {$max_share * $::period + $allowance}]
  if {$direction eq "in"} {
    set_input_delay -clock clk {*}$reference -max $max_delay $ports
    set_input_delay -clock clk {*}$reference -min [expr {$min_share * $::period - $allowance}] $ports
  } else {
    set_output_delay -clock clk {*}$reference -max $max_delay $ports
    # a receiver's hold need is a negative minimum output delay
    set_output_delay -clock clk {*}$reference -min [expr {-$min_share * $::period - $allowance}] $ports
  }
}

# -----------------------------------------------------------------------------
# Unit ports
# -----------------------------------------------------------------------------
# Ports between units exist only when one unit is timed alone. The shares
# follow the unit port budget of the interface specification. A port driven
# from a flop gives its driver 30 % and its receiver 70 %. Minimum delays are
# the fastest clock-to-q of the library at the fast corner (1.5 %, about
# 38 ps) in and none out, because both sides are flops inside the block. Later commands override earlier ones on the same port, so the
# block ports are constrained after these.
port_delays in  cfg*       0.30 0.015
port_delays in  ring_*     0.30 0.015
port_delays in  regs_*     0.30 0.015
port_delays in  slice_*    0.30 0.015
port_delays in  pool_*     0.30 0.015
port_delays in  axi_*      0.30 0.015
port_delays in  xbar_*     0.30 0.015
port_delays in  l1_*       0.30 0.015
port_delays in  table_*    0.30 0.015
port_delays out regs_*     0.70 0.00
port_delays out ring_*     0.70 0.00
port_delays out *_ring_*   0.70 0.00
port_delays out slice_*    0.70 0.00
port_delays out pool_*     0.70 0.00
port_delays out axi_*      0.70 0.00
port_delays out xbar_*     0.70 0.00
port_delays out l1_*       0.70 0.00

# The idle L2 hit leaves one cycle for the L1 to present a new miss, the
# crossbar to arbitrate and select it, and the slice to register it. The L1
# gets 30 %, the crossbar 45 % and the slice 25 %. The grant returns to the L1
# in the same cycle, which leaves it 25 % to update its port.
port_delays in  xbar_slice_*      0.75 0.015
port_delays out xbar_slice_*      0.25 0.00
port_delays in  xbar_l1_req_ready 0.75 0.015
port_delays out xbar_l1_req_ready 0.25 0.00

# A response leaves a slice flop, is steered by the crossbar and lands in an
# L1 miss entry in the same cycle. The slice gets 30 %, the crossbar and the
# L1 35 % each.
port_delays in  xbar_l1_land*     0.65 0.015
port_delays out xbar_l1_land*     0.35 0.00

# The fence table of an L1 pair sits in the top. Its active bits and
# descriptors leave its flops, but its arrival and overwrite bits are decoded
# from the ring message in the cycle the message reaches the pair. The ring
# gets 19 %, the decode in the top 21 % and the L1 60 %. The table is laid
# out alone, so this path needs about 112 ps of hold delay at BC for the skew
# allowance at both of its ports, which takes about 2.5 times as long at WC.
# At a 10 % share no delay met both setup and hold, and at 20 % the repair
# stopped 5.7 ps short of hold with 0.4 ps of setup left. The ring's message
# to a node leaves a stage flop through a short path.
port_delays out ring_l1_msg*            0.81 0.00
port_delays in  table_l1_desc_arrive    0.40 0.015
port_delays in  table_l1_desc_overwrite 0.40 0.015

# A message leaves a ring flop, the walker pool marks the walks it covers,
# and the memory port keeps a marked walk's write off the bus in the same
# cycle. The ring gets 30 %, the pool 35 % and the port 35 %.
port_delays out pool_axi_mark     0.35 0.00
port_delays in  pool_axi_mark     0.65 0.015

# -----------------------------------------------------------------------------
# Ports of a fence table
# -----------------------------------------------------------------------------
# The fence table of an L1 pair is laid out alone. Its message and retire
# inputs leave ring flops, its descriptors leave its own flops, and its
# arrival and overwrite decode takes 21 % between the ring and the L1 shares
# above.
port_delays in  arrive_*          0.19 0.015
port_delays in  retire            0.30 0.015
port_delays out desc_*            0.70 0.00
port_delays out desc_arrive       0.60 0.00
port_delays out desc_overwrite    0.60 0.00

# -----------------------------------------------------------------------------
# Ports of an L2 array bank
# -----------------------------------------------------------------------------
# A bank is laid out apart from the rest of its slice, so its ports carry the
# budgets of the slice paths that cross it, taken from the whole slice's
# timing before placement. An input gets its latest arrival in the slice
# plus 2.5 % for the wire to the bank, rounded up to 5 %. An output gets the
# slice logic after it, up to the receiving flop's setup, rounded up to 5 %.
# Each bank loads its own copy of the MSHR's fill flops. The fill cancel is
# the walk-epoch check of the result, late in the cycle, and the fill valid
# follows the configuration port. The request valid is the slice's crossbar
# port and loads only the bank's read-enable flop. The scan outputs get 30 %,
# which the routed 4 KiB bank meets with 55.8 ps to spare, so that the slice
# core's capture flops get the rest. The hit entry, hit way, hit covered,
# clear hits and fill cancel ports give the slice core 5 % more than this
# rule, because the routed core needs up to 102.6 ps more on these paths, and
# the bank's compare and select fit the smaller shares. Input minimum delays
# are those between units, except that the scan row holds for 2 %, because
# the bank passes it to its scan valid outputs through a path shorter than
# the two skew allowances and the 1.5 % minimums at its ends. An output holds until the slice core's own minimum for it
# has passed (1.5 %, and 1 % for the fill way), so both sides of the boundary
# cover the skew allowance.
port_delays in  enable            0.35 0.015
port_delays in  request_valid     0.80 0.015
port_delays in  read_*            0.15 0.015
port_delays in  compare_*         0.10 0.015
port_delays in  compare_cover     0.20 0.015
port_delays in  fill_*            0.10 0.015
port_delays in  fill_entry        0.20 0.015
port_delays in  fill_valid        0.35 0.015
port_delays in  fill_cancel       0.65 0.015
port_delays in  clear_valid       0.40 0.015
port_delays in  clear_ctx_tag     0.55 0.015
port_delays in  scan_row          0.15 0.02
port_delays in  inval_clear_*     0.10 0.015
port_delays in  inval_clear_hits  0.45 0.015
port_delays in  flash_*           0.10 0.015
port_delays out hit               0.35 0.015
port_delays out hit_dirty         0.35 0.015
port_delays out hit_covered       0.30 0.015
port_delays out hit_entry         0.20 0.015
port_delays out hit_way           0.15 0.015
port_delays out fill_way_used     0.10 0.01
port_delays out scan_*            0.30 0.015

# -----------------------------------------------------------------------------
# Bank ports of the slice core
# -----------------------------------------------------------------------------
# The slice core is laid out apart from its array banks, so each of its bank
# ports carries the rest of the period left by the bank port budget above. A
# core output must reach the bank by that input's share, and a core input
# arrives when the bank's output share is left. Core outputs hold for the
# banks' input minimum (1.5 %, 2 % for the scan row), and core inputs take the
# 1.5 % (1 % for the fill way) that every bank run holds its outputs for. These ports take no skew
# allowance, because the bank's own run widened each of its port delays by
# it, and one allowance covers the skew between the flops at the two ends of
# a path that crosses the boundary.
port_delays out slice_bank_read_*            0.85 0.015 0
port_delays out slice_bank_compare_*         0.90 0.015 0
port_delays out slice_bank_compare_cover     0.80 0.015 0
port_delays out slice_bank_fill_*            0.90 0.015 0
port_delays out slice_bank_fill_entry        0.80 0.015 0
port_delays out slice_bank_fill_valid        0.65 0.015 0
port_delays out slice_bank_fill_cancel       0.35 0.015 0
port_delays out slice_bank_clear_valid       0.60 0.015 0
port_delays out slice_bank_clear_ctx_tag     0.45 0.015 0
port_delays out slice_bank_scan_row          0.85 0.02  0
port_delays out slice_bank_inval_clear_*     0.90 0.015 0
port_delays out slice_bank_inval_clear_hits  0.55 0.015 0
port_delays out slice_bank_flash_*           0.90 0.015 0
port_delays in  bank_slice_hit               0.65 0.015 0
port_delays in  bank_slice_hit_dirty         0.65 0.015 0
port_delays in  bank_slice_hit_covered       0.70 0.015 0
port_delays in  bank_slice_hit_entry         0.80 0.015 0
port_delays in  bank_slice_hit_way           0.85 0.015 0
port_delays in  bank_slice_fill_way_used     0.90 0.01  0
port_delays in  bank_slice_scan_*            0.70 0.015 0

# -----------------------------------------------------------------------------
# Block ports
# -----------------------------------------------------------------------------
# Lookup and fence inputs come straight from core flops beside the block, so
# they change no earlier than a clock-to-q and one buffer (5 %). Core-side
# receivers are flops with no logic ahead of them, so outputs need no hold
# margin beyond the flop's own.
port_delays in  core_*     0.30 0.05
port_delays out *_core_*   0.30 0.00

# AXI4 and APB4 cross an interconnect with its own register slices; inputs
# still leave a flop (5 %), and the receiving slice asks 2 % of hold margin.
port_delays in  m_axi_*    0.50 0.05
port_delays out m_axi_*    0.50 0.02
port_delays in  s_apb_*    0.50 0.05
port_delays out s_apb_*    0.50 0.02

# the interrupt goes to a synchronizing controller
port_delays out fault_irq  0.50 0.00

# -----------------------------------------------------------------------------
# Port environment
# -----------------------------------------------------------------------------
# outputs load about four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 3.898 [all_outputs]
