# =============================================================================
# signoff.tcl : routed-layout pass criteria of one unit
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl

set unit    $::env(DESIGN_NICKNAME)
set results $::env(RESULTS_DIR)
set reports $::env(REPORTS_DIR)
set logs    $::env(LOG_DIR)

set failures {}
proc fail {text} {
  lappend ::failures $text
}

proc read_text {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

# -----------------------------------------------------------------------------
# Routed design
# -----------------------------------------------------------------------------
foreach file {6_final.odb 6_final.sdc 6_final.spef} {
  if {![file exists $results/$file]} {
    puts "SIGNOFF FAILED ($unit): $file missing, the flow did not finish"
    exit 1
  }
}
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

set block [ord::get_db_block]

# -----------------------------------------------------------------------------
# Cells and area
# -----------------------------------------------------------------------------
set cell_count 0
foreach instance [$block getInsts] {
  set master [[$instance getMaster] getName]
  if {![string match {FILLER*} $master] && ![string match {TAPCELL*} $master]
      && ![string match {DECAP*} $master]} {
    incr cell_count
  }
}
set microns [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set area [expr {[rsz::design_area] * 1e12}]
set utilization [expr {100.0 * $area * $microns * $microns / ([$core dx] * double([$core dy]))}]
set die [$block getDieArea]
set die_text [format "%.1f x %.1f um" [expr {[$die dx] / double($microns)}] \
  [expr {[$die dy] / double($microns)}]]

# -----------------------------------------------------------------------------
# Routing
# -----------------------------------------------------------------------------
# A signal net with a driver and a load must have wires.
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] ni {SIGNAL CLOCK RESET}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}
if {[llength $unrouted] > 0} {
  fail "[llength $unrouted] unrouted nets, first [lindex $unrouted 0]"
}

# The router writes every violation left after its last iteration.
set drc_file $reports/5_route_drc.rpt
if {![file exists $drc_file]} {
  fail "router DRC report 5_route_drc.rpt missing"
  set drc_count -
} else {
  set drc_count [regexp -all -line {^\s*violation type:} [read_text $drc_file]]
  if {$drc_count > 0} {
    fail "$drc_count router DRC violations"
  }
}

# -----------------------------------------------------------------------------
# Clock and port constraints
# -----------------------------------------------------------------------------
set sdc_text  [read_text $::env(SST_SDC_FILE)]
if {![regexp -line {^set period\s+([0-9.]+)} $sdc_text -> period]} {
  fail "clock period not found in the shared SDC"
  set period 0
}
set clock [get_clocks -quiet clk]
if {[llength $clock] != 1} {
  fail "clock clk missing"
} elseif {abs([get_property $clock period] - $period) > 0.01} {
  fail "clock period [get_property $clock period] ps, $period ps required"
}

# Every port but the clock needs its own minimum and maximum delay. A delay
# written without -min or -max applies to both.
array set bounds {}
foreach line [split [read_text $results/6_final.sdc] "\n"] {
  if {![regexp {^set_(input|output)_delay\s.*\[get_ports \{([^\}]*)\}\]} $line -> direction names]} {
    continue
  }
  set kinds {}
  foreach kind {min max} {
    if {[string match "* -$kind *" $line]} {
      lappend kinds $kind
    }
  }
  if {[llength $kinds] == 0} {
    set kinds {min max}
  }
  foreach name $names {
    foreach kind $kinds {
      set bounds($name,$direction,$kind) 1
    }
  }
}
set port_count 0
set unbounded {}
foreach bterm [$block getBTerms] {
  set name [$bterm getName]
  if {[$bterm getSigType] in {POWER GROUND} || $name eq "clk"} {
    continue
  }
  incr port_count
  set direction [expr {[$bterm getIoType] eq "INPUT" ? "input" : "output"}]
  foreach kind {min max} {
    if {![info exists bounds($name,$direction,$kind)]} {
      lappend unbounded "$name $kind"
    }
  }
}
if {[llength $unbounded] > 0} {
  fail "[llength $unbounded] port delays missing, first [lindex $unbounded 0]"
}

sta::with_output_to_variable check_text \
  check_setup -verbose -no_clock -unconstrained_endpoints -loops
set check_text [string trim $check_text]
if {$check_text ne ""} {
  fail "constraint check not clean: [lindex [split $check_text \n] 0]"
}

# -----------------------------------------------------------------------------
# Timing per corner
# -----------------------------------------------------------------------------
# Slack and TNS in ps. Recovery and removal are the asynchronous group.
source [file join [file dirname [info script]] worst_path.tcl]

set scenes [sta::scenes]
set rows {}
foreach corner {WC BC} {
  if {$corner ni $scenes} {
    fail "corner $corner not loaded"
    continue
  }
  set scene [sta::find_scene $corner]
  set row [list $corner]
  foreach delay {max min} check {setup hold} {
    set worst [worst_path $corner $delay]
    set tns [expr {[sta::total_negative_slack_scene_cmd $scene $delay] * 1e12}]
    if {[llength $worst] == 0} {
      fail "no $check path at $corner"
      lappend row - -
      continue
    }
    lassign $worst slack start end
    if {$slack < 0} {
      fail [format "%s slack %.1f ps at %s, %s -> %s" $check $slack $corner $start $end]
    }
    lappend row [format %.1f $slack] [format %.1f $tns]
  }
  foreach delay {max min} check {recovery removal} {
    set worst [worst_path $corner $delay -path_group asynchronous]
    if {[llength $worst] == 0} {
      fail "no $check path at $corner"
      lappend row -
      continue
    }
    lassign $worst slack start end
    if {$slack < 0} {
      fail [format "%s slack %.1f ps at %s, %s -> %s" $check $slack $corner $start $end]
    }
    lappend row [format %.1f $slack]
  }
  lappend rows $row
}

# -----------------------------------------------------------------------------
# Run time and memory
# -----------------------------------------------------------------------------
set seconds 0.0
set peak_kb 0
foreach log [lsort [glob -nocomplain $logs/*.log]] {
  foreach {match time memory} [regexp -all -inline \
      {Elapsed time: ([0-9:.]+)\[h:\]min:sec\..*?Peak memory: ([0-9]+)KB} [read_text $log]] {
    set part 0.0
    foreach field [split $time :] {
      set part [expr {$part * 60 + [scan $field %f]}]
    }
    set seconds [expr {$seconds + $part}]
    set peak_kb [expr {max($peak_kb, $memory)}]
  }
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set lines {}
set parameters [string trim $::env(VERILOG_TOP_PARAMS)]
if {$parameters eq ""} {
  set parameters "default parameters"
}
lappend lines [format "%-10s %s" unit "$unit ($::env(DESIGN_NAME), $parameters)"]
lappend lines [format "%-10s %s" cells $cell_count]
lappend lines [format "%-10s %.1f um2, %.1f %% of the core" area $area $utilization]
lappend lines [format "%-10s %s" die $die_text]
lappend lines [format "%-10s %d signal ports, %d delays missing" ports $port_count [llength $unbounded]]
lappend lines [format "%-10s %d unrouted nets, %s router DRC violations" routing \
  [llength $unrouted] $drc_count]
lappend lines [format "%-10s %.0f s, peak %.1f GB" flow $seconds [expr {$peak_kb / 1048576.0}]]
lappend lines ""
lappend lines [format "%-7s %10s %10s %10s %10s %10s %10s" corner setup "setup TNS" hold \
  "hold TNS" recovery removal]
foreach row $rows {
  lappend lines [format "%-7s %10s %10s %10s %10s %10s %10s" {*}$row]
}
if {[llength $failures] > 0} {
  lappend lines "" "FAILED: [join $failures {; }]"
}

set summary [open $reports/signoff.txt w]
puts $summary [join $lines "\n"]
close $summary
puts [join $lines "\n"]

if {[llength $failures] > 0} {
  puts "SIGNOFF FAILED ($unit)"
  exit 1
}
puts "SIGNOFF PASSED ($unit)"
