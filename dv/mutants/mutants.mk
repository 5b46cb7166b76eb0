# =============================================================================
# mutants.mk : mutant run and the single runs it calls
# =============================================================================

# Half of the machine, because make ci runs the other targets beside it
MUTANT_JOBS      ?= 4
MUTANT_COPY_JOBS ?= 1
MUTANT_TIMEOUT   ?= 900

.PHONY: mutants mutant-derm mutant-output mutant-jq top-one

# Every row of dv/mutants/mutants.tsv, each against its own test
mutants:
	MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_COPY_JOBS=$(MUTANT_COPY_JOBS) scripts/run_mutants.sh $(BUILD)/mutants $(MUTANT_JOBS)

# =============================================================================
# Single runs
# =============================================================================
# RUN takes one entry in the format of the unit's own run list

mutant-derm: $(DERM_SIM) $(DERM_BUILD)/cases.stamp
	$(call derm_run,$(DERM_SIM),$(RUN))

mutant-output: $(OUTPUT_SIM)
	$(call output_run,$(OUTPUT_SIM),$(RUN))

mutant-jq: $(JQ_BUILD)/queue_full/Vtb_jq
	$(JQ_BUILD)/queue_full/Vtb_jq $(JQ_RUNARGS) +verilator+seed+$(RUN)

# One line of the top-level list, with only the build and case it needs
TOP_RUN ?=

top-one:
	@line=$$(awk -v name="$(TOP_RUN)" '$$1 == name' $(TB_LIST)); \
	if [ -z "$$line" ]; then echo "top-one: no run $(TOP_RUN) in $(TB_LIST)"; exit 2; fi; \
	set -- $$line; \
	$(MAKE) --no-print-directory $(BUILD)/tb_$$2/Vptd_tb_top || exit 2; \
	if [ "$$3" != - ]; then $(MAKE) --no-print-directory $(BUILD)/cases/$$3/info.txt || exit 2; fi; \
	mkdir -p $(BUILD)/top_one; \
	printf '%s\n' "$$line" > $(BUILD)/top_one/$(TOP_RUN).txt; \
	TOP_JOBS=1 $(TB_DIR)/run_top.sh $(BUILD)/top_one/$(TOP_RUN).txt $(BUILD)
