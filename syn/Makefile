# Blocks laid out one at a time from one config and SDC; the full HD build is synthesized only.
PROJECT_ROOT := $(abspath ..)
BLOCKS ?= msn_regs msn_perf_mon msn_tx_gearbox msn_rx_aligner msn_hd_engine
WORK ?= $(PROJECT_ROOT)/build/syn

export PROJECT_ROOT

.PHONY: synth pnr

synth:
	mkdir -p $(WORK)/msn_fec_hd
	cd $(WORK)/msn_fec_hd && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk DESIGN_NAME=msn_fec_hd \
	  WORK_HOME=$(WORK)/msn_fec_hd synth

pnr:
	for block in $(BLOCKS); do \
	  mkdir -p $(WORK)/$$block && cd $(WORK)/$$block && \
	  TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
	    DESIGN_NAME=$$block WORK_HOME=$(WORK)/$$block || exit 1; \
	done
