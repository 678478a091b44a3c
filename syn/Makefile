PROJECT_ROOT := $(abspath ..)
# The full HD build is several million cells and does not fit in one Yosys run, so units are
# synthesized and timed one at a time. The syndrome store, engine array and window at E = 64
# take too long and too much memory for a routine run, so they run only when named in UNITS
# (HD_UNITS names all three).
UNITS ?= msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_tx_gearbox msn_rx_aligner \
  msn_rx_deframer msn_rx_egress msn_hd_engine msn_hd_scheduler msn_hd_encoder
HD_UNITS := msn_hd_syndrome_store msn_hd_engine_array msn_hd_window
SD_UNITS := msn_sd_encoder msn_sd_engine msn_sd_decoder
# Layout blocks. The conflict record is placed only, and anything larger does not fit in memory.
BLOCKS ?= msn_regs msn_perf_mon msn_hd_scheduler msn_sd_eng_algebra msn_sd_eng_syndrome msn_hd_engine \
  msn_hd_window_bank msn_hd_window_band_row msn_sd_eng_select msn_sd_eng_metric msn_hd_synd_group_e1 \
  msn_hd_conflict_record

# BLACK BOXES
# A module listed for a unit is synthesized once as a unit of its own and kept as a black box
# in the parent. The parent is timed with the black box netlists linked in, so every path
# through their ports is checked. A black box may have black boxes of its own.
BLACKBOXES_msn_hd_engine_array := msn_hd_engine msn_hd_conflict_record
BLACKBOXES_msn_hd_syndrome_store := msn_hd_synd_group msn_hd_synd_commit
BLACKBOXES_msn_hd_window := msn_hd_window_plane msn_hd_window_band msn_hd_window_out
BLACKBOXES_msn_hd_window_plane := msn_hd_window_bank
BLACKBOXES_msn_hd_window_band := msn_hd_window_band_row
BLACKBOXES_msn_sd_decoder := msn_sd_engine msn_sd_dec_buffers msn_sd_dec_output
# The SD engine is about 483,000 generic cells, so each of its stages is a black box.
BLACKBOXES_msn_sd_engine := msn_sd_eng_select msn_sd_eng_syndrome msn_sd_eng_algebra msn_sd_eng_metric \
  msn_sd_eng_extrinsic
# A black box with many instances is timed in its parent as the OpenSTA timing model of its own
# netlist, because linking every instance netlist takes more memory than a synthesis slot has.
# The model keeps the delay from each port to the registers and the combinational arcs.
MODELS_msn_hd_engine_array := msn_hd_engine
MODELS_msn_hd_syndrome_store := msn_hd_synd_group msn_hd_synd_commit
MODELS_msn_hd_window_plane := msn_hd_window_bank
MODELS_msn_hd_window_band := msn_hd_window_band_row
MODELS_msn_sd_decoder := msn_sd_engine
MODELS_msn_sd_engine := msn_sd_eng_algebra
# write_timing_model times every input on its own and had not finished a store group after
# 19 minutes. The models of the store group and the commit unit are therefore written by
# syn/port_model.tcl from the slack of each port in the timing run, which gives the same setup
# arcs in a few timing updates.
PORT_MODELS := msn_hd_synd_group msn_hd_synd_commit
# Netlists and models that the timing run of a unit links, through every level of black boxes.
box_netlists = $(foreach box,$(filter-out $(MODELS_$(1)),$(BLACKBOXES_$(1))),$(box) $(call box_netlists,$(box)))
box_models = $(MODELS_$(1)) \
  $(foreach box,$(filter-out $(MODELS_$(1)),$(BLACKBOXES_$(1))),$(call box_models,$(box)))
box_units = $(foreach box,$(BLACKBOXES_$(1)),$(box) $(call box_units,$(box)))
TOP_UNITS := $(HD_UNITS) $(SD_UNITS)
LARGE_BOXES := $(sort $(foreach unit,$(TOP_UNITS),$(call box_units,$(unit))))

# TOP LEVEL
# The HD top is timed from its own netlist, in which every unit is a black box linked as the timing
# model of its own netlist, so that every path between units sees the arcs of its real driver and
# load. The decoder is timed in the same way from its four units. Models of the large units are
# written from their port slack. The others come from write_timing_model, which keeps the paths
# that pass through a unit from input to output.
HD_TOP_BOXES := msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_hd_encoder msn_tx_gearbox \
  msn_rx_aligner msn_rx_deframer msn_hd_decoder msn_rx_egress msn_rx_latency msn_prbs_checker
BLACKBOXES_msn_fec_hd := $(HD_TOP_BOXES)
MODELS_msn_fec_hd := $(HD_TOP_BOXES)
BLACKBOXES_msn_hd_decoder := msn_hd_scheduler $(HD_UNITS)
MODELS_msn_hd_decoder := $(BLACKBOXES_msn_hd_decoder)
PORT_MODELS += msn_hd_decoder $(HD_UNITS)

# The SD top is timed in the same way. It shares units with the HD build at other parameters, so
# it runs with BUILD_SD=1, which builds every unit from the SD file list and parameters in a work
# folder of its own (make synth BUILD_SD=1 UNITS=msn_fec_sd).
SD_TOP_BOXES := msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_sd_encoder msn_tx_gearbox \
  msn_rx_aligner msn_rx_deframer msn_sd_decoder msn_rx_egress msn_rx_latency msn_prbs_checker
BLACKBOXES_msn_fec_sd := $(SD_TOP_BOXES)
MODELS_msn_fec_sd := $(SD_TOP_BOXES)
PORT_MODELS += msn_sd_decoder
BUILD_SD ?= 0
ifeq ($(BUILD_SD),1)
WORK ?= $(PROJECT_ROOT)/build/syn_sd
$(foreach unit,msn_fec_sd $(SD_TOP_BOXES),$(eval FILE_LIST_$(unit) := rtl/msn_fec_sd.f))
PARAMS_msn_regs := BUILD_SD 1 ENGINES msn_sd_pkg::SD_ENGINES
PARAMS_msn_frame_builder := RESET_MODE msn_pkg::MODE_RESET_SD
PARAMS_msn_tx_gearbox := LINE_W msn_pkg::SD_LINE_SAMPLES
PARAMS_msn_rx_latency := LINE_W msn_pkg::SD_LINE_SAMPLES
$(foreach unit,msn_rx_aligner msn_rx_deframer msn_rx_egress,$(eval PARAMS_$(unit) := BUILD_SD 1))
endif

TOPS := msn_fec_hd msn_fec_sd
ALL_BOXES := $(sort $(foreach unit,$(TOP_UNITS) $(TOPS),$(call box_units,$(unit))))
ALL_MODELS := $(sort $(foreach unit,$(TOP_UNITS) $(TOPS) $(ALL_BOXES),$(MODELS_$(unit))))
# SAT-based resource sharing ran for over ten minutes on the array shell without finishing,
# so the large units and their black boxes are synthesized flat without it. The whole syndrome
# store ran out of 8 GB in the coarse passes, so each group of index units is a black box. The
# window plane and band repeat a bank or a row 1,024 and 64 times, and these are black boxes, so
# ABC maps each of them once. They keep the ABC speed script. The area script ran out of 8 GB in
# ABC on a store group and on the window output unit.
FLAT_ARGS := SYNTH_HIERARCHICAL=0 SYNTH_ARGS="-noabc -noshare"
$(foreach unit,$(TOP_UNITS) $(TOPS) msn_hd_decoder \
  $(filter-out msn_hd_engine msn_hd_conflict_record msn_sd_engine,$(LARGE_BOXES)), \
  $(eval FLOW_ARGS_$(unit) := $(FLAT_ARGS)))
# ABC did not finish a whole store group in 40 minutes, so the group is cut before mapping into
# the cones of its 64 index units (41 bits of the next value of each slot register), and ABC
# maps them one at a time. The commit unit is cut in the same way into the own terms of each
# engine and every 512 bits of its hit vectors.
# A unit with its own synthesis script names the script first and then the files it uses.
SYNTH_FILES_msn_hd_synd_group := $(PROJECT_ROOT)/syn/synth_partition.tcl partition.py
FLOW_ARGS_msn_hd_synd_group += SYNTH_PARTITION="*.synd_nxt 41"
SYNTH_FILES_msn_hd_synd_commit := $(SYNTH_FILES_msn_hd_synd_group)
FLOW_ARGS_msn_hd_synd_commit += SYNTH_PARTITION="o_own_synd 41 o_*_hits 512"
# Yosys reads the commit unit's scale tables (64 entries of 400 bits) as ROMs, which it maps to
# logic, so the unit takes a higher memory limit.
FLOW_ARGS_msn_hd_synd_commit += SYNTH_MEMORY_MAX_BITS=32768
# The store shell is cut on the word-level netlist into the read select of each engine and the
# check terms of each eight index units, and each batch of slices is mapped by a Yosys run of
# its own.
SYNTH_FILES_msn_hd_syndrome_store := $(PROJECT_ROOT)/syn/synth_slices.tcl synth_slice_map.tcl partition.py
FLOW_ARGS_msn_hd_syndrome_store += \
  SYNTH_PARTITION="g_read?%?.unit 0 check_index_nonzero_r 8" SYNTH_SLICE_JOBS=2
# The register block has over 1,300 ports, more than the pin slots of a die at 50% use.
PNR_ARGS_msn_regs := CORE_UTILIZATION=30
$(foreach unit,$(SD_UNITS) $(BLACKBOXES_msn_sd_decoder) $(BLACKBOXES_msn_sd_engine), \
  $(eval FILE_LIST_$(unit) := rtl/msn_fec_sd.f))
$(foreach unit,$(BLACKBOXES_msn_sd_engine),$(eval FLOW_ARGS_$(unit) := $(FLAT_ARGS)))
ALL_UNITS := $(sort $(UNITS) $(TOP_UNITS) $(ALL_BOXES))

# REPAIR
# These units hold the macros of the SD build, whose pin loads ABC does not see when it sizes
# the cells that drive them. Each one is also repaired by OpenROAD repair_design without
# placement and timed again, and repaired.rpt gives its figures after repair.
REPAIR_UNITS := msn_sd_dec_buffers msn_sd_dec_output msn_sd_decoder msn_hd_window_plane \
  msn_hd_window_band msn_hd_window msn_hd_synd_group msn_hd_syndrome_store msn_hd_decoder
# The HD decoder drives i_rst_n of the engine array model, 68 pins and about 300 fF, which ABC
# does not see either.
# The window plane drives each clear and write address bit to all 1,024 bank models from one
# cell, and resizing alone cannot fix such a net, so the window units are also buffered.
$(foreach unit,msn_hd_window_plane msn_hd_window_band msn_hd_window, \
  $(eval REPAIR_ARGS_$(unit) := -pre_placement))
# ABC leaves the inputs of a store group unbuffered, so a group input pin loads its driver with
# up to 280 fF and the store drives eight of them from one cell. The group and the store are
# therefore buffered in the same way, the group also on its inputs, and the group model is
# written after its repair.
$(foreach unit,msn_hd_synd_group msn_hd_syndrome_store,$(eval REPAIR_ARGS_$(unit) := -pre_placement))
# Without placement, repair_design left the 300 fF reset net of the engine array model on the
# decoder's input buffer (a 2,163 ps slew), so the decoder is buffered in the same way.
REPAIR_ARGS_msn_hd_decoder := -pre_placement
LEF_DIR := $(FLOW_HOME)/platforms/asap7/lef
REPAIR_LEFS := $(LEF_DIR)/asap7_tech_1x_201209.lef $(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(LEF_DIR)/fakeregfile_128x64.lef

WORK ?= $(PROJECT_ROOT)/build/syn

NLDM_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS := $(wildcard $(NLDM_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*) $(NLDM_DIR)/fakeregfile_128x64.lib
RTL_FILES := $(wildcard $(PROJECT_ROOT)/rtl/*.sv $(PROJECT_ROOT)/rtl/*/*.sv $(PROJECT_ROOT)/rtl/*.f)

export PROJECT_ROOT

# Report of black box $(1) that its parent waits for. A model unit that is repaired writes its
# model again from the repaired netlist.
box_report = $(WORK)/$(1)/$(if $(filter $(1),$(filter $(REPAIR_UNITS),$(ALL_MODELS))),repaired,timing).rpt

# Timing run settings of unit $(1) on netlists $(2).
sta_env = DESIGN_NAME=$(1) STA_LIBS="$(STA_LIBS)" SDC_FILE=$(PROJECT_ROOT)/syn/constraint.sdc \
  STA_NETLIST="$(2)" \
  STA_MODELS="$(foreach unit,$(sort $(call box_models,$(1))),$(WORK)/$(unit)/model.lib)" \
  STA_MODEL_REPORTS="$(foreach unit,$(sort $(call box_models,$(1))),$(call box_report,$(unit)))"

.PHONY: synth pnr
.NOTPARALLEL:
.SECONDEXPANSION:

# SYNTHESIS AND TIMING
# A unit fails on a negative or missing slack, worst or register to register, in its final
# report, which for a repaired unit is the one after repair. Black boxes are checked as well.
# Every report is written before the check, so a parent is still timed when a black box fails.
synth_units := $(foreach unit,$(UNITS),$(call box_units,$(unit)) $(unit))
final_reports := $(foreach unit,$(synth_units),$(WORK)/$(unit)/$(if $(filter $(unit),$(REPAIR_UNITS)),repaired,timing).rpt)
synth: $(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(synth_units))) $(final_reports)
	grep -h "^SUMMARY\|^REPAIRED" $^ > $(WORK)/summary.txt
	status=0; for report in $(final_reports); do \
	  grep -Eq "^(SUMMARY|REPAIRED) .* slack_ps=[0-9]+ internal_ps=([0-9]+|none) " $$report || \
	  { echo "FAILED $$(basename $$(dirname $$report)) negative or missing slack" >> $(WORK)/summary.txt; \
	    status=1; }; \
	done; cat $(WORK)/summary.txt; exit $$status

# OpenSTA reads no parameters, so the ones Yosys writes on black box instances are removed.
$(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(ALL_UNITS))): $(WORK)/%/timing.rpt: \
  $(RTL_FILES) config.mk constraint.sdc sta.tcl $$(if $$(filter $$*,$$(PORT_MODELS)),port_model.tcl) \
  $$(SYNTH_FILES_$$*) \
  $$(foreach box,$$(BLACKBOXES_$$*),$$(call box_report,$$(box)))
	mkdir -p $(WORK)/$*
	cd $(WORK)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
	  DESIGN_NAME=$* WORK_HOME=$(WORK)/$* SYNTH_BLACKBOXES="$(BLACKBOXES_$*)" \
	  FILE_LIST=$(or $(FILE_LIST_$*),rtl/msn_fec_hd.f) \
	  VERILOG_TOP_PARAMS="$(PARAMS_$*)" $(FLOW_ARGS_$*) \
	  $(if $(SYNTH_FILES_$*),SYNTH_SCRIPT=$(firstword $(SYNTH_FILES_$*))) \
	  $(WORK)/$*/results/asap7/$*/base/1_2_yosys.v \
	  > $(WORK)/$*/synth.log
	perl -0pe 's/ #\(\n(\s*\.\w+\(\d+\x27b[01]+\),?\n)+\s*\)/ /g' \
	  $(WORK)/$*/results/asap7/$*/base/1_2_yosys.v > $(WORK)/$*/netlist.v
	$(call sta_env,$*,$(foreach unit,$(sort $(call box_netlists,$*)) $*,$(WORK)/$(unit)/netlist.v)) \
	  STA_MODEL_OUT="$(if $(filter $*,$(ALL_MODELS)),$(WORK)/$*/model.lib)" \
	  STA_MODEL_FORM=$(if $(filter $*,$(PORT_MODELS)),ports) \
	  sta -no_init -exit sta.tcl 2>&1 | grep -v "^Warning" > $@.tmp
	grep -q "^SUMMARY" $@.tmp
	mv $@.tmp $@

# The repair links the same netlists and models as the timing run, so a parent is repaired
# whole and does not use the repaired netlists of its black boxes.
$(addprefix $(WORK)/,$(addsuffix /repaired.rpt,$(REPAIR_UNITS))): $(WORK)/%/repaired.rpt: \
  $(WORK)/%/timing.rpt repair.tcl
	$(call sta_env,$*,$(foreach unit,$(sort $(call box_netlists,$*)) $*,$(WORK)/$(unit)/netlist.v)) \
	  REPAIR_LEFS="$(REPAIR_LEFS)" REPAIR_NETLIST=$(WORK)/$*/repaired.v REPAIR_ARGS="$(REPAIR_ARGS_$*)" \
	  REPAIR_INPUTS=$(filter $*,$(ALL_MODELS)) \
	  openroad -no_init -exit repair.tcl 2>&1 | grep -v "^\[WARNING STA-1212\]" > $(WORK)/$*/repair.log
	grep -q "^REPAIR $* " $(WORK)/$*/repair.log
	$(call sta_env,$*,$(WORK)/$*/repaired.v) \
	  STA_MODEL_OUT="$(if $(filter $*,$(ALL_MODELS)),$(WORK)/$*/model.lib)" \
	  STA_MODEL_FORM=$(if $(filter $*,$(PORT_MODELS)),ports) \
	  sta -no_init -exit sta.tcl 2>&1 | grep -v "^Warning" > $@.tmp
	grep -q "^SUMMARY" $@.tmp
	sed -i "s/^SUMMARY $* /REPAIRED $* $$(grep -o "inserted=.*" $(WORK)/$*/repair.log) /" $@.tmp
	mv $@.tmp $@

# LAYOUT
# Each block is laid out on its own from the same config and SDC, and syn/pnr_report.tcl then
# reads the results of the flow. A block that stops early still gets its line, with the last
# step it finished, and fails. The flow reads BLOCKS as its own list of hardened macros, so it
# is cleared for each run. Detailed routing of the register block on eight threads ran out of
# 4 GB, and that of the HD engine passed 5 GB on two, so the layout runs on PNR_CORES threads.
# PNR_TARGET names a flow target to stop at (grt stops after global routing).
PNR_CORES ?= 2
PNR_TARGET ?=
pnr_module = $(or $(PNR_MODULE_$(1)),$(1))
pnr_flow = cd $(WORK)/$(1) && TMPDIR=/tmp PNR_BLOCK=$(1) $(MAKE) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk DESIGN_NAME=$(call pnr_module,$(1)) WORK_HOME=$(WORK)/$(1) \
  BLOCKS= FILE_LIST=$(or $(FILE_LIST_$(1)),rtl/msn_fec_hd.f) VERILOG_TOP_PARAMS="$(PNR_PARAMS_$(1))" \
  NUM_CORES=$(PNR_CORES) $(PNR_ARGS_$(1))
pnr_stop = $(if $(PNR_STOP_$(1)),$(WORK)/$(1)/results/asap7/$(call pnr_module,$(1))/base/$(PNR_STOP_$(1)).odb)

# Reduced blocks
# The syndrome store group has no module for one index unit, so the group is laid out with E = 1,
# which keeps the slots, ingest chain and crossing terms of one unit at the product GF_M, NUM_S,
# SLOTS and BEAT_ROWS. Its crossing parity trees then take one engine instead of 64.
PNR_MODULE_msn_hd_synd_group_e1 := msn_hd_synd_group
PNR_PARAMS_msn_hd_synd_group_e1 := E 1

# Placement only
# The conflict record (83,818 cells) is placed globally and timed with estimated parasitics,
# because routing it needs more memory than the machine has.
PNR_STOP_msn_hd_conflict_record := 3_3_place_gp
# Setup repair in the floorplan step worked through 120 of 896 failing outputs in 12 minutes, so
# only the worst 5% of them are repaired for total slack.
PNR_ARGS_msn_hd_conflict_record := TNS_END_PERCENT=5

# Die size
# The bank macro is 33.6 um tall with a 2 um halo, more than the side of a square die at 50% use.
# The band row has about 3,100 ports, which need the edge of a die at 30% use.
PNR_ARGS_msn_hd_window_bank := CORE_UTILIZATION=20
PNR_ARGS_msn_hd_window_band_row := CORE_UTILIZATION=30
# One index unit has 1,933 ports, which need the edge of a die at 30% use.
PNR_ARGS_msn_hd_synd_group_e1 := CORE_UTILIZATION=30


# Every block is laid out and reported before the target fails on any of them.
pnr:
	status=0; for block in $(BLOCKS); do $(MAKE) pnr-$$block || status=1; done; \
	  cat $(foreach unit,$(BLOCKS),$(WORK)/$(unit)/pnr.rpt) > $(WORK)/pnr_summary.txt; \
	  cat $(WORK)/pnr_summary.txt; exit $$status

# The exit status of the flow is kept in flow.status and read by the report, which still writes
# the line of a block whose flow failed.
pnr-%:
	mkdir -p $(WORK)/$*
	$(call pnr_flow,$*) $(or $(PNR_TARGET),$(call pnr_stop,$*)) > $(WORK)/$*/pnr.log 2>&1; \
	  echo $$? > $(WORK)/$*/flow.status
	$(MAKE) pnr-report-$*

# Reads a finished block without running any step of the flow.
pnr-report-%:
	export PNR_FLOW_STATUS=$$(cat $(WORK)/$*/flow.status 2>/dev/null); $(call pnr_flow,$*) \
	  RUN_SCRIPT=$(PROJECT_ROOT)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=pnr_report run 2>&1 | \
	  grep "^PNR $* " > $(WORK)/$*/pnr.rpt || echo "PNR $* FAILED no report line" > $(WORK)/$*/pnr.rpt; \
	  cat $(WORK)/$*/pnr.rpt; ! grep -q FAILED $(WORK)/$*/pnr.rpt

# GATE-LEVEL RUNS
# These units run as netlists in one top-level test of each build, with the rest of the top in RTL
# (make gls in the top Makefile). They are the units whose netlists Verilator can hold. The HD
# engine and the conflict record are verilated once each as hierarchical blocks, and so is the SD
# engine with its five stage netlists.
GLS_TOP_UNITS_HD := msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_tx_gearbox \
  msn_rx_aligner msn_rx_deframer msn_rx_egress msn_rx_latency msn_prbs_checker msn_hd_scheduler \
  msn_hd_engine msn_hd_conflict_record
GLS_TOP_UNITS_SD := msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_sd_encoder \
  msn_tx_gearbox msn_rx_aligner msn_rx_deframer msn_rx_egress msn_rx_latency msn_prbs_checker \
  $(BLACKBOXES_msn_sd_engine)
GLS_TOP_UNITS := $(if $(filter 1,$(BUILD_SD)),$(GLS_TOP_UNITS_SD),$(GLS_TOP_UNITS_HD))
GLS_FILE_LIST := rtl/$(if $(filter 1,$(BUILD_SD)),msn_fec_sd,msn_fec_hd).f
GLS_TOP_OUT ?= $(PROJECT_ROOT)/build/gls_top/$(if $(filter 1,$(BUILD_SD)),sd,hd)

# GATE-LEVEL RESET CHECK
# Each unit netlist in WORK starts from X in Icarus, with the netlists of its black boxes linked, and
# its control outputs must be known in every one of the 16 cycles after a one-cycle reset. The check
# also expects a netlist of each unit in GLS_UNITS, and synthesizes the ones that are missing. Icarus
# takes about 10.5 kB per cell to compile a netlist, so a unit larger than GLS_MAX_CELLS with its
# black boxes does not fit in GLS_MEMORY_MB and is listed as not run, which fails the target.
GLS_UNITS ?= $(GLS_TOP_UNITS)
GLS_OUT ?= $(PROJECT_ROOT)/build/$(if $(filter 1,$(BUILD_SD)),gls_sd,gls)
GLS_MAX_CELLS ?= 270000
GLS_MEMORY_MB ?= 3000
GLS_ONLY ?=

.PHONY: gls gls-netlists
gls: $(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(GLS_UNITS)))
	python3 $(PROJECT_ROOT)/dv/tb/gls/run_gls.py --work $(WORK) --out $(GLS_OUT) --units "$(GLS_UNITS)" \
	  --only "$(GLS_ONLY)" --max-cells $(GLS_MAX_CELLS) --memory-mb $(GLS_MEMORY_MB) \
	  $(foreach unit,$(sort $(ALL_UNITS) $(TOPS) msn_hd_decoder), \
	    $(if $(BLACKBOXES_$(unit)),--boxes "$(unit)=$(BLACKBOXES_$(unit))"))

# Netlists of the top-level run, each behind a module with its RTL name and parameters, and the
# file list that takes them in place of their RTL.
gls-netlists: $(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(GLS_TOP_UNITS)))
	python3 $(PROJECT_ROOT)/dv/tb/gls/netlist_top.py --work $(WORK) --out $(GLS_TOP_OUT) \
	  --file-list $(GLS_FILE_LIST) --units "$(GLS_TOP_UNITS)" \
	  $(foreach unit,$(GLS_TOP_UNITS),$(if $(PARAMS_$(unit)),--params "$(unit)=$(PARAMS_$(unit))"))
