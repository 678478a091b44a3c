foreach lef $env(REPAIR_LEFS) {
  read_lef $lef
}
foreach lib [concat $env(STA_LIBS) $env(STA_MODELS)] {
  read_liberty $lib
}

# TIMING MODEL VIEWS
# OpenROAD links only cells with a LEF view, so each timing model gets an abstract with one
# small pin shape per port bit. Nothing is placed, so its size and shapes are never used.
foreach lib $env(STA_MODELS) {
  set model [file tail [file dirname $lib]]
  set lef_file [file join [file dirname $env(REPAIR_NETLIST)] $model.lef]
  set channel [open $lef_file w]
  puts $channel "VERSION 5.8 ;\nBUSBITCHARS \"\[\]\" ;\nDIVIDERCHAR \"/\" ;"
  puts $channel "MACRO $model\n  CLASS BLOCK ;\n  ORIGIN 0 0 ;\n  SIZE 100 BY 100 ;"
  foreach pin [get_lib_pins $model/*] {
    if { [$pin is_bus] } {
      continue
    }
    set name [get_name $pin]
    set direction [string toupper [get_property $pin direction]]
    puts $channel "  PIN $name\n    DIRECTION $direction ;\n    PORT\n      LAYER M4 ;"
    puts $channel "        RECT 0 0 0.1 0.1 ;\n    END\n  END $name"
  }
  puts $channel "END $model\nEND LIBRARY"
  close $channel
  read_lef $lef_file
}

foreach netlist $env(STA_NETLIST) {
  read_verilog $netlist
}
link_design $env(DESIGN_NAME)
read_sdc $env(SDC_FILE)

# INPUT BUDGET
# One path delay limit from all data inputs replaces the input delays, as in the timing run,
# because the search time of OpenSTA grows with the square of the number of input delays.
set budget_inputs [all_inputs -no_clocks]
unset_input_delay -clock core_clock $budget_inputs
set_max_delay [expr { $clk_period - $io_max }] -from $budget_inputs
set_min_delay [expr { -$io_min }] -from $budget_inputs

# REPAIR
# No placement has been made, so every wire has zero length and only pin loads count. A unit
# that is timed as a model in its parent also gets a buffer on every input, so that its model
# pins load the parent with one buffer each.
if { [info exists env(REPAIR_INPUTS)] && $env(REPAIR_INPUTS) ne "" } {
  buffer_ports -inputs
}
tee -variable repair_log "repair_design $env(REPAIR_ARGS)"
set resized 0
set inserted 0
regexp {Resized (\d+) instances} $repair_log -> resized
regexp {Inserted (\d+) buffers} $repair_log -> inserted
puts [format "REPAIR %s inserted=%d resized=%d" $env(DESIGN_NAME) $inserted $resized]

write_verilog $env(REPAIR_NETLIST)
