SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
SIM_JOBS ?= $(JOBS)
PYTHON ?= python3
ENGINES ?= 64

HD_F := rtl/msn_fec_hd.f
HD_TOP := msn_fec_hd
# Units built ahead of their integration, linted on their own
LINT_UNITS :=

# A parameter check that fires stops the build, where -Wno-fatal would leave it a warning
VERILATOR_SIM := verilator --binary --timing --assert -Wno-fatal -Werror-USERERROR --x-assign unique \
  --x-initial unique -j $(JOBS)

# Unit and top-level testbenches build with coverage (dv/coverage/coverage.mk), and so do the mutant
# rows. COVERAGE=0 leaves it out.
COVERAGE ?= 1

# Loops of more than 16 iterations stay loops in the C++ of the HD top-level testbench. Unrolled, the
# loops over the 64 engines doubled the C++ and raised the front-end memory by half. The C++ is
# compiled at -O1, which takes about a third longer than -O0 per file, where -Os takes five times
# as long. Cold code (constructors, settle and the coverage set-up) stays at Verilator's -O0,
# because gcc optimizes cold functions for size. The coverage set-up, one function of 28,000 calls,
# took over 14 minutes of CPU at -O1 against 20 s at -O0.
# In the longest functions gcc spends much of its time in the alias queries of value numbering and
# dead-store elimination, so their limits are lowered from 1,000 and 256. Compiled back to back, the
# fast-path files took 440 s instead of 520 s, and the simulations ran at the same speed.
# Verilator's merging of duplicate logic is turned off in this build. It merged 12 signals, and its
# walk through the test coroutines (each test task is inlined into its fork) took 630 s of the 840 s
# that the verilation took. Each of those 12 signals now keeps its own random initial value instead
# of taking that of the signal it was merged into, so a test can take a branch that it did not take
# before. Note that rx_lock_256_4 now reaches line 178 of msn_rx_egress_slots.sv, once.
HD_SIM_OPTS := --unroll-count 16 -fno-dedup
HD_CXX_OPTS := "OPT_FAST=-O1 --param=sccvn-max-alias-queries-per-access=100 \
  --param=dse-max-alias-queries-per-store=32" OPT_GLOBAL=-O1

# Unit testbenches compile their C++ at -O1 too, because at Verilator's default -Os the engine array
# testbench took 23 minutes on two jobs, against 13 minutes at -O1, most of it in one settle function
# that stays at -O0 either way. The job count goes into -MAKEFLAGS too, because these flags replace
# the -j that Verilator would otherwise pass to its make.
UNIT_CXX_OPTS := OPT_FAST=-O1 OPT_GLOBAL=-O1
UNIT_OPTS := -MAKEFLAGS "-j$(JOBS) $(UNIT_CXX_OPTS)"

# COMPILE CACHE
# Testbench C++ compiles through ccache where it is installed, with the cache in the build folder.
# Paths under the tree are hashed relative to it, so the copies that make mutants builds hit the
# entries of make test. The unit testbenches keep Verilator from grouping their C++ into one file per
# compile job, because a one-line change would then miss a whole group.
ifneq ($(shell command -v ccache),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif
UNIT_CACHE_OPTS := --output-groups 0
UNIT_OPTS += $(UNIT_CACHE_OPTS)

# The HD unit testbenches split generated functions past 2,000 statements. Verilator kept the copy
# of the 512 stored syndromes in the syndrome store testbench as one function, which took 190 s to
# compile at -O1. With the split that build took 490 s of processor time instead of 750 s, with the
# same coverage database. A split at 500 statements was about as fast and one at 5,000 slower.
HD_UNIT_SPLIT := --output-split-cfuncs 2000

# The 64 engines of the HD top-level testbench are verilated and compiled once (rtl/msn_hd_sim.vlt).
# Verilator 5.052 compiles a marked module with parameters again for every instance, so the engine
# takes its tag width from the scheduler package and has no parameters. The engine array testbench
# does not use it, because verilated this way at 16 engines it passed 3.5 GB in Verilator, against
# 1.6 GB flat, and at 64 engines it passed 4.2 GB.
HD_SIM_VLT := rtl/msn_hd_sim.vlt
VERILATOR_HD_HIER := --hierarchical $(HD_SIM_VLT)

# Verilator 5.052 makes the two outputs of a hierarchical block separate targets of one rule, so a
# parallel build can verilate the block twice at once and compile a header that the other run is
# still writing. Builds with hierarchical blocks therefore verilate without --build, which verilates
# each block once, and then run the generated makefile: $(call HIER_MAKE,folder,top,make options).
VERILATOR_HIER = $(subst --binary,--cc --exe --main,$(VERILATOR_TB))
HIER_MAKE = $(MAKE) -C $(1) -f V$(2)_hier.mk -j$(JOBS) $(3) hier_build >> $(1)/build.log

SD_F := rtl/msn_fec_sd.f
SD_TOP := msn_fec_sd
# The 16 Chase-Pyndiah engines of the SD decoder are verilated and compiled once (rtl/msn_sd_sim.vlt).
# Flat, the decoder gave 352 MB of C++ and took 40 minutes or more to compile at -O0.
SD_SIM_VLT := rtl/msn_sd_sim.vlt
VERILATOR_SD_HIER := --hierarchical $(SD_SIM_VLT)
# SD units linted and elaborated on their own
SD_UNITS := msn_sd_encoder msn_sd_engine
SD_UNIT_TESTS := tb_msn_sd_encoder tb_msn_sd_engine
SD_ONLY_TESTS := tb_msn_sd_decoder
SD_DECODER_SEEDS := 1 2 3
UNIT_TESTS := $(filter-out $(SD_UNIT_TESTS) $(SD_ONLY_TESTS),$(basename $(notdir $(wildcard dv/tb/unit/tb_*.sv))))

.PHONY: conflict-rules all lint elab test unit top test-dec-full lint-sd elab-sd test-sd top-sd regs-header longrun model mutants mutants-draw synth pnr gls clean formal

all: lint test elab

# Top-level test lists. make test runs the CI lists, and make regress runs every list of a build.
HD_TESTS := dv/tests/tests.txt
SD_TESTS := dv/tests/tests_sd.txt
HD_DEC_FULL_TESTS := dv/tests/tests_dec_full.txt
HD_REGRESS_TESTS := $(HD_TESTS) dv/tests/tests_regress.txt $(HD_DEC_FULL_TESTS)
SD_REGRESS_TESTS := $(SD_TESTS) dv/tests/tests_sd_regress.txt

include dv/coverage/coverage.mk

# LINT
# The HD top is linted with loops of more than 16 iterations kept as loops, as in its testbench. The
# warnings are checked before loops are unrolled, and a loop kept whole can only add warnings of the
# later passes (scheduling, unused loops). Unrolled at Verilator's default of 64, the loops over the engines and index units took the
# run to 6.5 GB and 670 s of processor time, against 4.4 GB and 290 s.
HD_LINT_OPTS := --unroll-count 16

lint:
	verilator --lint-only -Wall $(HD_LINT_OPTS) rtl/msn_lint.vlt -f $(HD_F) --top-module $(HD_TOP)
	slang -q -f $(HD_F) --top $(HD_TOP)
	for unit in $(LINT_UNITS); do \
	  verilator --lint-only -Wall rtl/msn_lint.vlt -f $(HD_F) --top-module $$unit || exit 1; \
	  slang -q -f $(HD_F) --top $$unit || exit 1; \
	done
	for unit in $(SD_UNITS); do slang -q -f $(SD_F) --top $$unit || exit 1; done
	slang -q -f $(SD_F) --top $(SD_TOP)

lint: lint-sd

# With --lint-only Verilator elaborates the 16 engines flat and passed 4.7 GB, so the SD top is linted
# by a hierarchical run that stops after writing the C++ (2 minutes, 0.5 GB), with the engine checked
# once in a run of its own. Neither SD unit takes a parameter, so this run also stands for their
# Verilator lint, and make lint runs only slang on each of them alone.
lint-sd:
	mkdir -p $(BUILD)/lint_sd
	verilator --cc -Wall $(VERILATOR_SD_HIER) rtl/msn_lint.vlt -f $(SD_F) --top-module $(SD_TOP) \
	  -Mdir $(BUILD)/lint_sd

# ELABORATION CHECKS
# The HD top is elaborated at 64 engines with the modules it repeats as black boxes, and each of those
# is checked once on its own at its default parameters, which are the product ones. The top then takes
# 5 GB and 3 minutes. Flattened whole, it passed 9 GB before the end of opt_expr. A loop through the
# ports of a black box is not seen by these checks.
HD_ELAB_BLACKBOXES := msn_hd_engine msn_hd_conflict_record msn_hd_synd_group msn_hd_window_plane
ELAB_CHECK = hierarchy -check -top $(1); proc; flatten; opt_clean; check -assert; \
  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr

elab:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/hd.log -p "read_slang -D SYNTHESIS -f $(HD_F) --top $(HD_TOP) \
	  -G ENGINES=$(ENGINES) $(addprefix --blackboxed-module ,$(HD_ELAB_BLACKBOXES)); $(call ELAB_CHECK,$(HD_TOP))"
	for unit in $(HD_ELAB_BLACKBOXES); do \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$unit.log -p "read_slang -D SYNTHESIS -f $(HD_F) --top $$unit; \
	    $(call ELAB_CHECK,$$unit)" || exit 1; \
	done
	for unit in $(SD_UNITS); do \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$unit.log -p "read_slang -D SYNTHESIS -f $(SD_F) --top $$unit; \
	    hierarchy -check -top $$unit; proc; flatten; opt_clean; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" || exit 1; \
	done

# The SD top is elaborated flat at product size with its 16 engines as black boxes, because every
# engine is the same module and is elaborated flat on its own above (SD_UNITS). With the engines the
# elaboration passed 4.7 GB in read_slang.
elab: elab-sd

elab-sd:
	mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/sd.log -p "read_slang -D SYNTHESIS -f $(SD_F) --top $(SD_TOP) \
	  --blackboxed-module msn_sd_engine; hierarchy -check -top $(SD_TOP); proc; flatten; opt_clean; \
	  check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

# TESTS
test: model unit top regs-header

# SD decoder and SD top level
test: test-sd

test-sd: $(BUILD)/unit/tb_msn_sd_decoder/run.ok top-sd

# The model tests leave a stamp, so the two make runs of .ci/run run them once.
model: $(BUILD)/model/run.ok

$(BUILD)/model/run.ok: $(shell find dv/model -name '*.py')
	mkdir -p $(BUILD)/model
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/model
	touch $@

unit: $(addprefix $(BUILD)/unit/,$(addsuffix /run.ok,$(UNIT_TESTS) $(SD_UNIT_TESTS)))

# SD units build from their own list, and the encoder reads beats that the model writes.
$(BUILD)/unit/tb_msn_sd_encoder/run.ok: dv/tb/unit/tb_msn_sd_encoder.sv $(wildcard rtl/*.sv) $(SD_F) \
    dv/model/msn_sd_model.py dv/model/msn_model.py $(COV_DEPS)
	mkdir -p $(BUILD)/unit/tb_msn_sd_encoder
	rm -f $(BUILD)/unit/tb_msn_sd_encoder/coverage*.dat
	$(PYTHON) dv/model/msn_sd_model.py --out $(BUILD)/unit/tb_msn_sd_encoder/vectors
	$(VERILATOR_TB) $(UNIT_OPTS) -f $(SD_F) $< --top-module tb_msn_sd_encoder -Mdir $(BUILD)/unit/tb_msn_sd_encoder \
	  > $(BUILD)/unit/tb_msn_sd_encoder/build.log
	$(BUILD)/unit/tb_msn_sd_encoder/Vtb_msn_sd_encoder +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	  +vectors=$(BUILD)/unit/tb_msn_sd_encoder/vectors | tee $(BUILD)/unit/tb_msn_sd_encoder/run.log
	grep -q "^TEST PASSED" $(BUILD)/unit/tb_msn_sd_encoder/run.log
	touch $@

# The SD engine reads lines that the decoder model has decoded.
$(BUILD)/unit/tb_msn_sd_engine/run.ok: dv/tb/unit/tb_msn_sd_engine.sv $(wildcard rtl/*.sv) $(SD_F) \
    dv/model/gen_sd_engine_vectors.py dv/model/msn_sd_decoder_model.py dv/model/msn_sd_channel.py $(COV_DEPS)
	mkdir -p $(BUILD)/unit/tb_msn_sd_engine
	rm -f $(BUILD)/unit/tb_msn_sd_engine/coverage*.dat
	$(PYTHON) dv/model/gen_sd_engine_vectors.py --out $(BUILD)/unit/tb_msn_sd_engine/vectors
	$(VERILATOR_TB) $(UNIT_OPTS) -f $(SD_F) $< --top-module tb_msn_sd_engine -Mdir $(BUILD)/unit/tb_msn_sd_engine \
	  > $(BUILD)/unit/tb_msn_sd_engine/build.log
	$(BUILD)/unit/tb_msn_sd_engine/Vtb_msn_sd_engine +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	  +vectors=$(BUILD)/unit/tb_msn_sd_engine/vectors | tee $(BUILD)/unit/tb_msn_sd_engine/run.log
	grep -q "^TEST PASSED" $(BUILD)/unit/tb_msn_sd_engine/run.log
	touch $@

# The SD decoder reads blocks that the decoder model has decoded, on three seeds of the line plan.
$(BUILD)/unit/tb_msn_sd_decoder/run.ok: dv/tb/unit/tb_msn_sd_decoder.sv $(wildcard rtl/*.sv rtl/*/*.sv) \
    $(SD_F) $(SD_SIM_VLT) dv/model/gen_sd_decoder_vectors.py dv/model/msn_sd_decoder_model.py \
    dv/model/msn_sd_channel.py $(COV_DEPS)
	mkdir -p $(BUILD)/unit/tb_msn_sd_decoder
	rm -f $(BUILD)/unit/tb_msn_sd_decoder/coverage*.dat
	$(PYTHON) dv/model/gen_sd_decoder_vectors.py --out $(BUILD)/unit/tb_msn_sd_decoder/vectors
	$(VERILATOR_HIER) $(VERILATOR_SD_HIER) $(UNIT_CACHE_OPTS) -f $(SD_F) $< --top-module tb_msn_sd_decoder \
	  -Mdir $(BUILD)/unit/tb_msn_sd_decoder > $(BUILD)/unit/tb_msn_sd_decoder/build.log
	$(call HIER_MAKE,$(BUILD)/unit/tb_msn_sd_decoder,tb_msn_sd_decoder,$(UNIT_CXX_OPTS))
	for seed in $(SD_DECODER_SEEDS); do \
	  $(BUILD)/unit/tb_msn_sd_decoder/Vtb_msn_sd_decoder +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed +vectors=$(BUILD)/unit/tb_msn_sd_decoder/vectors \
	    > $(BUILD)/unit/tb_msn_sd_decoder/run_$$seed.log || exit 1; \
	  grep "^TEST PASSED" $(BUILD)/unit/tb_msn_sd_decoder/run_$$seed.log || exit 1; \
	done
	touch $@

# The window testbench runs at the product's 64 engines, where the band fill reaches its bound, and
# again at 16, where every line-rate case commits in every cycle, as in a truncated period.
unit: $(BUILD)/unit/tb_msn_hd_window_e16/run.ok

$(BUILD)/unit/tb_msn_hd_window_e16/run.ok: dv/tb/unit/tb_msn_hd_window.sv $(wildcard rtl/*.sv rtl/*/*.sv) $(HD_F) \
    $(COV_DEPS)
	mkdir -p $(BUILD)/unit/tb_msn_hd_window_e16
	rm -f $(BUILD)/unit/tb_msn_hd_window_e16/coverage*.dat
	$(VERILATOR_TB) $(UNIT_OPTS) $(HD_UNIT_SPLIT) -f $(HD_F) $< --top-module tb_msn_hd_window -GENGINES=16 \
	  -Mdir $(BUILD)/unit/tb_msn_hd_window_e16 > $(BUILD)/unit/tb_msn_hd_window_e16/build.log
	$(BUILD)/unit/tb_msn_hd_window_e16/Vtb_msn_hd_window +verilator+rand+reset+2 +verilator+seed+1 +seed=1 \
	  | tee $(BUILD)/unit/tb_msn_hd_window_e16/run.log
	grep -q "^TEST PASSED" $(BUILD)/unit/tb_msn_hd_window_e16/run.log
	touch $@

# The engine array testbench is verilated flat, with its 16 engines kept as one C++ class instead of
# being inlined 16 times (rtl/msn_hd_array_sim.vlt). Verilator writes the C++ and exits before the
# compile, which would otherwise run beside its 2.1 GB. Its testbench processes compile at -O0
# (dv/tb/unit/process_opt.mk), because gcc spent 250 s on their coroutines at -O1. At -O0 the
# build takes 235 s less and the simulation 19 s more. With the function split too, the whole
# target took 880 s of processor time instead of 1,280 s.
ARRAY_BUILD := $(BUILD)/unit/tb_msn_hd_engine_array
ARRAY_PROCESS_MK := dv/tb/unit/process_opt.mk

$(ARRAY_BUILD)/run.ok: dv/tb/unit/tb_msn_hd_engine_array.sv rtl/msn_hd_array_sim.vlt $(wildcard rtl/*.sv rtl/*/*.sv) \
    $(HD_F) $(ARRAY_PROCESS_MK) $(COV_DEPS)
	mkdir -p $(ARRAY_BUILD)
	rm -f $(ARRAY_BUILD)/coverage*.dat
	$(VERILATOR_HIER) rtl/msn_hd_array_sim.vlt $(UNIT_CACHE_OPTS) $(HD_UNIT_SPLIT) -f $(HD_F) $< \
	  --top-module tb_msn_hd_engine_array -Mdir $(ARRAY_BUILD) > $(ARRAY_BUILD)/build.log
	$(MAKE) -C $(ARRAY_BUILD) -f Vtb_msn_hd_engine_array.mk -f $(abspath $(ARRAY_PROCESS_MK)) -j$(JOBS) \
	  $(UNIT_CXX_OPTS) >> $(ARRAY_BUILD)/build.log
	$(ARRAY_BUILD)/Vtb_msn_hd_engine_array +verilator+rand+reset+2 +verilator+seed+1 +seed=1 | tee $(ARRAY_BUILD)/run.log
	grep -q "^TEST PASSED" $(ARRAY_BUILD)/run.log
	touch $@

$(BUILD)/unit/%/run.ok: dv/tb/unit/%.sv $(wildcard rtl/*.sv rtl/*/*.sv) $(HD_F) $(COV_DEPS)
	mkdir -p $(BUILD)/unit/$*
	rm -f $(BUILD)/unit/$*/coverage*.dat
	$(VERILATOR_TB) $(UNIT_OPTS) $(HD_UNIT_SPLIT) -f $(HD_F) $< --top-module $* -Mdir $(BUILD)/unit/$* \
	  > $(BUILD)/unit/$*/build.log
	$(BUILD)/unit/$*/V$* +verilator+rand+reset+2 +verilator+seed+1 +seed=1 | tee $(BUILD)/unit/$*/run.log
	grep -q "^TEST PASSED" $(BUILD)/unit/$*/run.log
	touch $@

top: $(BUILD)/top/Vtb_msn_fec_hd $(BUILD)/cases/done
	$(PYTHON) dv/run_tests.py --sim $< --build $(BUILD)/top --cases $(BUILD)/cases --jobs $(SIM_JOBS) \
	  $(HD_TESTS)

# The lowest and highest error rate of every mode over 100 frames (outside CI)
test-dec-full: $(BUILD)/top/Vtb_msn_fec_hd $(BUILD)/cases/done
	$(PYTHON) dv/run_tests.py --sim $< --build $(BUILD)/top --cases $(BUILD)/cases --jobs $(SIM_JOBS) \
	  $(HD_DEC_FULL_TESTS)

# Receive cases too large to commit
$(BUILD)/cases/done: dv/model/gen_cases.py dv/model/gen_mode_cases.py dv/model/msn_model.py \
    dv/model/msn_hd_decoder_model.py
	mkdir -p $(BUILD)/cases
	$(PYTHON) dv/model/gen_cases.py --build-time --out $(BUILD)/cases
	touch $@

TB_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh) $(HD_F) dv/tb/tb.f

$(BUILD)/top/Vtb_msn_fec_hd: $(TB_SOURCES) $(HD_SIM_VLT) $(COV_DEPS) $(COV_HD_FILES)
	mkdir -p $(BUILD)/top
	$(VERILATOR_HIER) $(VERILATOR_HD_HIER) $(HD_SIM_OPTS) $(COV_HD_OPTS) -f $(HD_F) -f dv/tb/tb.f --top-module tb_msn_fec_hd \
	  -GENGINES=$(ENGINES) -Mdir $(BUILD)/top > $(BUILD)/top/build.log
	$(call HIER_MAKE,$(BUILD)/top,tb_msn_fec_hd,$(HD_CXX_OPTS))

# SD TOP LEVEL
SD_TB_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv dv/tb/*.sv dv/tb/*.svh) $(SD_F) dv/tb/tb_sd.f

top-sd: $(BUILD)/top_sd/Vtb_msn_fec_sd
	$(PYTHON) dv/run_tests.py --sim $< --build $(BUILD)/top_sd --jobs $(SIM_JOBS) $(SD_TESTS)

# The SD top-level testbench compiles at -O1 too. At Verilator's default -Os its build took 1,430 s
# of processor time, against 830 s at -O1.
$(BUILD)/top_sd/Vtb_msn_fec_sd: $(SD_TB_SOURCES) $(SD_SIM_VLT) $(COV_DEPS)
	mkdir -p $(BUILD)/top_sd
	$(VERILATOR_HIER) $(VERILATOR_SD_HIER) -f $(SD_F) -f dv/tb/tb_sd.f --top-module tb_msn_fec_sd \
	  -Mdir $(BUILD)/top_sd > $(BUILD)/top_sd/build.log
	$(call HIER_MAKE,$(BUILD)/top_sd,tb_msn_fec_sd,$(UNIT_CXX_OPTS))

# REGRESSION (outside CI)
# Every top-level test of both builds on the testbenches of make test. The lists of a build are joined
# into one run, so that the longest tests of all of them start first, and a name given twice stops
# the target before anything runs. The SD tests run after the HD tests, and both always run to the
# end. A failure listed in dv/tests/known_failures.txt does not fail the target.
REGRESS_DIR := $(BUILD)/regress

.PHONY: regress

regress: $(BUILD)/top/Vtb_msn_fec_hd $(BUILD)/top_sd/Vtb_msn_fec_sd $(BUILD)/cases/done
	mkdir -p $(REGRESS_DIR)
	cat $(HD_REGRESS_TESTS) > $(REGRESS_DIR)/tests_hd.txt
	cat $(SD_REGRESS_TESTS) > $(REGRESS_DIR)/tests_sd.txt
	for list in tests_hd tests_sd; do \
	  repeated=$$(awk '!/^#/ && NF {print $$1}' $(REGRESS_DIR)/$$list.txt | sort | uniq -d); \
	  test -z "$$repeated" || { echo "$$list: tests listed twice: $$repeated"; exit 1; }; \
	done
	set -o pipefail; status=0; \
	$(PYTHON) dv/run_tests.py --sim $(BUILD)/top/Vtb_msn_fec_hd --build $(BUILD)/top --cases $(BUILD)/cases \
	  --jobs $(SIM_JOBS) $(REGRESS_DIR)/tests_hd.txt | tee $(REGRESS_DIR)/hd.log || status=1; \
	$(PYTHON) dv/run_tests.py --sim $(BUILD)/top_sd/Vtb_msn_fec_sd --build $(BUILD)/top_sd --jobs $(SIM_JOBS) \
	  $(REGRESS_DIR)/tests_sd.txt | tee $(REGRESS_DIR)/sd.log || status=1; \
	exit $$status

# CONFLICT RULES (outside CI)
# Both conflict rules of the HD decoder model on the same generated frames, 1,000 frames per setting.
CONFLICT_SETTINGS := "256 4 7 2 1.0e-2" "256 4 7 2 1.1e-2" "512 2 7 2 2.0e-3" "512 2 7 2 2.3e-3" "256 4 5 3 6e-3"

conflict-rules:
	mkdir -p $(BUILD)/conflict_rules
	for setting in $(CONFLICT_SETTINGS); do \
	  set -- $$setting; \
	  $(PYTHON) dv/model/compare_conflict_rules.py --m $$1 --t $$2 --window $$3 --passes $$4 --ber $$5 \
	    --frames 100 --seeds 1,2,3,4,5,6,7,8,9,10 > $(BUILD)/conflict_rules/m$$1_t$$2_w$$3_p$$4_$$5.json || exit 1; \
	  grep '"seed": "all"' $(BUILD)/conflict_rules/m$$1_t$$2_w$$3_p$$4_$$5.json; \
	done

# REGISTER HEADER
regs-header:
	$(PYTHON) dv/tests/regs_header/check_regs_header.py --build $(BUILD)/regs_header

# LONG RUN (outside CI)
# Loopback at the error rate of rx_loopback_ber, the highest at which the test list locks, with
# RX_CFG.TOL at its reset value of 6. Any loss of frame fails. Under ten minutes.
LONGRUN_MODE ?= 00
LONGRUN_BER ?= 1e-4
LONGRUN_FRAMES ?= 50000

longrun: $(BUILD)/top/Vtb_msn_fec_hd
	mkdir -p $(BUILD)/longrun
	$< +verilator+rand+reset+2 +verilator+seed+21 +test=rx_longrun +mode=$(LONGRUN_MODE) \
	  +ber=$(LONGRUN_BER) +frames=$(LONGRUN_FRAMES) +seed=21 +dump=$(BUILD)/longrun \
	  | tee $(BUILD)/longrun/sim.log
	grep -q "^TEST PASSED" $(BUILD)/longrun/sim.log

# MUTANTS
# A row builds its test as make test does, so its compiles hit the cache that make test filled. The
# unmutated tests of the table must pass first, and after make test they are up to date. Rows run one
# on each core, within MUTANT_MEMORY GB together.
MUTANT_TABLE := dv/mutants/mutants.tsv
MUTANT_TESTS := $(sort $(shell awk -F'\t' 'NR > 2 && $$9 ~ /^unit:/ {split($$9, test, " "); print substr(test[1], 6)}' \
  $(MUTANT_TABLE)))
MUTANT_MEMORY ?= 12

mutants: $(foreach test,$(MUTANT_TESTS),$(BUILD)/unit/$(test)/run.ok)
	$(PYTHON) dv/mutants/run_mutants.py --table $(MUTANT_TABLE) --build $(BUILD)/mutants --jobs $(JOBS) \
	  --memory $(MUTANT_MEMORY) --coverage $(COVERAGE)

# SYNTHESIS (outside CI)
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# GATE-LEVEL SIMULATION (outside CI)
# make gls runs the reset check of each unit netlist from X in Icarus (syn/Makefile), and then one
# top-level test of each build with the netlists of GLS_TOP_UNITS_HD or GLS_TOP_UNITS_SD of
# syn/Makefile in place of their RTL, against the same checks as on RTL. Netlists that are missing
# are synthesized first. The testbenches build without coverage, on GLS_JOBS jobs, one at a time.
GLS_BUILD := $(BUILD)/gls_top
GLS_JOBS ?= 4
GLS_HD_TEST ?= rx_rate_256_2 dec_256_2_2e3
GLS_SD_TEST ?= sd_rate_200g sd_dec_4p35
GLS_VERILATOR = $(subst --binary,--cc --exe --main,$(VERILATOR_SIM))
GLS_LIB_VERILATOR = verilator --cc -Wno-fatal -Wno-SPECIFYIGN --x-assign unique --x-initial unique \
  --timescale-override 1ps/1ps -j $(JOBS)
GLS_UNITS_hd := $(shell cat $(GLS_BUILD)/hd/units.txt 2>/dev/null)
GLS_UNITS_sd := $(shell cat $(GLS_BUILD)/sd/units.txt 2>/dev/null)
gls_libraries = $(foreach unit,$(GLS_UNITS_$(1)),$(GLS_BUILD)/$(1)/lib/$(unit)/lib$(unit)_netlist.a)

.PHONY: gls-netlists gls-top-hd gls-top-sd

gls:
	$(MAKE) -C syn gls BUILD_SD=0
	$(MAKE) -C syn gls BUILD_SD=1
	$(MAKE) gls-netlists
	$(MAKE) -j1 gls-top-hd JOBS=$(GLS_JOBS)
	$(MAKE) -j1 gls-top-sd JOBS=$(GLS_JOBS)

# The netlist folders are written again only where a netlist changed, so a second run rebuilds nothing.
gls-netlists:
	$(MAKE) -C syn gls-netlists BUILD_SD=0 GLS_TOP_OUT=$(abspath $(GLS_BUILD))/hd
	$(MAKE) -C syn gls-netlists BUILD_SD=1 GLS_TOP_OUT=$(abspath $(GLS_BUILD))/sd

# The netlist tests are picked from every list of a build, as in make regress.
gls-top-hd: $(GLS_BUILD)/hd/Vtb_msn_fec_hd $(BUILD)/cases/done
	cat $(HD_REGRESS_TESTS) > $(GLS_BUILD)/hd/tests.txt
	$(PYTHON) dv/run_tests.py $(GLS_BUILD)/hd/tests.txt --sim $< --build $(GLS_BUILD)/hd/run --cases $(BUILD)/cases \
	  --jobs 1 --only $(GLS_HD_TEST)

gls-top-sd: $(GLS_BUILD)/sd/Vtb_msn_fec_sd
	cat $(SD_REGRESS_TESTS) > $(GLS_BUILD)/sd/tests.txt
	$(PYTHON) dv/run_tests.py $(GLS_BUILD)/sd/tests.txt --sim $< --build $(GLS_BUILD)/sd/run --jobs 1 \
	  --only $(GLS_SD_TEST)

# Each netlist is verilated alone into a library, because Verilator takes about 20 kB per cell and a
# hierarchical build elaborates all its blocks at once in its first pass. The libraries are verilated
# one at a time and compiled on JOBS jobs: $(call GLS_LIBRARY,build,unit).
define GLS_LIBRARY
$(GLS_BUILD)/$(1)/lib/$(2)/lib$(2)_netlist.a: $(GLS_BUILD)/$(1)/netlist/$(2)_netlist.v $(GLS_BUILD)/$(1)/cells.f \
    dv/tb/gls/msn_gls_cells.v dv/tb/gls/fakeregfile_128x64.v
	rm -rf $(GLS_BUILD)/$(1)/lib/$(2)
	mkdir -p $(GLS_BUILD)/$(1)/lib/$(2)
	$(GLS_LIB_VERILATOR) -f $(GLS_BUILD)/$(1)/cells.f $$< --top-module $(2)_netlist --lib-create $(2)_netlist \
	  -Mdir $(GLS_BUILD)/$(1)/lib/$(2) > $(GLS_BUILD)/$(1)/lib/$(2)/build.log
	$(MAKE) -C $(GLS_BUILD)/$(1)/lib/$(2) -f V$(2)_netlist.mk -j$(JOBS) $(HD_CXX_OPTS) lib$(2)_netlist.a \
	  >> $(GLS_BUILD)/$(1)/lib/$(2)/build.log
endef
$(foreach build,hd sd,$(foreach unit,$(GLS_UNITS_$(build)),$(eval $(call GLS_LIBRARY,$(build),$(unit)))))

$(GLS_BUILD)/hd/Vtb_msn_fec_hd: $(TB_SOURCES) $(HD_SIM_VLT) $(GLS_BUILD)/hd/gls.f \
    $(wildcard $(GLS_BUILD)/hd/netlist/*.sv) $(call gls_libraries,hd)
	$(GLS_VERILATOR) $(VERILATOR_HD_HIER) $(HD_SIM_OPTS) -f $(GLS_BUILD)/hd/gls.f -f dv/tb/tb.f \
	  --top-module tb_msn_fec_hd -GENGINES=$(ENGINES) -Mdir $(GLS_BUILD)/hd > $(GLS_BUILD)/hd/build.log
	$(call HIER_MAKE,$(GLS_BUILD)/hd,tb_msn_fec_hd,$(HD_CXX_OPTS))

$(GLS_BUILD)/sd/Vtb_msn_fec_sd: $(SD_TB_SOURCES) $(SD_SIM_VLT) $(GLS_BUILD)/sd/gls.f \
    $(wildcard $(GLS_BUILD)/sd/netlist/*.sv) $(call gls_libraries,sd)
	$(GLS_VERILATOR) $(VERILATOR_SD_HIER) -f $(GLS_BUILD)/sd/gls.f -f dv/tb/tb_sd.f --top-module tb_msn_fec_sd \
	  -Mdir $(GLS_BUILD)/sd > $(GLS_BUILD)/sd/build.log
	$(call HIER_MAKE,$(GLS_BUILD)/sd,tb_msn_fec_sd,)

clean:
	rm -rf $(BUILD)

# FORMAL
# Each harness runs first as concurrent assertions under random traffic at the shipped sizes, then
# SymbiYosys proves its properties at the sizes in its .sby file: the syndrome store by k-induction
# per component index (about 5 minutes), and the beat queue, the egress FIFO, the transmit ingress,
# the block queue of the receive latency and the two-entry beat slice by k-induction. A missing tool,
# a failed simulation or any task that does not pass fails the target. The proofs take two solver
# processes at a time.
FORMAL_TOOLS := verilator sby yosys yosys-smtbmc yices-smt2 bitwuzla
FORMAL_UNITS := synd_store beat_queue egress_fifo tx_ingress rx_latency beat_skid

FORMAL_RTL_synd_store := $(addprefix rtl/,msn_pkg.sv msn_hd_synd_pkg.sv msn_hd_synd_group.sv \
  msn_hd_synd_array.sv msn_hd_synd_ingest.sv msn_hd_synd_commit.sv msn_hd_syndrome_store.sv)
FORMAL_RTL_beat_queue := rtl/msn_pkg.sv rtl/msn_frame_beat_queue.sv
FORMAL_RTL_egress_fifo := rtl/msn_pkg.sv rtl/ram/msn_ram_1r1w.sv rtl/msn_rx_egress_fifo.sv
FORMAL_RTL_tx_ingress := rtl/msn_pkg.sv rtl/ram/msn_ram_1r1w.sv rtl/msn_tx_ingress.sv
FORMAL_RTL_rx_latency := rtl/msn_pkg.sv rtl/msn_rx_latency.sv
FORMAL_RTL_beat_skid := rtl/msn_pkg.sv rtl/msn_beat_skid.sv

# The harnesses compile at -O0, because none runs for more than a few seconds. At Verilator's default
# -Os the syndrome store harness took 53 s of processor time to build and 1 s to run, against 32 s
# and 3 s at -O0.
FORMAL_SIM_OPTS := -MAKEFLAGS "-j$(JOBS) OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: formal-tools

formal: formal-tools $(addprefix formal-sim-,$(FORMAL_UNITS)) $(addprefix formal-prove-,$(FORMAL_UNITS))

formal-tools:
	@for tool in $(FORMAL_TOOLS); do command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; done

formal-sim-%: formal-tools
	mkdir -p $(BUILD)/formal/$*
	$(VERILATOR_SIM) $(FORMAL_SIM_OPTS) $(FORMAL_RTL_$*) dv/formal/msn_fv_$*.sv dv/formal/tb_msn_fv_$*.sv \
	  --top-module tb_msn_fv_$* -Mdir $(BUILD)/formal/$*/sim > $(BUILD)/formal/$*/sim_build.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/$*/sim_build.log; exit 1; }
	$(BUILD)/formal/$*/sim/Vtb_msn_fv_$* +verilator+rand+reset+2 +verilator+seed+1 > $(BUILD)/formal/$*/sim.log \
	  2>&1 || { tail -20 $(BUILD)/formal/$*/sim.log; exit 1; }
	grep "^TEST PASSED" -B2 $(BUILD)/formal/$*/sim.log

# Each task's verdict is printed. sby exits nonzero unless every task of the file passes.
formal-prove-%: formal-tools
	mkdir -p $(BUILD)/formal/$*
	cd dv/formal && TMPDIR=/tmp sby -f -j 2 --prefix $(abspath $(BUILD))/formal/$*/proof msn_$*.sby \
	  > $(abspath $(BUILD))/formal/$*/proof.log 2>&1; status=$$?; \
	  grep -E "\] (DONE|summary: +(engine_0|successful|failed|reached|unreached))" $(abspath $(BUILD))/formal/$*/proof.log; \
	  exit $$status
