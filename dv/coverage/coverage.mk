# COVERAGE
# The rules of make test run again in a folder of their own, with line, branch and user coverage in
# the Verilator flags and the test plan's cover points bound into the HD top. Every run writes its
# own coverage database (dv/coverage/msn_cov_finish.cpp), and the report merges them.
COV_DIR := $(BUILD)/coverage
COV_SIM_BUILD := $(COV_DIR)/sim
COV_FINISH := dv/coverage/msn_cov_finish.cpp
COV_HD_FILES := dv/coverage/msn_tb_cover_points.sv dv/coverage/msn_tb_cover_binds.sv
COV_FLAGS := --coverage-line --coverage-user $(abspath dv/coverage/msn_cov.vlt) -CFLAGS -DVL_USER_FINISH $(abspath $(COV_FINISH))
# The checker is found through -y, because these options come ahead of the package on the command line.
COV_MAKE = $(MAKE) BUILD=$(COV_SIM_BUILD) COV_BUILD=1 'VERILATOR_SIM=$(VERILATOR_SIM) $(COV_FLAGS)' \
  'HD_SIM_OPTS=$(HD_SIM_OPTS) -y dv/coverage dv/coverage/msn_tb_cover_binds.sv'
COV_TARGET := 90

# Coverage databases the report must find
test_names = $(shell awk '!/^\#/ && NF {print $$1}' $(1))
COV_DATS := \
  $(foreach test,$(UNIT_TESTS) $(SD_UNIT_TESTS) tb_msn_hd_window_e16,$(COV_SIM_BUILD)/unit/$(test)/coverage_seed1.dat) \
  $(foreach seed,$(SD_DECODER_SEEDS),$(COV_SIM_BUILD)/unit/tb_msn_sd_decoder/coverage_seed$(seed).dat) \
  $(foreach test,$(call test_names,dv/tests/tests.txt),$(COV_SIM_BUILD)/top/$(test)/coverage.dat) \
  $(foreach test,$(call test_names,dv/tests/tests_sd.txt),$(COV_SIM_BUILD)/top_sd/$(test)/coverage.dat)

# The coverage build is made again when its own files change
ifdef COV_BUILD
$(BUILD)/top/Vtb_msn_fec_hd: $(COV_HD_FILES) $(COV_FINISH) dv/coverage/msn_cov.vlt
$(BUILD)/top_sd/Vtb_msn_fec_sd: $(COV_FINISH) dv/coverage/msn_cov.vlt
$(foreach test,$(UNIT_TESTS) $(SD_UNIT_TESTS) $(SD_ONLY_TESTS) tb_msn_hd_window_e16,$(BUILD)/unit/$(test)/run.ok): \
  $(COV_FINISH) dv/coverage/msn_cov.vlt
endif

.PHONY: coverage coverage-unit coverage-sd coverage-hd coverage-report

coverage: coverage-unit coverage-sd coverage-hd
	$(MAKE) BUILD=$(BUILD) coverage-report

coverage-unit:
	$(COV_MAKE) unit

coverage-sd:
	$(COV_MAKE) test-sd

coverage-hd:
	$(COV_MAKE) top

coverage-report:
	mkdir -p $(COV_DIR)
	$(PYTHON) dv/coverage/coverage_report.py --out $(COV_DIR) --target $(COV_TARGET) \
	  --exclusions dv/coverage/exclusions.txt --cover-points dv/coverage/cover_points.txt $(COV_DATS)
