# =============================================================================
# formal.mk : SymbiYosys proofs of the AGU and job queue
# =============================================================================

BUILD ?= build
SBY   ?= sby

FORMAL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_BUILD := $(abspath $(BUILD))/formal

FORMAL_AGU_TASKS := k64_m1 k56_m1 k48_m1 k40_m1 k64_m2 k56_m2 k48_m2 \
                    k40_m2 k64_m4 k56_m4 k48_m4 k40_m4 k64_m8 k48_m8
FORMAL_JQ_LONG   := fetch_live2 cpl2 cpl4 cpl_live2
FORMAL_JQ_SHORT  := fetch4 fetch2

# The longest runs come first, so a parallel make ends sooner. The fetch
# proofs take about a minute and go last.
FORMAL_RUNS := $(addprefix ptd_jq.,$(FORMAL_JQ_LONG)) \
               $(addprefix ptd_agu.,$(FORMAL_AGU_TASKS)) \
               $(addprefix ptd_jq.,$(FORMAL_JQ_SHORT))

.PHONY: formal
formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .pass,$(FORMAL_RUNS)))
	@cat $^

# One run per task. Anything but PASS, including a timeout or an undecided
# engine, fails the target. The summary line carries the mode and depth, and
# a proof in prove mode holds at every depth.
$(FORMAL_BUILD)/%.pass: $(wildcard $(FORMAL_DIR)/*.sv $(FORMAL_DIR)/*.sby) \
                        $(wildcard $(FORMAL_DIR)/../rtl/*.sv)
	@mkdir -p $(FORMAL_BUILD)
	@rm -f $@
	@proof=$(basename $*); task=$(subst .,,$(suffix $*)); \
	work=$(FORMAL_BUILD)/$*; \
	depth=$$(sed -n "s/^$$task: depth //p" $(FORMAL_DIR)/$$proof.sby); \
	mode=$$(sed -n -e "s/^mode //p" -e "s/^$$task: mode //p" $(FORMAL_DIR)/$$proof.sby); \
	if [ "$$mode" = prove ]; then depth=unbounded; fi; \
	start=$$(date +%s); \
	(cd $(FORMAL_DIR) && TMPDIR=/tmp timeout 1200 $(SBY) -f -d $$work $$proof.sby $$task \
	  > $(FORMAL_BUILD)/$*.log 2>&1); \
	seconds=$$(( $$(date +%s) - start )); \
	if [ -f $$work/PASS ]; then \
	  echo "PASS $$proof $$task $$mode depth $$depth $${seconds}s" | tee $@; \
	else \
	  echo "FAIL $$proof $$task $$mode depth $$depth $${seconds}s, see $(FORMAL_BUILD)/$*.log"; \
	  grep -m 5 "summary:" $(FORMAL_BUILD)/$*.log; exit 1; \
	fi
