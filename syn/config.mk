export PLATFORM = asap7
export DESIGN_NAME ?= msn_regs
export DESIGN_NICKNAME = $(DESIGN_NAME)

FILE_LIST ?= rtl/msn_fec_hd.f
export VERILOG_FILES = $(addprefix $(PROJECT_ROOT)/,$(shell cat $(PROJECT_ROOT)/$(FILE_LIST)))
export VERILOG_DEFINES = -DSYNTHESIS -DMSN_ASAP7_MACROS
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1

# The transmit gearbox indexes a constant table of beat length masks, which Yosys infers as a
# ROM of 15,360 bits and then maps to logic.
export SYNTH_MEMORY_MAX_BITS = 16384

export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
