set model_name $env(DESIGN_NAME)
set scene [sta::cmd_scene]
set input_limit [expr { $clk_period - $input_max }]
set output_limit [expr { $clk_period - $io_max }]


proc model_value { value } {
  return [format %.3f $value]
}

# Slack properties are in picoseconds and read 0 for a port with no constrained path, so a
# port with a slack of exactly 0 ps would lose its arc.
proc has_path { rise fall } {
  return [expr { $rise ne "" && $fall ne "" && ($rise != 0 || $fall != 0) }]
}

proc model_cap { port } {
  global scene
  set net [get_nets -quiet [get_full_name $port]]
  if { $net eq "" } {
    return 0.000
  }
  return [format %.3f [expr { [$net pin_capacitance $scene max] * 1e15 }]]
}

# OUTPUT ARCS
# An output arc is the worst arrival at each load of the table. The setup arc of an input is
# the worst delay from it to a register, read from its slack against the input limit. These
# equal the arcs of write_timing_model, which times every input on its own and did not finish
# on a store group. Hold arcs are not written.
set loads {1.44 2.88 5.76 11.52 23.04 46.08 92.16}

# COMBINATIONAL ARCS
# An input with a path to an output gets a combinational arc with the worst delay to that
# output at each load of the table. The budget above has removed the input delays, so the
# arrival at the output is the delay of the path alone. The clock arcs of these outputs are
# then read from the clock alone, and the setup arcs of these inputs from the registers alone.
set comb_arcs [dict create]
set comb_outputs {}
set comb_inputs {}
foreach path_end [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] \
    -group_path_count 100000 -endpoint_path_count 1] {
  lappend comb_outputs [get_full_name [$path_end pin]]
}
foreach output $comb_outputs {
  foreach start [get_fanin -to [get_ports $output] -startpoints_only -flat] {
    set port [get_ports -quiet [get_full_name $start]]
    if { $port eq "" || [get_full_name $port] eq "i_clk" } {
      continue
    }
    set values {}
    foreach load $loads {
      set_load $load [get_ports $output]
      set path_end [lindex [find_timing_paths -from $port -to [get_ports $output]] 0]
      if { $path_end ne "" } {
        lappend values [expr { [$path_end data_arrival_time] * 1e12 }] \
          [get_property [get_ports $output] slew_max_rise] [get_property [get_ports $output] slew_max_fall]
      }
    }
    if { [llength $values] == 3 * [llength $loads] } {
      dict set comb_arcs $output [get_full_name $port] $values
      lappend comb_inputs [get_full_name $port]
    }
    set_load 0 [get_ports $output]
  }
}

# Worst slack in picoseconds of the paths selected by the arguments, empty if there is none.
proc path_slack { args } {
  set path_end [lindex [find_timing_paths {*}$args] 0]
  if { $path_end eq "" } {
    return ""
  }
  return [expr { [$path_end slack] * 1e12 }]
}

set output_arcs [dict create]
foreach load $loads {
  set_load $load [all_outputs]
  foreach port [all_outputs] {
    if { [get_full_name $port] in $comb_outputs } {
      set rise [path_slack -from [get_clocks core_clock] -rise_to $port]
      set fall [path_slack -from [get_clocks core_clock] -fall_to $port]
    } else {
      set rise [get_property $port slack_max_rise]
      set fall [get_property $port slack_max_fall]
    }
    dict lappend output_arcs [get_full_name $port] [list $rise $fall \
      [get_property $port slew_max_rise] [get_property $port slew_max_fall]]
  }
}
set_load 0 [all_outputs]

proc arc_table { kind points index } {
  global output_limit
  set values {}
  foreach point $points {
    set value [lindex $point $index]
    if { $index < 2 } {
      set value [expr { $output_limit - $value }]
    }
    lappend values [format %.3f $value]
  }
  return "$kind\(load_table) { values(\"[join $values {, }]\"); }"
}

# PORTS BY BUS
set buses [dict create]
set scalars {}
foreach port [get_ports *] {
  set name [get_full_name $port]
  if { [regexp {^(.+)\[(\d+)\]$} $name -> bus index] } {
    dict lappend buses $bus [list $index $port]
  } else {
    lappend scalars $port
  }
}

# The arcs of one input are a flat list of (delay, rise slew, fall slew) per load.
proc comb_timing { related values indent } {
  set delays {}
  set rise_slews {}
  set fall_slews {}
  foreach {delay rise fall} $values {
    lappend delays [format %.3f $delay]
    lappend rise_slews [format %.3f $rise]
    lappend fall_slews [format %.3f $fall]
  }
  set text "${indent}  timing() {\n${indent}    related_pin : \"$related\";\n"
  append text "${indent}    timing_sense : non_unate;\n${indent}    timing_type : combinational;\n"
  append text "${indent}    cell_rise(load_table) { values(\"[join $delays {, }]\"); }\n"
  append text "${indent}    cell_fall(load_table) { values(\"[join $delays {, }]\"); }\n"
  append text "${indent}    rise_transition(load_table) { values(\"[join $rise_slews {, }]\"); }\n"
  append text "${indent}    fall_transition(load_table) { values(\"[join $fall_slews {, }]\"); }\n"
  append text "${indent}  }\n"
  return $text
}

proc pin_group { port indent } {
  global input_limit output_limit
  set name [get_full_name $port]
  set direction [get_property $port direction]
  set text "${indent}pin(\"$name\") {\n${indent}  direction : $direction;\n"
  if { $direction eq "input" } {
    append text "${indent}  capacitance : [model_cap $port];\n"
    if { $name eq "i_clk" } {
      append text "${indent}  clock : true;\n"
    } else {
      global comb_inputs
      if { $name in $comb_inputs } {
        set rise [path_slack -rise_from $port -to [all_registers -data_pins]]
        set fall [path_slack -fall_from $port -to [all_registers -data_pins]]
      } else {
        set rise [get_property $port slack_max_rise]
        set fall [get_property $port slack_max_fall]
      }
      if { [has_path $rise $fall] } {
        append text "${indent}  timing() {\n${indent}    related_pin : \"i_clk\";\n"
        append text "${indent}    timing_type : setup_rising;\n"
        append text "${indent}    rise_constraint(scalar) { values(\"[model_value [expr { $input_limit - $rise }]]\"); }\n"
        append text "${indent}    fall_constraint(scalar) { values(\"[model_value [expr { $input_limit - $fall }]]\"); }\n"
        append text "${indent}  }\n"
      }
    }
  } elseif { $direction eq "output" } {
    global output_arcs
    set points [dict get $output_arcs $name]
    if { [has_path [lindex $points 0 0] [lindex $points 0 1]] } {
      append text "${indent}  timing() {\n${indent}    related_pin : \"i_clk\";\n"
      append text "${indent}    timing_type : rising_edge;\n"
      append text "${indent}    [arc_table cell_rise $points 0]\n"
      append text "${indent}    [arc_table cell_fall $points 1]\n"
      append text "${indent}    [arc_table rise_transition $points 2]\n"
      append text "${indent}    [arc_table fall_transition $points 3]\n"
      append text "${indent}  }\n"
    }
    global comb_arcs
    if { [dict exists $comb_arcs $name] } {
      dict for {related points} [dict get $comb_arcs $name] {
        append text [comb_timing $related $points $indent]
      }
    }
  }
  append text "${indent}}\n"
  return $text
}

# LIBERTY
set out [open $env(STA_MODEL_OUT) w]
puts $out "library ($model_name) {"
puts $out "  delay_model : table_lookup;"
puts $out "  capacitive_load_unit (1,fF);"
puts $out "  time_unit : \"1ps\";"
puts $out "  voltage_unit : \"1v\";"
puts $out "  current_unit : \"1mA\";"
puts $out "  pulling_resistance_unit : \"1kohm\";"
puts $out "  leakage_power_unit : \"1pW\";"
puts $out "  input_threshold_pct_rise : 50;"
puts $out "  input_threshold_pct_fall : 50;"
puts $out "  output_threshold_pct_rise : 50;"
puts $out "  output_threshold_pct_fall : 50;"
puts $out "  slew_lower_threshold_pct_rise : 10;"
puts $out "  slew_lower_threshold_pct_fall : 10;"
puts $out "  slew_upper_threshold_pct_rise : 90;"
puts $out "  slew_upper_threshold_pct_fall : 90;"
puts $out "  nom_process : 1.0;"
puts $out "  nom_temperature : 100.0;"
puts $out "  nom_voltage : 0.63;"
puts $out "  lu_table_template(load_table) {\n    variable_1 : total_output_net_capacitance;"
puts $out "    index_1(\"[join $loads {, }]\");\n  }"
dict for {bus bits} $buses {
  set width [llength $bits]
  puts $out "  type (\"$bus\") {\n    base_type : array;\n    data_type : bit;\n    bit_width : $width;"
  puts $out "    bit_from : [expr { $width - 1 }];\n    bit_to : 0;\n  }"
}
puts $out "  cell (\"$model_name\") {\n    is_macro_cell : true;"
foreach port $scalars {
  puts -nonewline $out [pin_group $port "    "]
}
dict for {bus bits} $buses {
  set direction [get_property [lindex $bits 0 1] direction]
  puts $out "    bus(\"$bus\") {\n      bus_type : $bus;\n      direction : $direction;"
  foreach bit [lsort -integer -decreasing -index 0 $bits] {
    puts -nonewline $out [pin_group [lindex $bit 1] "      "]
  }
  puts $out "    }"
}
puts $out "  }\n}"
close $out
