# =============================================================================
# top_report.tcl : top ports and nets against the black-boxed units
# =============================================================================

source [file join [file dirname [info script]] box_model.tcl]

namespace eval top_report {
  variable budget
  variable period
  variable box_refs
}

proc top_report::base {name} {
  regsub {\[[0-9]+\]$} $name {} name
  return $name
}

proc top_report::ref {pin} {
  return [get_property [get_cells -of_objects $pin] ref_name]
}

proc top_report::is_box {pin} {
  variable box_refs
  return [expr {[lsearch -exact $box_refs [ref $pin]] >= 0}]
}

proc top_report::box_pin {pin} {
  return "[ref $pin]/[base [get_property $pin lib_pin_name]]"
}

# Unit pin and top port budgets, as the SDC gives them to each run
proc top_report::read_budgets {out sdc} {
  variable budget
  variable period
  foreach file [glob -nocomplain $out/boxes/*.v] {
    set module [file rootname [file tail $file]]
    set ports [box_model::read_ports $file $module]
    box_model::sdc_delays $sdc $ports
    foreach key [array names box_model::delays] {
      set budget($module/$key) $box_model::delays($key)
    }
  }
  set ports {}
  foreach port [get_ports *] {
    lappend ports [list [base [get_full_name $port]] [get_property $port direction]]
  }
  set period [box_model::sdc_delays $sdc [lsort -unique $ports]]
  foreach key [array names box_model::delays] {
    set budget(port/$key) $box_model::delays($key)
  }
}

proc top_report::value {name bound} {
  variable budget
  if {[info exists budget($name,$bound)]} {
    return $budget($name,$bound)
  }
  return {}
}

# Whether a unit run is constrained at least as tightly as the path it stands
# for. Returns an empty string when it is, else the difference.
proc top_report::compare {direction driver receiver} {
  variable period
  set driver_max   [value $driver max]
  set receiver_max [value $receiver max]
  set driver_min   [value $driver min]
  set receiver_min [value $receiver min]
  if {$driver_max eq "" || $receiver_max eq ""} {
    return "untimed"
  }
  set problems {}
  switch $direction {
    in {
      # top input into a unit input, both input delays
      if {$driver_max > $receiver_max} {
        lappend problems "unit assumes $receiver_max ps, port arrives at $driver_max ps"
      }
      if {$driver_min < $receiver_min} {
        lappend problems "unit assumes no change before $receiver_min ps, port $driver_min ps"
      }
    }
    out {
      # unit output to a top output, both output delays
      if {$driver_max < $receiver_max} {
        lappend problems "unit leaves $driver_max ps outside, port needs $receiver_max ps"
      }
      if {$driver_min > $receiver_min} {
        lappend problems "unit hold $driver_min ps, port hold $receiver_min ps"
      }
    }
    box {
      # unit output delay against the next unit's input delay
      if {$period - $driver_max > $receiver_max} {
        lappend problems "driver may arrive at [expr {$period - $driver_max}] ps,\
          receiver assumes $receiver_max ps"
      }
    }
  }
  return [join $problems ", "]
}

# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
# Returns the report lines and the failures.
proc top_report::run {out sdc refs} {
  variable budget
  variable box_refs $refs
  read_budgets $out $sdc
  set failures {}

  # Top ports, one row per bus
  array set kinds {}
  array set boxes {}
  array set directions {}
  foreach port [get_ports *] {
    set name [base [get_full_name $port]]
    set direction [expr {[get_property $port direction] eq "input" ? "in" : "out"}]
    set box_pins {}
    set logic 0
    foreach pin [get_pins -quiet -of_objects [get_nets [get_full_name $port]]] {
      if {[is_box $pin]} {
        lappend box_pins [box_pin $pin]
      } else {
        set logic 1
      }
    }
    set directions($name) $direction
    lappend kinds($name) [expr {$logic ? "top logic"
                                : ([llength $box_pins] > 0 ? "straight" : "unconnected")}]
    lappend boxes($name) {*}$box_pins
  }

  set lines [list "" "  top ports" [format "  %-22s %-3s %5s  %-11s  %s" port dir bits path \
                                           "unit pin and budget"]]
  foreach name [lsort [array names kinds]] {
    set port_kinds [lsort -unique $kinds($name)]
    set direction $directions($name)
    set notes {}
    foreach box [lsort -unique $boxes($name)] {
      if {[lsearch -exact $port_kinds "straight"] >= 0} {
        set driver   [expr {$direction eq "in" ? "port/$name" : $box}]
        set receiver [expr {$direction eq "in" ? $box : "port/$name"}]
        set problem [compare $direction $driver $receiver]
        if {$problem eq ""} {
          lappend notes "$box (budget agrees)"
        } else {
          lappend notes "$box ($problem)"
          if {$name ne "rst_n"} {
            lappend failures "port $name: $problem"
          }
        }
      } else {
        lappend notes $box
      }
    }
    if {$name eq "clk"} {
      set notes [list "clock of every unit and flop, ideal before placement"]
    } elseif {$name eq "rst_n"} {
      set notes [list "reset synchronizer, asynchronous and not timed"]
    }
    if {[lsearch -exact $port_kinds "unconnected"] >= 0} {
      lappend failures "port $name is unconnected"
    }
    lappend lines [format "  %-22s %-3s %5d  %-11s  %s" $name $direction \
                     [llength $kinds($name)] [join $port_kinds /] [join $notes {, }]]
  }

  # Nets between units
  set through {}
  set straight [dict create]
  set ties {}
  foreach cell [get_cells -quiet *] {
    if {[lsearch -exact $box_refs [get_property $cell ref_name]] < 0} {
      continue
    }
    foreach pin [get_pins -of_objects $cell] {
      if {[get_property $pin direction] ne "output"} {
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      if {$net eq ""} {
        continue
      }
      foreach load [get_pins -quiet -of_objects $net] {
        if {$load eq $pin || [get_property $load direction] ne "input"} {
          continue
        }
        if {[is_box $load]} {
          dict set straight "[box_pin $pin] -> [box_pin $load]" 1
        } else {
          lappend through "[box_pin $pin] into top logic"
        }
      }
    }
    foreach pin [get_pins -of_objects $cell] {
      set pin_name [get_property $pin lib_pin_name]
      if {[get_property $pin direction] ne "input" || $pin_name eq "clk"} {
        continue
      }
      set net [get_nets -quiet -of_objects $pin]
      foreach driver [get_pins -quiet -of_objects $net] {
        if {[get_property $driver direction] ne "output" || [is_box $driver]} {
          continue
        }
        if {[string match TIE* [ref $driver]]} {
          lappend ties [box_pin $pin]
        } elseif {[base $pin_name] ne "rst_n"} {
          lappend through "[box_pin $pin] from top logic"
        }
      }
    }
  }

  lappend lines "" "  unit to unit, straight"
  foreach pair [lsort [dict keys $straight]] {
    lassign [split [string map {" -> " "\x00"} $pair] "\x00"] driver receiver
    set problem [compare box $driver $receiver]
    if {$problem ne ""} {
      lappend failures "$pair: $problem"
    }
    lappend lines [format "  %-60s %s" $pair \
                     [expr {$problem eq "" ? "budget agrees" : $problem}]]
  }
  lappend lines "" "  unit pins through top logic, timed here"
  foreach entry [lsort -unique $through] {
    lappend lines "  $entry"
  }
  lappend lines "  every unit rst_n from the reset synchronizer, not timed before the reset tree"
  if {[llength $ties] > 0} {
    lappend lines "" "  unit inputs tied off"
    foreach entry [lsort -unique $ties] {
      lappend lines "  $entry"
    }
  }
  return [list $lines $failures]
}
