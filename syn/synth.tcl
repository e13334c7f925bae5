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
read_slang -D SYNTHESIS --ignore-assertions --top $top {*}$::env(SYN_SOURCES)
setattr -unset init
hierarchy -check -top $top

# -----------------------------------------------------------------------------
# Generic synthesis
# -----------------------------------------------------------------------------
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

splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# -----------------------------------------------------------------------------
# Reports and netlist
# -----------------------------------------------------------------------------
tee -o $out/synth_stat.txt stat {*}$stat_args
check -assert -mapped
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
