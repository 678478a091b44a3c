source $::env(SCRIPTS_DIR)/synth_preamble.tcl
read_checkpoint $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil

hierarchy -check -top $::env(DESIGN_NAME)

# COARSE SYNTHESIS
set synth_full_args [concat [env_var_or_empty SYNTH_ARGS] \
  "-extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v"]
synth -flatten -run :fine {*}$synth_full_args

json -o $::env(RESULTS_DIR)/mem.json
exec -- $::env(PYTHON_EXE) $::env(SCRIPTS_DIR)/mem_dump.py \
  --max-bits $::env(SYNTH_MEMORY_MAX_BITS) $::env(RESULTS_DIR)/mem.json

chformal -remove
delete t:\$print

# PARTITION
# The cut is made on the word-level netlist, because the ROMs of the store shell grow past the
# memory limit once the fine-grained passes turn them into gates. SYNTH_PARTITION has the same
# form as in synth_partition.tcl. A word-level cell goes to one slice whole, so wide cells are
# split by the use of their output bits and registers are split into single bits first.
# Otherwise a register that is read as a whole, such as the check terms, takes every cone
# behind it into one slice.
set top $::env(DESIGN_NAME)
set partition_in $::env(OBJECTS_DIR)/partition_in.rtlil
set partition_out $::env(OBJECTS_DIR)/partition_out.rtlil
splitcells
techmap t:\$dff t:\$dffe t:\$sdff t:\$sdffe t:\$sdffce t:\$adff t:\$adffe
splitnets
write_rtlil $partition_in
design -reset
exec $::env(PYTHON_EXE) $::env(PROJECT_ROOT)/syn/partition.py --top $top \
  --partition $::env(SYNTH_PARTITION) --blackboxes [env_var_or_empty SYNTH_BLACKBOXES] \
  $partition_in $partition_out >@ stdout
read_rtlil $partition_out
hierarchy -top $top
file delete $partition_in $partition_out

submod
stat -top $top

# SLICE BATCHES
# Every batch of slices is mapped by a Yosys run of its own, so only one batch is ever held as
# fine-grained gates. The rest of the top module is the last batch, with the slices as black
# boxes.
set batch_dir $::env(OBJECTS_DIR)/slices
file delete -force $batch_dir
file mkdir $batch_dir
set slices [lsort [tee -q -s result.string select -list-mod ${top}_slice_*]]
set batch_size [expr { [env_var_exists_and_non_empty SYNTH_SLICE_BATCH] ? \
  $::env(SYNTH_SLICE_BATCH) : 8 }]
set batches {}
for { set first 0 } { $first < [llength $slices] } { incr first $batch_size } {
  set name [format "batch_%03d" [llength $batches]]
  select {*}[lrange $slices $first [expr { $first + $batch_size - 1 }]]
  write_rtlil -selected $batch_dir/$name.rtlil
  select -clear
  lappend batches $name
}
blackbox ${top}_slice_*
write_rtlil $batch_dir/batch_top.rtlil
design -reset

# The top module is mapped first, beside the first slices, because it holds the whole ingest unit.
set batches [linsert $batches 0 batch_top]

set list_file [open $batch_dir/batches.txt w]
puts $list_file [join $batches "\n"]
close $list_file
set jobs [expr { [env_var_exists_and_non_empty SYNTH_SLICE_JOBS] ? $::env(SYNTH_SLICE_JOBS) : 1 }]
puts "Mapping [llength $slices] slices in [llength $batches] batches on $jobs jobs"
# The batch logs keep warnings and errors only, because the full log of the fine-grained
# passes runs to gigabytes.
exec sh -c "xargs -P $jobs -I @ sh -c 'mkdir -p $batch_dir/@ && \
  SLICE_BATCH=$batch_dir/@ OBJECTS_DIR=$batch_dir/@ /usr/bin/time -f \"@ %e s %M kB\" \
  $::env(YOSYS_EXE) -q -c $::env(PROJECT_ROOT)/syn/synth_slice_map.tcl > $batch_dir/@.log 2>&1 \
  || { tail -5 $batch_dir/@.log; exit 255; }; tail -1 $batch_dir/@.log' \
  < $batch_dir/batches.txt" >@ stdout

# REPORTS AND NETLIST
set netlists {}
set stats {}
set checks {}
foreach name $batches {
  lappend netlists $batch_dir/$name/netlist.v
  lappend stats $batch_dir/$name/synth_stat.txt
  lappend checks $batch_dir/$name/synth_check.txt
}
exec cat {*}$checks > $::env(REPORTS_DIR)/synth_check.txt
exec cat {*}$stats > $::env(REPORTS_DIR)/synth_stat.txt
exec cat {*}$netlists > $::env(RESULTS_DIR)/1_2_yosys.v
log_cmd exec cp $::env(SDC_FILE) $::env(RESULTS_DIR)/1_synth.sdc
