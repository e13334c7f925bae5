# =============================================================================
# timing.tcl : OpenSTA setup report of a synthesized unit
# =============================================================================

set top  $::env(SYN_TOP)
set out  $::env(SYN_OUT)

foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out/$top.v
link_design $top
read_sdc $::env(SYN_SDC)

# -----------------------------------------------------------------------------
# Path groups
# -----------------------------------------------------------------------------
set inputs     [all_inputs -no_clocks]
set outputs    [all_outputs]
set flop_clock [all_registers -clock_pins]
set flop_data  [all_registers -data_pins]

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
} elseif {$worst_slack < 0} {
  lappend failures "worst setup slack $worst_slack ps"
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

if {[llength $failures] > 0} {
  puts "TIMING FAILED: [join $failures {, }]"
  exit 1
}
puts "TIMING MET: worst setup slack $worst_slack ps, $cell_count cells, $cell_area um2"
