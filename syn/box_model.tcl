# =============================================================================
# box_model.tcl : Liberty models of black-boxed units from port budgets
# =============================================================================

# A unit output changes no earlier than one clock-to-q, the minimum input
# delay that the SDC gives every unit input. The output transition is about
# a BUFx2 driving four inputs at the slow corner.
namespace eval box_model {
  variable earliest_share 0.05
  variable transition     30.0
  variable capacitance    0.6
}

# -----------------------------------------------------------------------------
# Interface
# -----------------------------------------------------------------------------
# Reads the port list of a blackbox module written by write_verilog.
proc box_model::read_ports {file module} {
  set channel [open $file r]
  set text [read $channel]
  close $channel
  if {![regexp "module\\s+\\\\?$module\\s*\\((\[^;\]*)\\);(.*?)endmodule" $text -> header body]} {
    error "module $module not found in $file"
  }
  set ports {}
  foreach line [split $body "\n"] {
    if {[regexp {^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?\\?(\S+)\s*;} $line -> \
           direction msb lsb name]} {
      if {$direction eq "inout"} {
        error "module $module port $name is bidirectional"
      }
      set width [expr {$msb eq "" ? 0 : abs($msb - $lsb) + 1}]
      lappend ports [list $name $direction $width $msb $lsb]
    }
  }
  return $ports
}

# -----------------------------------------------------------------------------
# Port delays of the SDC
# -----------------------------------------------------------------------------
# The SDC is run in a child interpreter whose port commands record the delays
# by port name, so the unit ports get exactly the values that the unit's own
# run applies. Later commands override earlier ones, as in the SDC.
proc box_model::get_ports {args} {
  variable ports
  set direction {}
  set patterns {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    switch -- $word {
      -quiet {}
      -filter {
        incr index
        regexp {direction\s*==\s*(\w+)} [lindex $args $index] -> direction
      }
      default {
        lappend patterns {*}$word
      }
    }
  }
  set found {}
  foreach port $ports {
    lassign $port name port_direction
    if {$direction ne "" && $direction ne $port_direction} {
      continue
    }
    foreach pattern $patterns {
      if {[string match $pattern $name]} {
        lappend found $name
        break
      }
    }
  }
  return $found
}

proc box_model::set_delay {direction args} {
  variable delays
  set bounds {}
  set words {}
  for {set index 0} {$index < [llength $args]} {incr index} {
    set word [lindex $args $index]
    switch -- $word {
      -clock { incr index }
      -max   { lappend bounds max }
      -min   { lappend bounds min }
      default { lappend words $word }
    }
  }
  if {[llength $bounds] == 0} {
    set bounds {max min}
  }
  lassign $words value names
  foreach name $names {
    foreach bound $bounds {
      set delays($name,$bound) $value
    }
  }
}

proc box_model::ignore {args} {
  return {}
}

proc box_model::sdc_delays {sdc module_ports} {
  variable ports $module_ports
  variable delays
  array unset delays
  set child [interp create]
  foreach command {create_clock set_false_path set_driving_cell set_load all_inputs
                   all_outputs get_clocks} {
    $child alias $command box_model::ignore
  }
  $child alias get_ports box_model::get_ports
  $child alias set_input_delay box_model::set_delay input
  $child alias set_output_delay box_model::set_delay output
  $child eval [list source $sdc]
  set period [$child eval {set period}]
  interp delete $child
  return $period
}

# -----------------------------------------------------------------------------
# Liberty writer
# -----------------------------------------------------------------------------
proc box_model::scalar {group value} {
  return "$group (scalar) { values (\"[format %.1f $value]\"); }"
}

proc box_model::timing_group {type rise_name fall_name value} {
  return [list "timing () \{" \
            "  related_pin : \"clk\";" \
            "  timing_type : $type;" \
            "  [scalar $rise_name $value]" \
            "  [scalar $fall_name $value]" \
            "\}"]
}

proc box_model::indent {prefix lines} {
  set result {}
  foreach line $lines {
    lappend result "$prefix$line"
  }
  return $result
}

# Writes one library with every module, with the latest (max) or earliest
# (min) output times. Returns the untimed ports as module/port.
proc box_model::write_library {file library bound modules sdc} {
  variable earliest_share
  variable transition
  variable capacitance
  variable delays

  set lines [list "library ($library) \{" \
    "  delay_model : table_lookup;" \
    "  time_unit : \"1ps\";" \
    "  voltage_unit : \"1V\";" \
    "  current_unit : \"1mA\";" \
    "  pulling_resistance_unit : \"1kohm\";" \
    "  capacitive_load_unit (1, ff);" \
    "  nom_process : 1;" \
    "  nom_voltage : 0.7;" \
    "  nom_temperature : 25;" \
    "  input_threshold_pct_rise : 50;" \
    "  input_threshold_pct_fall : 50;" \
    "  output_threshold_pct_rise : 50;" \
    "  output_threshold_pct_fall : 50;" \
    "  slew_lower_threshold_pct_rise : 10;" \
    "  slew_upper_threshold_pct_rise : 90;" \
    "  slew_lower_threshold_pct_fall : 10;" \
    "  slew_upper_threshold_pct_fall : 90;" \
    "  slew_derate_from_library : 1;"]
  set widths {}
  set untimed {}
  set cells {}

  foreach {module ports} $modules {
    set period [sdc_delays $sdc $ports]
    set cell [list "cell ($module) \{" "  area : 0;" "  dont_use : true;" \
                "  dont_touch : true;" "  interface_timing : true;"]
    foreach port $ports {
      lassign $port name direction width msb lsb
      set pin {}
      if {$name eq "clk"} {
        lappend pin "direction : input;" "clock : true;" "capacitance : $capacitance;"
      } elseif {$direction eq "input"} {
        lappend pin "direction : input;" "capacitance : $capacitance;"
        if {[info exists delays($name,max)]} {
          lappend pin {*}[timing_group setup_rising rise_constraint fall_constraint \
                            [expr {$period - $delays($name,max)}]]
          lappend pin {*}[timing_group hold_rising rise_constraint fall_constraint \
                            $delays($name,min)]
        } else {
          lappend untimed "$module/$name"
        }
      } else {
        lappend pin "direction : output;"
        if {[info exists delays($name,max)]} {
          set arrival [expr {$bound eq "max" ? $period - $delays($name,max)
                                             : $earliest_share * $period}]
          set arc [timing_group rising_edge cell_rise cell_fall $arrival]
          lappend pin {*}[linsert [lrange $arc 0 end-1] end \
                            "  [scalar rise_transition $transition]" \
                            "  [scalar fall_transition $transition]" "\}"]
        } else {
          lappend untimed "$module/$name"
        }
      }
      if {$width == 0} {
        lappend cell "  pin ($name) \{" {*}[indent "    " $pin] "  \}"
      } else {
        dict set widths ${msb}_${lsb} [list $msb $lsb $width]
        lappend cell "  bus ($name) \{" "    bus_type : bus_${msb}_${lsb};" \
          {*}[indent "    " $pin] "  \}"
      }
    }
    lappend cell "\}"
    lappend cells {*}$cell
  }

  foreach key [dict keys $widths] {
    lassign [dict get $widths $key] msb lsb width
    lappend lines "  type (bus_${msb}_${lsb}) \{" "    base_type : array;" \
      "    data_type : bit;" "    bit_width : $width;" "    bit_from : $msb;" \
      "    bit_to : $lsb;" "    downto : [expr {$msb >= $lsb ? "true" : "false"}];" "  \}"
  }
  lappend lines {*}[indent "  " $cells] "\}"

  set channel [open $file w]
  puts $channel [join $lines "\n"]
  close $channel
  return $untimed
}
