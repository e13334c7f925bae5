# =============================================================================
# synth.tcl : Yosys synthesis of one unit to ASAP7 cells
# =============================================================================

yosys -import

set top      $::env(SYN_TOP)
set out      $::env(SYN_OUT)
set libs     $::env(SYN_LIBS)
set macros   $::env(SYN_MACRO_LIBS)
set seq_lib  $::env(SYN_SEQ_LIB)
set delay    $::env(SYN_ABC_DELAY)

source [file join [file dirname [info script]] map.tcl]

set stat_args [liberty_args [concat $libs $macros]]

# -----------------------------------------------------------------------------
# Size per module
# -----------------------------------------------------------------------------
# Generic gates and flops per module instance, from a run of its own that keeps
# the hierarchy, so the mapped and timed netlist below is built as before.
if {[info exists ::env(SYN_REPORT_MODULES)] && $::env(SYN_REPORT_MODULES) ne ""} {
  read_slang -D SYNTHESIS --ignore-assertions --keep-hierarchy --top $top {*}$::env(SYN_SOURCES)
  setattr -unset init
  hierarchy -check -top $top
  synth -top $top
  tee -q -o $out/module_stat.txt stat
  design -reset
}

# -----------------------------------------------------------------------------
# Read and elaborate
# -----------------------------------------------------------------------------
# The register-file macros are read as black boxes, so the RAM wrapper can
# instantiate them by name.
read_liberty -overwrite -setattr liberty_cell -lib {*}$libs
read_liberty -overwrite -setattr liberty_cell -lib {*}$macros
set keep_modules [expr {[info exists ::env(SYN_KEEP_MODULES)] ? $::env(SYN_KEEP_MODULES) : ""}]
set slang_args {}
if {[llength $keep_modules] > 0} {
  lappend slang_args --keep-hierarchy
}

read_slang -D SYNTHESIS --ignore-assertions {*}$slang_args --top $top {*}$::env(SYN_SOURCES)
setattr -unset init
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Mapping
# -----------------------------------------------------------------------------
map_cells $top $out $libs $seq_lib $delay $keep_modules

# -----------------------------------------------------------------------------
# Hold buffers
# -----------------------------------------------------------------------------
# The AXI and APB receivers ask 2 % of the period as hold margin, more than a
# flop's clock-to-q at the fast corner, and mapping has no hold repair. Their
# outputs are therefore buffered here, as the layout flow buffers its output
# ports and repairs hold later.
set hold_ports [expr {[info exists ::env(SYN_HOLD_PORTS)] ? $::env(SYN_HOLD_PORTS) : ""}]
if {[llength $hold_ports] > 0} {
  set selection {}
  foreach pattern $hold_ports {
    lappend selection "$top/o:$pattern"
  }
  iopadmap -bits -outpad BUFx2_ASAP7_75t_R A:Y {*}$selection
  opt_clean -purge
}

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/synth_stat.txt stat {*}$stat_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
