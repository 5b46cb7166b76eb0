# =============================================================================
# formal.mk : SymbiYosys proofs of the AGU, job queue and SISO units, lint
# =============================================================================

BUILD ?= build
SBY   ?= sby

FORMAL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_BUILD := $(abspath $(BUILD))/formal

FORMAL_AGU_TASKS := k64_m1 k56_m1 k48_m1 k40_m1 k64_m2 k56_m2 k48_m2 \
                    k40_m2 k64_m4 k56_m4 k48_m4 k40_m4 k64_m8 k48_m8
FORMAL_JQ_LONG   := fetch_live2 cpl2 cpl4 cpl_live2
FORMAL_JQ_SHORT  := fetch4 fetch2
FORMAL_ARRAY_TASKS := stall
FORMAL_ENGINE_TASKS := done_busy

# The longest runs come first, so a parallel make ends sooner. The fetch
# proofs take about a minute and go last.
FORMAL_RUNS := $(addprefix ptd_jq.,$(FORMAL_JQ_LONG)) \
               $(addprefix ptd_agu.,$(FORMAL_AGU_TASKS)) \
               $(addprefix ptd_jq.,$(FORMAL_JQ_SHORT)) \
               $(addprefix ptd_siso_array.,$(FORMAL_ARRAY_TASKS)) \
               $(addprefix ptd_siso_engine.,$(FORMAL_ENGINE_TASKS))

# =============================================================================
# Lint
# =============================================================================
# Each harness and proof unit with the sources of its proof, at its default
# parameters
FORMAL_AGU_SRC := rtl/ptd_pkg.sv rtl/ptd_job_if.sv rtl/ptd_dma_rd_if.sv rtl/ptd_half_if.sv \
                  rtl/ptd_addr_if.sv rtl/ptd_dma_rd_idle.sv rtl/ptd_agu_prep.sv rtl/ptd_agu.sv \
                  $(FORMAL_DIR)/ptd_agu_formal.sv
FORMAL_JQ_SRC  := rtl/ptd_pkg.sv rtl/ptd_csr_if.sv rtl/ptd_dma_rd_if.sv rtl/ptd_dma_wr_if.sv \
                  rtl/ptd_job_if.sv rtl/ptd_ram_1r1w.sv rtl/ptd_jq_fetch.sv rtl/ptd_jq_ring.sv \
                  $(FORMAL_DIR)/ptd_jq_qpp_stub.sv rtl/ptd_jq_check.sv rtl/ptd_jq_complete.sv \
                  rtl/ptd_jq_irq.sv rtl/ptd_job_queue.sv $(FORMAL_DIR)/ptd_formal_calm.sv \
                  $(FORMAL_DIR)/ptd_jq_formal.sv
FORMAL_CPL_SRC := rtl/ptd_pkg.sv rtl/ptd_dma_wr_if.sv rtl/ptd_ram_1r1w.sv rtl/ptd_jq_complete.sv \
                  $(FORMAL_DIR)/ptd_formal_calm.sv $(FORMAL_DIR)/ptd_jq_cpl_formal.sv
FORMAL_LLR_SRC := rtl/ptd_pkg.sv rtl/ptd_siso_pkg.sv rtl/ptd_siso_llr.sv rtl/ptd_siso_scale.sv \
                  $(FORMAL_DIR)/ptd_formal_llr_scale.sv
FORMAL_ARRAY_SRC := rtl/ptd_pkg.sv rtl/ptd_array_pkg.sv rtl/ptd_siso_pkg.sv rtl/ptd_half_if.sv \
                    rtl/ptd_siso_ctl_if.sv rtl/ptd_llr_rd_if.sv rtl/ptd_ext_rd_if.sv \
                    rtl/ptd_ext_wr_if.sv rtl/ptd_ram_1r1w.sv rtl/ptd_array_fetch.sv \
                    rtl/ptd_array_pool.sv rtl/ptd_array_rowbuf.sv rtl/ptd_array_tail.sv \
                    rtl/ptd_siso_array.sv syn/ptd_siso_array_flat.sv \
                    $(FORMAL_DIR)/ptd_siso_engine_stub.sv $(FORMAL_DIR)/ptd_formal_calm.sv \
                    $(FORMAL_DIR)/ptd_siso_array_formal.sv
FORMAL_ENGINE_SRC := rtl/ptd_pkg.sv rtl/ptd_siso_pkg.sv rtl/ptd_siso_labels.sv rtl/ptd_siso_bmu.sv \
                     rtl/ptd_siso_acs4.sv rtl/ptd_siso_fwd.sv rtl/ptd_siso_bwd.sv \
                     rtl/ptd_siso_swbuf.sv rtl/ptd_siso_llr.sv rtl/ptd_siso_scale.sv \
                     rtl/ptd_siso_engine.sv $(FORMAL_DIR)/ptd_formal_calm.sv \
                     $(FORMAL_DIR)/ptd_formal_siso_engine.sv
FORMAL_MITER_SRC := $(shell grep -v '^\#' $(FORMAL_DIR)/ptd_formal_siso_array.f)

FORMAL_LINT := $(VERILATOR) --lint-only -Wall -I$(FORMAL_DIR) rtl/lint/ptd_lint.vlt \
               $(FORMAL_DIR)/ptd_formal_lint.vlt

.PHONY: lint-formal
lint-formal:
	$(FORMAL_LINT) --top-module ptd_agu_formal $(FORMAL_AGU_SRC)
	$(SLANG) -q --top ptd_agu_formal $(FORMAL_AGU_SRC)
	$(FORMAL_LINT) --top-module ptd_jq_formal $(FORMAL_JQ_SRC)
	$(SLANG) -q --top ptd_jq_formal $(FORMAL_JQ_SRC)
	$(FORMAL_LINT) --top-module ptd_jq_cpl_formal $(FORMAL_CPL_SRC)
	$(SLANG) -q --top ptd_jq_cpl_formal $(FORMAL_CPL_SRC)
	$(FORMAL_LINT) --top-module ptd_formal_llr_scale $(FORMAL_LLR_SRC)
	$(SLANG) -q --top ptd_formal_llr_scale $(FORMAL_LLR_SRC)
	$(FORMAL_LINT) --top-module ptd_siso_array_formal $(FORMAL_ARRAY_SRC)
	$(SLANG) -q --top ptd_siso_array_formal $(FORMAL_ARRAY_SRC)
	$(FORMAL_LINT) --top-module ptd_formal_siso_engine $(FORMAL_ENGINE_SRC)
	$(SLANG) -q --top ptd_formal_siso_engine $(FORMAL_ENGINE_SRC)
	$(FORMAL_LINT) --top-module ptd_formal_siso_array $(FORMAL_MITER_SRC)
	$(SLANG) -q --top ptd_formal_siso_array $(FORMAL_MITER_SRC)

# =============================================================================
# Proofs
# =============================================================================
.PHONY: formal
formal: $(addprefix $(FORMAL_BUILD)/,$(addsuffix .pass,$(FORMAL_RUNS)))
	@cat $^

# One run per task. Anything but PASS, including a timeout or an undecided
# engine, fails the target. The summary line carries the mode and depth, and
# a proof in prove mode holds at every depth.
$(FORMAL_BUILD)/%.pass: $(wildcard $(FORMAL_DIR)/*.sv $(FORMAL_DIR)/*.svh $(FORMAL_DIR)/*.sby) \
                        $(wildcard $(FORMAL_DIR)/../rtl/*.sv) \
                        $(FORMAL_DIR)/../syn/ptd_siso_array_flat.sv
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
