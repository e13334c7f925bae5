# =============================================================================
# map.tcl : generic synthesis and ASAP7 cell mapping
# =============================================================================

# cells that the flow never uses
proc dont_use_args {} {
  set arguments {}
  foreach cell {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
    lappend arguments -dont_use $cell
  }
  return $arguments
}

proc liberty_args {libs} {
  set arguments {}
  foreach lib $libs {
    lappend arguments -liberty $lib
  }
  return $arguments
}

# Cells, flops and macros of each module kept apart, from the stat report
# taken before flattening. A kept module carries its instance path in its name,
# so each row is one instance. The top's row holds everything flattened into it.
proc module_breakdown {stat_file table_file} {
  set rows {}
  set module ""
  set in_stat [open $stat_file r]
  while {[gets $in_stat line] >= 0} {
    if {[regexp {^=== (.*) ===$} $line -> name]} {
      set module [expr {$name eq "design hierarchy" ? "" : [regsub {^\\} $name ""]}]
      if {$module ne ""} {
        dict set rows $module cells 0
        dict set rows $module flops 0
        dict set rows $module macros 0
      }
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+\S+\s+cells$} $line -> count]} {
      dict set rows $module cells $count
    } elseif {$module ne "" && [regexp {^\s+(\d+)\s+\S+\s+(\S+)$} $line -> count cell]} {
      if {[regexp {^(ASYNC_)?DFF|^DHL|^DLL} $cell]} {
        dict set rows $module flops [expr {[dict get $rows $module flops] + $count}]
      } elseif {[regexp {^fakeregfile_} $cell]} {
        dict set rows $module macros [expr {[dict get $rows $module macros] + $count}]
      }
    }
  }
  close $in_stat
  if {[dict size $rows] == 0} {
    error "no module found in $stat_file"
  }

  set out_table [open $table_file w]
  puts $out_table [format "%-58s %9s %9s %7s" module cells flops macros]
  set totals {0 0 0}
  foreach module [lsort [dict keys $rows]] {
    set cells [dict get $rows $module cells]
    set flops [dict get $rows $module flops]
    set macros [dict get $rows $module macros]
    puts $out_table [format "%-58s %9d %9d %7d" $module $cells $flops $macros]
    set totals [list [expr {[lindex $totals 0] + $cells}] [expr {[lindex $totals 1] + $flops}] \
                     [expr {[lindex $totals 2] + $macros}]]
  }
  puts $out_table [format "%-58s %9d %9d %7d" total {*}$totals]
  close $out_table
}

# Maps the elaborated design under top to standard cells. The modules named in
# keep_modules (name prefixes) are mapped one at a time and flattened
# afterwards, so OpenSTA still times the design whole. ABC did not finish
# within thirty minutes on the flattened L2 slice. ABC counts a module output
# as one load, so everything else, RAM wrappers included, is flattened into
# its kept parent, and a net crossing a kept boundary reaches only a few
# modules.
proc map_cells {top out libs seq_lib delay {keep_modules {}}} {
  foreach module $keep_modules {
    setattr -mod -set keep_hierarchy 1 "${module}*"
  }

  # generic synthesis
  synth -flatten -top $top -extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v
  chformal -remove
  delete t:\$print
  renames -wire
  opt -purge

  # flops
  dfflibmap -liberty $seq_lib {*}[dont_use_args]
  opt
  setundef -zero

  # Yosys's own delay script is used, because the flow's speed script did not
  # finish within twenty minutes on the 48-entry array. ABC sees neither port
  # delays nor flops, so a unit whose ports carry a short share is mapped to a
  # delay target below the period.
  set constr [open $out/abc.constr w]
  puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
  puts $constr "set_load 3.898"
  close $constr
  abc {*}[liberty_args $libs] {*}[dont_use_args] -constr $out/abc.constr -D $delay

  if {[llength $keep_modules] > 0} {
    tee -q -o $out/module_stat.txt stat {*}[liberty_args [concat $libs [list $seq_lib]]]
    module_breakdown $out/module_stat.txt $out/module_cells.txt
    setattr -mod -unset keep_hierarchy
    flatten
    opt_clean -purge
  }

  splitnets
  opt_clean -purge
  hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
}
