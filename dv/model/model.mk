# =============================================================================
# model.mk : reference model self-tests, cases and accuracy run
# =============================================================================

BUILD     ?= build
PYTHON    ?= python3
MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CASE_DIR  := $(MODEL_DIR)/../tests/cases
CASES     := $(basename $(notdir $(wildcard $(CASE_DIR)/*.json)))
MODEL_SRC := $(wildcard $(MODEL_DIR)/*.py $(MODEL_DIR)/ptd_model/*.py)

.PHONY: test-model cases accuracy

test-model:
	$(PYTHON) -B $(MODEL_DIR)/test_model.py

cases: $(CASES:%=$(BUILD)/cases/%/info.txt)

# info.txt is written last, so it stands for the whole case directory
$(BUILD)/cases/%/info.txt: $(CASE_DIR)/%.json $(MODEL_SRC)
	$(PYTHON) -B $(MODEL_DIR)/gen_case.py $< $(@D)

# About 15 minutes on eight idle cores, outside CI
accuracy:
	mkdir -p $(BUILD)
	$(PYTHON) -B $(MODEL_DIR)/accuracy.py --out $(BUILD)/accuracy.txt
