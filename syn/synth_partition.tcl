source $::env(SCRIPTS_DIR)/synth_preamble.tcl
read_checkpoint $::env(RESULTS_DIR)/1_1_yosys_canonicalize.rtlil

hierarchy -check -top $::env(DESIGN_NAME)

# COARSE AND FINE SYNTHESIS
set synth_full_args [concat [env_var_or_empty SYNTH_ARGS] \
  "-extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v"]
synth -flatten -run :fine {*}$synth_full_args

json -o $::env(RESULTS_DIR)/mem.json
exec -- $::env(PYTHON_EXE) $::env(SCRIPTS_DIR)/mem_dump.py \
  --max-bits $::env(SYNTH_MEMORY_MAX_BITS) $::env(RESULTS_DIR)/mem.json

synth -top $::env(DESIGN_NAME) -run fine: {*}$synth_full_args

chformal -remove
delete t:\$print

# PARTITION
# Each entry of SYNTH_PARTITION is a wire pattern and a slice width. With a width, every
# that many bits of the matching wires start one slice. With a width of 0, the % in the
# pattern stands for the slice index. A slice holds the input cone of its bits up to the
# output ports and black boxes, and the registers that its bits feed. A cell in the cones
# of two slices stays with the last one, and the other slice reads it through a port.
# Wires are split into bits first. With whole wires as submodule ports, a group of four
# index units came out of ABC with 40% more cells.
set partition_in $::env(OBJECTS_DIR)/partition_in.rtlil
set partition_out $::env(OBJECTS_DIR)/partition_out.rtlil
splitnets
write_rtlil $partition_in
design -reset
exec $::env(PYTHON_EXE) $::env(PROJECT_ROOT)/syn/partition.py --top $::env(DESIGN_NAME) \
  --partition $::env(SYNTH_PARTITION) --blackboxes [env_var_or_empty SYNTH_BLACKBOXES] \
  $partition_in $partition_out >@ stdout
read_rtlil $partition_out
hierarchy -top $::env(DESIGN_NAME)
file delete $partition_in $partition_out

submod
stat -top $::env(DESIGN_NAME)

# TECHNOLOGY MAPPING
renames -wire
opt -purge

if { [env_var_exists_and_non_empty LATCH_MAP_FILE] } {
  techmap -map $::env(LATCH_MAP_FILE)
}
if { [env_var_exists_and_non_empty DFF_LIB_FILE] } {
  dfflibmap -liberty $::env(DFF_LIB_FILE) {*}$lib_dont_use_args
} else {
  dfflibmap {*}$lib_args {*}$lib_dont_use_args
}
opt
setundef -zero

log_cmd abc {*}$abc_args

splitnets
opt_clean -purge
hilomap -singleton \
  -hicell {*}$::env(TIEHI_CELL_AND_PORT) \
  -locell {*}$::env(TIELO_CELL_AND_PORT)
if { $::env(SYNTH_INSBUF) } {
  insbuf -buf {*}$::env(MIN_BUF_CELL_AND_PORTS)
}

# REPORTS AND NETLIST
tee -o $::env(REPORTS_DIR)/synth_check.txt check
tee -o $::env(REPORTS_DIR)/synth_stat.txt stat {*}$lib_args -top $::env(DESIGN_NAME)
check -assert -mapped
write_verilog -nohex -nodec $::env(RESULTS_DIR)/1_2_yosys.v
log_cmd exec cp $::env(SDC_FILE) $::env(RESULTS_DIR)/1_synth.sdc
