source $::env(SCRIPTS_DIR)/synth_preamble.tcl
read_rtlil $::env(SLICE_BATCH).rtlil
# The cell interfaces let the checks below see the outputs of the mapped cells.
read_liberty -overwrite -setattr liberty_cell -lib {*}$::env(LIB_FILES)

# FINE SYNTHESIS
set synth_full_args [concat [env_var_or_empty SYNTH_ARGS] \
  "-extra-map $::env(FLOW_HOME)/platforms/common/lcu_kogge_stone.v"]
synth -run fine: {*}$synth_full_args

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
tee -o $::env(SLICE_BATCH)/synth_check.txt check
tee -o $::env(SLICE_BATCH)/synth_stat.txt stat {*}$lib_args
check -assert -mapped
write_verilog -nohex -nodec $::env(SLICE_BATCH)/netlist.v
