# =============================================================================
# cov.mk : line, branch and cover-point coverage of the RTL
# =============================================================================

COV_DIR   := dv/cov
COV_BUILD := $(BUILD)/cov
COV_DATA  := $(COV_BUILD)/data

COV_SOURCES := $(CURDIR)/$(COV_DIR)/ptd_cov_file.cpp \
               $(COV_DIR)/ptd_cov_hook.sv \
               $(COV_DIR)/ptd_cov_top.sv \
               $(COV_DIR)/ptd_cov_check.sv \
               $(COV_DIR)/ptd_cov_perm.sv \
               $(COV_DIR)/ptd_cov_iter.sv \
               $(COV_DIR)/ptd_cov_fetch.sv \
               $(COV_DIR)/ptd_cov_cpl.sv \
               $(COV_DIR)/ptd_cov_dma.sv \
               $(COV_DIR)/ptd_cov_bind.sv

# The counters in combinational blocks make Verilator report a loop
# (UNOPTFLAT) in units that build with -Wall, which make lint checks without them
COV_VERILATOR := $(VERILATOR) --coverage-line --coverage-user -Wno-UNOPTFLAT $(COV_SOURCES)

# Targets that simulate no RTL, and runs that a bound checker must stop before
# they write their data
COV_NO_RTL := test-model
COV_STOPS  := test-siso:bound_violation test-siso:review_282

.PHONY: coverage coverage-test coverage-runs coverage-report

# The unit builds do not see a change of the cover modules, so such a change
# starts the coverage builds afresh
$(COV_BUILD)/sources.stamp: $(filter-out $(CURDIR)/%,$(COV_SOURCES)) $(COV_DIR)/ptd_cov_file.cpp \
                            $(COV_DIR)/cov.mk
	rm -rf $(COV_BUILD)
	mkdir -p $(COV_BUILD)
	touch $@

# make test with COVERAGE=1. Old data and the old summary go first, so the
# report never reads a previous run.
coverage-test: $(COV_BUILD)/sources.stamp
	rm -rf $(COV_DATA) $(COV_BUILD)/test_summary.txt $(COV_BUILD)/report.txt
	mkdir -p $(COV_DATA)
	@start=$$(date +%s); \
	PTD_COV_DIR=$(abspath $(COV_DATA)) $(MAKE) --no-print-directory coverage-runs \
	  BUILD=$(COV_BUILD) VERILATOR="$(COV_VERILATOR)"; status=$$?; \
	echo "make test with coverage: $$(( $$(date +%s) - start )) s" | tee $(COV_BUILD)/wall.txt; \
	exit $$status

# Runs in a make whose BUILD is the coverage build
coverage-runs:
	@scripts/run_tests.sh $(BUILD)/test_summary.txt $(JOBS) $(TESTS)

# Every test target must pass (or fail as listed in known_fail.txt), then the
# report checks the data and the figures
coverage: override COVERAGE := 1
coverage: test
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	@$(PYTHON) -B $(COV_DIR)/cov_report.py --data $(COV_DATA) --build $(COV_BUILD) \
	  --summary $(COV_BUILD)/test_summary.txt --plan doc/test_plan.rst \
	  --exclusions $(COV_DIR)/exclusions.txt --top-list $(TB_LIST) \
	  --known dv/tests/known_fail.txt --no-rtl "$(COV_NO_RTL)" --stops "$(COV_STOPS)" \
	  > $(COV_BUILD)/report.txt; status=$$?; cat $(COV_BUILD)/report.txt; exit $$status
