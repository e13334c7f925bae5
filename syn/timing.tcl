# =============================================================================
# timing.tcl : OpenSTA setup report of a synthesized unit
# =============================================================================

set unit   $::env(SYN_UNIT)
set top    $::env(SYN_TOP)
set out    $::env(SYN_OUT)
set margin $::env(SYN_MARGIN)

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SYN_SDC)

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
# The register-file macros carry setup checks but no flop model, so
# all_registers leaves them out and their pins are added by name.
set inputs     [all_inputs -no_clocks]
set outputs    [all_outputs]
set flop_clock [all_registers -clock_pins]
set flop_data  [all_registers -data_pins]
set macro_count 0

foreach macro [get_cells -quiet -hierarchical -filter "ref_name =~ fakeregfile_*"] {
  incr macro_count
  foreach pin [get_pins -of_objects $macro] {
    set name [get_property $pin lib_pin_name]
    if {$name eq "rclk" || $name eq "wclk"} {
      lappend flop_clock $pin
    } elseif {[get_property $pin direction] eq "input"} {
      lappend flop_data $pin
    }
  }
}

group_path -name in2reg  -from $inputs     -to $flop_data
group_path -name reg2out -from $flop_clock -to $outputs
group_path -name reg2reg -from $flop_clock -to $flop_data
group_path -name in2out  -from $inputs     -to $outputs

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_worst_slack -max -digits 1 > $out/timing.rpt
report_tns -max -digits 1 >> $out/timing.rpt

check_setup -verbose -no_clock -no_output_delay -unconstrained_endpoints -loops \
  > $out/check_setup.rpt
check_setup -verbose -no_input_delay > $out/input_delay.rpt

report_checks -path_delay max -group_path_count 1 -fields {fanout slew cap} -digits 1 \
  > $out/paths.rpt
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end \
  -digits 1 > $out/endpoints.rpt

# -----------------------------------------------------------------------------
# Worst path per group
# -----------------------------------------------------------------------------
set groups {in2reg reg2reg reg2out in2out clk}
set group_rows {}

foreach group $groups {
  if {[catch {find_timing_paths -path_delay max -path_group $group -group_path_count 1 -sort_by_slack} ends]} {
    set ends {}
  }
  if {[llength $ends] == 0} {
    if {$group ne "clk"} {
      lappend group_rows [list $group - - -]
    }
    continue
  }
  set end [lindex $ends 0]
  lappend group_rows [list $group \
    [format %.1f [get_property $end slack]] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
proc read_report {file} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  return $text
}

set summary [read_report $out/timing.rpt]
set failures {}

if {![regexp {worst slack max (-?[0-9.]+)} $summary -> worst_slack]} {
  lappend failures "worst slack missing from timing.rpt"
} elseif {$worst_slack < $margin} {
  lappend failures "worst setup slack $worst_slack ps is under the $margin ps margin"
}
if {![regexp {tns max (-?[0-9.]+)} $summary]} {
  lappend failures "total negative slack missing from timing.rpt"
}
if {[regexp -all {slack \((MET|VIOLATED)\)} [read_report $out/paths.rpt]] < 1} {
  lappend failures "no timed path in paths.rpt"
}
if {[string trim [read_report $out/check_setup.rpt]] ne ""} {
  lappend failures "constraint check not clean, see check_setup.rpt"
}

set statistics [read_report $out/synth_stat.txt]
if {![regexp -line {^\s*([0-9]+)\s+\S+\s+cells$} $statistics -> cell_count]
    || ![regexp "Chip area for module '\\\\?$top': (\[0-9.\]+)" $statistics -> cell_area]} {
  lappend failures "cell count or area missing from synth_stat.txt"
}

# rst_n is the one input without an input delay
set missing [lrange [split [string trim [read_report $out/input_delay.rpt]] "\n"] 1 end]
if {[string trim [join $missing]] ne "rst_n"} {
  lappend failures "input delay missing on other ports, see input_delay.rpt"
}

foreach row $group_rows {
  if {[lindex $row 0] eq "clk"} {
    lappend failures "paths outside the four groups, see paths.rpt"
  }
}

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
set summary_file [open $out/summary.txt w]
puts $summary_file [format "%-6s %-20s cells %-8s area %-10s macros %d" $unit $top \
  [expr {[info exists cell_count] ? $cell_count : "-"}] \
  [expr {[info exists cell_area] ? [format %.1f $cell_area] : "-"}] $macro_count]
foreach row $group_rows {
  lassign $row group slack start end
  set mark [expr {[string is double -strict $slack] && $slack < $margin ? "under margin" : ""}]
  puts $summary_file [string trimright [format "  %-8s %9s  %s -> %s  %s" $group $slack $start $end $mark]]
}
if {[llength $failures] > 0} {
  puts $summary_file "  FAILED: [join $failures {, }]"
}
close $summary_file

if {[llength $failures] > 0} {
  puts "TIMING FAILED ($unit): [join $failures {, }]"
  exit 1
}
puts "TIMING MET ($unit): worst setup slack $worst_slack ps, $cell_count cells, $cell_area um2"
