PROJECT_ROOT := $(abspath ..)
# The full HD build is several million cells and does not fit in one Yosys run, so units are
# synthesized and timed one at a time. The syndrome store, engine array and window at E = 64
# take too long and too much memory for a routine run, so they run only when named in UNITS
# (HD_UNITS names all three).
UNITS ?= msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_hd_encoder msn_tx_gearbox \
  msn_rx_aligner msn_rx_deframer msn_rx_egress msn_hd_engine msn_hd_scheduler
HD_UNITS := msn_hd_syndrome_store msn_hd_engine_array msn_hd_window
BLOCKS ?= msn_regs msn_perf_mon msn_tx_gearbox msn_rx_aligner msn_hd_engine

# BLACK BOXES
# A module listed for a unit is synthesized once as a unit of its own and kept as a black box
# in the parent. The parent is timed with the black box netlists linked in, so every path
# through their ports is checked.
BLACKBOXES_msn_hd_engine_array := msn_hd_engine msn_hd_conflict_record
BLACKBOXES_msn_hd_window := msn_hd_window_plane msn_hd_window_band msn_hd_window_out
PARAMS_msn_hd_engine := TAG_W 4
# SAT-based resource sharing ran for over ten minutes on the array shell without finishing,
# so the shell is synthesized flat without it.
FLOW_ARGS_msn_hd_engine_array := SYNTH_HIERARCHICAL=0 SYNTH_ARGS="-noabc -noshare"
ALL_UNITS := $(sort $(UNITS) $(HD_UNITS) $(foreach unit,$(HD_UNITS),$(BLACKBOXES_$(unit))))

WORK ?= $(PROJECT_ROOT)/build/syn

NLDM_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS := $(wildcard $(NLDM_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*) $(NLDM_DIR)/fakeregfile_128x64.lib
RTL_FILES := $(wildcard $(PROJECT_ROOT)/rtl/*.sv $(PROJECT_ROOT)/rtl/*/*.sv) $(PROJECT_ROOT)/rtl/msn_fec_hd.f

export PROJECT_ROOT

.PHONY: synth pnr
.NOTPARALLEL:
.SECONDEXPANSION:

# SYNTHESIS AND TIMING
synth: $(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(UNITS)))
	grep -h "^SUMMARY" $^ > $(WORK)/summary.txt
	cat $(WORK)/summary.txt

# OpenSTA reads no parameters, so the ones Yosys writes on black box instances are removed.
$(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(ALL_UNITS))): $(WORK)/%/timing.rpt: \
  $(RTL_FILES) config.mk constraint.sdc sta.tcl \
  $$(foreach box,$$(BLACKBOXES_$$*),$(WORK)/$$(box)/timing.rpt)
	mkdir -p $(WORK)/$*
	cd $(WORK)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
	  DESIGN_NAME=$* WORK_HOME=$(WORK)/$* SYNTH_BLACKBOXES="$(BLACKBOXES_$*)" \
	  VERILOG_TOP_PARAMS="$(PARAMS_$*)" $(FLOW_ARGS_$*) $(WORK)/$*/results/asap7/$*/base/1_2_yosys.v \
	  > $(WORK)/$*/synth.log
	perl -0pe 's/ #\(\n(\s*\.\w+\(\d+\x27b[01]+\),?\n)+\s*\)/ /g' \
	  $(WORK)/$*/results/asap7/$*/base/1_2_yosys.v > $(WORK)/$*/netlist.v
	DESIGN_NAME=$* STA_LIBS="$(STA_LIBS)" SDC_FILE=$(PROJECT_ROOT)/syn/constraint.sdc \
	  STA_NETLIST="$(foreach unit,$(BLACKBOXES_$*) $*,$(WORK)/$(unit)/netlist.v)" \
	  sta -no_init -exit sta.tcl 2>&1 | grep -v "^Warning" > $@.tmp
	grep -q "^SUMMARY" $@.tmp
	mv $@.tmp $@

# LAYOUT
pnr:
	for block in $(BLOCKS); do \
	  mkdir -p $(WORK)/$$block && cd $(WORK)/$$block && \
	  TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
	    DESIGN_NAME=$$block WORK_HOME=$(WORK)/$$block || exit 1; \
	done
