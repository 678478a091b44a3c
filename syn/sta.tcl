# Model and netlist lists may be empty or unset.
foreach name {STA_MODELS STA_MODEL_REPORTS STA_MODEL_OUT STA_MODEL_FORM} {
  if { ![info exists env($name)] } {
    set env($name) ""
  }
}

foreach lib $env(STA_LIBS) {
  read_liberty $lib
}
foreach lib $env(STA_MODELS) {
  read_liberty $lib
}
foreach netlist $env(STA_NETLIST) {
  read_verilog $netlist
}
link_design $env(DESIGN_NAME)
read_sdc $env(SDC_FILE)

# Cells, flops and macros of a unit timed as a model come from its own summary line.
set model_counts [dict create]
foreach report $env(STA_MODEL_REPORTS) {
  set channel [open $report r]
  regexp {(?:SUMMARY|REPAIRED) (\S+) (?:inserted=\d+ resized=\d+ )?cells=(\d+) flops=(\d+) macros=(\d+)} \
    [read $channel] -> name cells flops macros
  close $channel
  dict set model_counts $name [list $cells $flops $macros]
}

# A unit with no clock, or with no registers and no timing models, sits between registers of
# its parent, so its ports take no budget here. The parent links its netlist and times those
# paths end to end. The conflict record has a clock port for its assertions only.
set combinational [expr { [llength [all_registers -edge_triggered -cells]] == 0 \
  && [dict size $model_counts] == 0 }]
set input_max $io_max
set input_min $io_min
if { [get_ports -quiet i_clk] eq "" || $combinational } {
  set input_max 0
  set input_min 0
  set_output_delay 0 -clock core_clock [all_outputs]
}

# The model generator sets the port delays aside and times each input on its own, so the
# model is written before the input budget below replaces the input delays.
if { $env(STA_MODEL_OUT) ne "" && $env(STA_MODEL_FORM) ne "ports" } {
  write_timing_model $env(STA_MODEL_OUT)
}

# INPUT BUDGET
# OpenSTA makes a search tag for every input delay and leaves the delay out of the tag hash,
# so its search time grows with the square of the input count. The window plane, with 66,594
# inputs, had not finished after 50 minutes. The budget is therefore one path delay limit from
# all data inputs, which gives every input path the same slack as the input delay did. The
# limit ends at register inputs and outputs, because a path delay limit alone would also end at
# every unloaded pin.
set budget_inputs [all_inputs -no_clocks]
set budget_ends [concat [all_registers -data_pins] [all_outputs]]
unset_input_delay -clock core_clock $budget_inputs
set_max_delay [expr { $clk_period - $input_max }] -from $budget_inputs -to $budget_ends
set_min_delay [expr { -$input_min }] -from $budget_inputs -to $budget_ends

if { $env(STA_MODEL_OUT) ne "" && $env(STA_MODEL_FORM) eq "ports" } {
  source $env(PROJECT_ROOT)/syn/port_model.tcl
}

# SUMMARY LINE
proc register_name { pin } {
  regsub {\$_[A-Z0-9_]+_/(CLK|D)$} [get_full_name $pin] "" name
  return $name
}

set std_cells 0
set flops 0
set macros [llength [get_cells -hierarchical -filter "ref_name =~ fake*" *]]
foreach cell [get_cells -hierarchical *] {
  set ref [get_property $cell ref_name]
  if { [dict exists $model_counts $ref] } {
    lassign [dict get $model_counts $ref] model_cells model_flops model_macros
    incr std_cells $model_cells
    incr flops $model_flops
    incr macros $model_macros
  } elseif { [get_property $cell is_hierarchical] == 0 && ![string match fake* $ref] } {
    incr std_cells
  }
}
foreach cell [all_registers -edge_triggered -cells] {
  set ref [get_property $cell ref_name]
  if { ![string match fake* $ref] && ![dict exists $model_counts $ref] } {
    incr flops
  }
}
set path_end [lindex [find_timing_paths -path_delay max -sort_by_slack] 0]
set pins [[$path_end path] pins]
set levels 0
foreach pin $pins {
  if { [$pin is_driver] && ![$pin is_top_level_port] } {
    incr levels
  }
}
# A register path begins at the clock port, so its start is the register and its own
# output is not a logic level.
set start_pin [lindex $pins end]
if { [get_full_name $start_pin] eq "i_clk" } {
  set start_pin [lindex $pins end-1]
  incr levels -1
}
set slack_ps [format %.0f [expr { [$path_end slack] * 1e12 }]]
set start_name [register_name $start_pin]
set end_name [register_name [$path_end pin]]

# Port budgets are estimates, so the worst internal path is reported as well.
set internal_end ""
if { [llength [all_registers -edge_triggered -cells]] > 0 } {
  set internal_end [lindex [find_timing_paths -path_delay max -sort_by_slack \
    -from [all_registers -clock_pins] -to [all_registers -data_pins]] 0]
}
if { $internal_end eq "" } {
  set internal_ps none
} else {
  set internal_ps [format %.0f [expr { [$internal_end slack] * 1e12 }]]
}

puts [format "SUMMARY %s cells=%d flops=%d macros=%d slack_ps=%s internal_ps=%s levels=%d start=%s end=%s" \
  $env(DESIGN_NAME) $std_cells $flops $macros $slack_ps $internal_ps \
  $levels $start_name $end_name]

# PATH DETAIL
report_checks -path_delay max -group_path_count 5 -fields {fanout slew cap}
report_tns
report_wns
