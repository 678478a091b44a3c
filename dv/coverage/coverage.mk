# COVERAGE
# With COVERAGE=1 the unit and top-level testbenches build with line, branch and user coverage, and
# the test plan's cover points are bound into the HD top. Every run writes its own coverage database
# (dv/coverage/msn_cov_finish.cpp), and make test ends with the report, which merges them.
COV_DIR := $(BUILD)/coverage
COV_FINISH := dv/coverage/msn_cov_finish.cpp
COV_TARGET := 90

ifeq ($(COVERAGE),1)
VERILATOR_TB = $(VERILATOR_SIM) --coverage-line --coverage-user $(abspath dv/coverage/msn_cov.vlt) \
  -CFLAGS -DVL_USER_FINISH $(abspath $(COV_FINISH))
# The checker is found through -y, because these options come ahead of the package on the command line.
COV_HD_OPTS := -y dv/coverage dv/coverage/msn_tb_cover_binds.sv
COV_HD_FILES := dv/coverage/msn_tb_cover_points.sv dv/coverage/msn_tb_cover_binds.sv
else ifeq ($(COVERAGE),0)
VERILATOR_TB = $(VERILATOR_SIM)
else
$(error COVERAGE must be 0 or 1)
endif

# A change of COVERAGE rebuilds the testbenches
COV_STAMP := $(BUILD)/coverage_$(COVERAGE).stamp
COV_DEPS := $(COV_FINISH) dv/coverage/msn_cov.vlt $(COV_STAMP)

$(COV_STAMP):
	mkdir -p $(BUILD)
	rm -f $(BUILD)/coverage_*.stamp
	touch $@

# Coverage databases the report must find, of the CI lists only (make regress runs more)
test_names = $(shell awk '!/^\#/ && NF {print $$1}' $(1))
COV_DATS := \
  $(foreach test,$(UNIT_TESTS) $(SD_UNIT_TESTS) tb_msn_hd_window_e16,$(BUILD)/unit/$(test)/coverage_seed1.dat) \
  $(foreach seed,$(SD_DECODER_SEEDS),$(BUILD)/unit/tb_msn_sd_decoder/coverage_seed$(seed).dat) \
  $(foreach test,$(call test_names,$(HD_TESTS)),$(BUILD)/top/$(test)/coverage.dat) \
  $(foreach test,$(call test_names,$(SD_TESTS)),$(BUILD)/top_sd/$(test)/coverage.dat)

COV_REPORT = $(PYTHON) dv/coverage/coverage_report.py --out $(COV_DIR) --target $(COV_TARGET) \
  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt \
  --known dv/tests/known_failures.txt --known-missed dv/coverage/known_missed.txt $(COV_DATS)

.PHONY: coverage test-coverage

# make test reports once every run has written its database
ifeq ($(COVERAGE),1)
test: test-coverage
endif

test-coverage: unit top test-sd
	$(COV_REPORT)

# The report alone, over the databases of the last make test
coverage:
	@test "$(COVERAGE)" = 1 || { echo "make coverage reports on the databases of COVERAGE=1 runs"; exit 1; }
	$(COV_REPORT)
