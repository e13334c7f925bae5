# =============================================================================
# synth.tcl : Yosys synthesis of one unit to ASAP7 cells
# =============================================================================

yosys -import

set top      $::env(SYN_TOP)
set out      $::env(SYN_OUT)
set libs     $::env(SYN_LIBS)
set macros   $::env(SYN_MACRO_LIBS)
set seq_lib  $::env(SYN_SEQ_LIB)
set period   $::env(SYN_PERIOD)
set delay    $::env(SYN_ABC_DELAY)

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}

set stat_args $lib_args
foreach lib $macros {
  lappend stat_args -liberty $lib
}

set dont_use_args {}
foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $cell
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
# Generic synthesis
# -----------------------------------------------------------------------------
# The modules named in SYN_KEEP_MODULES (name prefixes) are mapped one at a
# time and flattened afterwards, so OpenSTA still times the unit whole. ABC
# did not finish within thirty minutes on the flattened L2 slice. ABC counts
# a module output as one load, so everything else, RAM wrappers included, is
# flattened into its kept parent, and a net crossing a kept boundary reaches
# only a few modules.
foreach module $keep_modules {
  setattr -mod -set keep_hierarchy 1 "${module}*"
}

synth -flatten -top $top -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
chformal -remove
delete t:\$print
renames -wire
opt -purge

# -----------------------------------------------------------------------------
# Cell mapping
# -----------------------------------------------------------------------------
dfflibmap -liberty $seq_lib {*}$dont_use_args
opt
setundef -zero

set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# Yosys's own delay script is used, because the flow's speed script did not
# finish within twenty minutes on the 48-entry array. ABC sees neither port
# delays nor flops, so a unit whose ports carry a short share is mapped to a
# delay target below the period.
abc {*}$lib_args {*}$dont_use_args -constr $out/abc.constr -D $delay

if {[llength $keep_modules] > 0} {
  setattr -mod -unset keep_hierarchy
  flatten
  opt_clean -purge
}

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/synth_stat.txt stat {*}$stat_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
