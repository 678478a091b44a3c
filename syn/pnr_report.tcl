source $::env(SCRIPTS_DIR)/load.tcl

# A reduced block is a module laid out under a name of its own.
if { [info exists ::env(PNR_BLOCK)] } {
  set unit $::env(PNR_BLOCK)
} else {
  set unit $::env(DESIGN_NAME)
}

# FLOW EXIT STATUS
# make pnr keeps the exit status of the flow in PNR_FLOW_STATUS. A block whose flow failed, or
# whose status is not known, fails even when its results look complete.
set reasons {}
set flow_exit unknown
if { [info exists ::env(PNR_FLOW_STATUS)] && [string is integer -strict $::env(PNR_FLOW_STATUS)] } {
  set flow_exit $::env(PNR_FLOW_STATUS)
}
if { $flow_exit ne "0" } {
  lappend reasons flow_exit
}

proc fail { message } {
  puts "PNR $::unit FAILED $message flow_exit=$::flow_exit"
  exit 1
}

proc read_text { path } {
  if { ![file readable $path] } {
    fail "missing [file tail $path]"
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# STEP LOGS
# A step log is renamed from its .tmp name and closed by the time line when the step ends,
# and a failed step also says that its command exited with an error. The flow also renames the
# log of a step that was killed, which then has no time line.
set steps {1_1_yosys_canonicalize 1_2_yosys 1_synth 2_1_floorplan 2_2_floorplan_macro
  2_3_floorplan_tapcell 2_4_floorplan_pdn 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp
  3_4_place_resized 3_5_place_dp 4_1_cts 5_1_grt 5_2_route 5_3_fillcell 6_1_fill 6_report}
set last_step none
set seconds 0.0
set peak_kb 0
foreach step $steps {
  set path $::env(LOG_DIR)/$step.log
  if { ![file exists $path] } {
    break
  }
  set text [read_text $path]
  if { [string match "*Command exited with non-zero status*" $text] } {
    break
  }
  set pattern {Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.}
  if { ![regexp -line $pattern $text -> hours minutes secs kb] } {
    fail "step=$last_step $step did not finish (no time line in $step.log)"
  }
  scan "0$hours $minutes $secs" "%d %d %f" hours minutes secs
  set seconds [expr { $seconds + 3600 * $hours + 60 * $minutes + $secs }]
  set peak_kb [expr { max($peak_kb, $kb) }]
  set last_step $step
}
set usage [format "time=%.1fmin peak=%.2fGB" [expr { $seconds / 60 }] [expr { $peak_kb / 1048576.0 }]]

proc count_cells { } {
  set cells 0
  set macros 0
  foreach inst [[ord::get_db_block] getInsts] {
    switch [[$inst getMaster] getType] {
      CORE {
        incr cells
      }
      BLOCK {
        incr macros
      }
    }
  }
  return "cells=$cells macros=$macros"
}

proc corner_slacks { } {
  set slacks {}
  foreach check {setup hold} min_max {-max -min} {
    foreach corner $::env(CORNERS) {
      set slack [sta::worst_slack -corner $corner $min_max]
      if { ![string is double -strict $slack] || abs($slack) > 1e6 } {
        fail "step=$::last_step no $check path at $corner"
      }
      set name ${check}_[string tolower $corner]
      if { $slack < 0 } {
        lappend ::reasons $name
      }
      lappend slacks [format "%s=%.0f" $name $slack]
    }
  }
  return [join $slacks]
}

# PLACED BLOCKS
# A block that stopped after a placement step is timed from that step's database with
# parasitics estimated from placement and ideal clocks, and still fails.
if { [lsearch {3_3_place_gp 3_4_place_resized 3_5_place_dp} $last_step] >= 0 } {
  load_design $last_step.odb 2_floorplan.sdc
  estimate_parasitics -placement
  puts "PNR $unit FAILED step=$last_step [count_cells] estimated [corner_slacks] flow_exit=$flow_exit $usage"
  exit 1
}
if { $last_step ne "6_report" } {
  fail "step=$last_step $usage"
}

# ROUTER VIOLATIONS
set matches [regexp -all -inline {Number of violations = (\d+)\.} [read_text $::env(LOG_DIR)/5_2_route.log]]
if { [llength $matches] == 0 } {
  fail "step=$last_step no violation count in 5_2_route.log"
}
set violations [lindex $matches end]
if { $violations != 0 } {
  lappend reasons drc
}

load_design 6_final.odb 6_final.sdc

# UNROUTED NETS
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [lsearch {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  set pin_count [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pin_count >= 2 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
if { $unrouted != 0 } {
  lappend reasons unrouted
}

# SLACK AT EACH CORNER
# The flow extracts one set of parasitics, which is read for every corner.
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file readable $spef] } {
  fail "step=$last_step missing 6_final.spef"
}
read_spef $spef
set figures "step=$last_step [count_cells] [corner_slacks] drc=$violations unrouted=$unrouted"
if { [llength $reasons] > 0 } {
  puts "PNR $unit FAILED reasons=[join $reasons ,] $figures flow_exit=$flow_exit $usage"
  exit 1
}
puts "PNR $unit $figures flow_exit=$flow_exit $usage"
