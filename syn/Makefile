PROJECT_ROOT := $(abspath ..)
# The full HD build is several million cells, so units are synthesized and timed one at a time.
# The engine array, syndrome store and window at E = 64 are too large for a routine run (the
# array is still in elaboration after 20 minutes and the window passes 8 GB), so they run only
# when named in UNITS.
UNITS ?= msn_regs msn_perf_mon msn_tx_ingress msn_frame_builder msn_hd_encoder msn_tx_gearbox \
  msn_rx_aligner msn_rx_deframer msn_rx_egress msn_hd_engine msn_hd_scheduler
BLOCKS ?= msn_regs msn_perf_mon msn_tx_gearbox msn_rx_aligner msn_hd_engine
WORK ?= $(PROJECT_ROOT)/build/syn

NLDM_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
STA_LIBS := $(wildcard $(NLDM_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*) $(NLDM_DIR)/fakeregfile_128x64.lib
RTL_FILES := $(wildcard $(PROJECT_ROOT)/rtl/*.sv $(PROJECT_ROOT)/rtl/*/*.sv) $(PROJECT_ROOT)/rtl/msn_fec_hd.f

export PROJECT_ROOT

.PHONY: synth pnr
.NOTPARALLEL:

# SYNTHESIS AND TIMING
synth: $(addprefix $(WORK)/,$(addsuffix /timing.rpt,$(UNITS)))
	grep -h "^SUMMARY" $^ > $(WORK)/summary.txt
	cat $(WORK)/summary.txt

$(WORK)/%/timing.rpt: $(RTL_FILES) config.mk constraint.sdc sta.tcl
	mkdir -p $(WORK)/$*
	cd $(WORK)/$* && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
	  DESIGN_NAME=$* WORK_HOME=$(WORK)/$* synth > $(WORK)/$*/synth.log
	DESIGN_NAME=$* STA_LIBS="$(STA_LIBS)" SDC_FILE=$(PROJECT_ROOT)/syn/constraint.sdc \
	  STA_NETLIST=$(WORK)/$*/results/asap7/$*/base/1_2_yosys.v \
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
