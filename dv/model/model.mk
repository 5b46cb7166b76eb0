# =============================================================================
# model.mk : reference model self-tests, cases and accuracy run
# =============================================================================

BUILD     ?= build
PYTHON    ?= python3
MODEL_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
CASE_DIR  := $(MODEL_DIR)/../tests/cases
CASES     := $(basename $(notdir $(wildcard $(CASE_DIR)/*.json)))
MODEL_SRC := $(wildcard $(MODEL_DIR)/*.py $(MODEL_DIR)/ptd_model/*.py)

.PHONY: test-model cases accuracy frames frames-cases

test-model:
	$(PYTHON) -B $(MODEL_DIR)/test_model.py

cases: $(CASES:%=$(BUILD)/cases/%/info.txt)

# info.txt is written last, so it stands for the whole case directory
$(BUILD)/cases/%/info.txt: $(CASE_DIR)/%.json $(MODEL_SRC)
	$(PYTHON) -B $(MODEL_DIR)/gen_case.py $< $(@D)

# =============================================================================
# Sampled frames
# =============================================================================
# The first FRAME_SUBSET frames also run in make test (dv/tests/top_tests.txt)
FRAME_SUBSET := $(shell seq -f 'frame_%03g' 0 23)
FRAME_LIST   := $(BUILD)/frames/list.txt

cases: $(FRAME_SUBSET:%=$(BUILD)/cases/%/info.txt)

$(BUILD)/cases/frame_%/info.txt: $(MODEL_SRC)
	$(PYTHON) -B $(MODEL_DIR)/gen_frames.py $(BUILD)/cases --only $* > /dev/null

frames-cases: $(MODEL_SRC)
	mkdir -p $(BUILD)/frames
	$(PYTHON) -B $(MODEL_DIR)/gen_frames.py $(BUILD)/cases --list $(FRAME_LIST) > $(BUILD)/frames/frames.txt

# All frames on the default build, and those that use no build option also
# on the build without options. Outside CI.
frames: frames-cases $(BUILD)/tb_default/Vptd_tb_top $(BUILD)/tb_minimal/Vptd_tb_top
	@start=$$(date +%s); \
	TOP_OUT=$(BUILD)/frames/top $(TB_DIR)/run_top.sh $(FRAME_LIST) $(BUILD) > $(BUILD)/frames/result.txt; \
	status=$$?; \
	echo "run time $$(($$(date +%s) - start)) s" >> $(BUILD)/frames/result.txt; \
	cat $(BUILD)/frames/result.txt; \
	exit $$status

# =============================================================================
# Accuracy
# =============================================================================
# Outside CI. Chunk results are kept in the cache, so a second run only
# decodes what is new.
accuracy:
	mkdir -p $(BUILD)
	$(PYTHON) -B $(MODEL_DIR)/accuracy.py --cache $(BUILD)/accuracy_cache.jsonl --out $(BUILD)/accuracy.txt
