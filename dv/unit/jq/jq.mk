# =============================================================================
# jq.mk : register file and job queue unit tests
# =============================================================================

BUILD     ?= build
VERILATOR ?= verilator

JQ_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
JQ_ROOT  := $(JQ_DIR)/../../..
JQ_BUILD := $(BUILD)/jq

JQ_RTL := \
	$(JQ_ROOT)/rtl/ptd_pkg.sv \
	$(JQ_ROOT)/rtl/ptd_csr_if.sv \
	$(JQ_ROOT)/rtl/ptd_dma_rd_if.sv \
	$(JQ_ROOT)/rtl/ptd_dma_wr_if.sv \
	$(JQ_ROOT)/rtl/ptd_job_if.sv \
	$(JQ_ROOT)/rtl/ptd_csr.sv \
	$(JQ_ROOT)/rtl/ptd_jq_fetch.sv \
	$(JQ_ROOT)/rtl/ptd_jq_qpp.sv \
	$(JQ_ROOT)/rtl/ptd_jq_check.sv \
	$(JQ_ROOT)/rtl/ptd_ram_1r1w.sv \
	$(JQ_ROOT)/rtl/ptd_jq_ring.sv \
	$(JQ_ROOT)/rtl/ptd_jq_complete.sv \
	$(JQ_ROOT)/rtl/ptd_jq_irq.sv \
	$(JQ_ROOT)/rtl/ptd_job_queue.sv

JQ_CHK := \
	$(JQ_ROOT)/rtl/chk/ptd_job_queue_chk.sv \
	$(JQ_ROOT)/rtl/chk/ptd_jq_desc_model.sv \
	$(JQ_ROOT)/rtl/chk/ptd_jq_retire_chk.sv \
	$(JQ_ROOT)/rtl/chk/ptd_jq_fetch_chk.sv \
	$(JQ_ROOT)/rtl/chk/ptd_jq_order_chk.sv \
	$(JQ_ROOT)/rtl/chk/ptd_axil_chk.sv

# The C++ is built at -O0 because these runs are short and compile time
# dominates.
JQ_VFLAGS := --binary --timing --assert -j $(JOBS) \
	--x-initial unique --x-assign unique \
	-Wno-fatal -Wno-lint -Wno-style \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# Named seeds, each run from random initial state
JQ_SEEDS   := 1 20261220 914
JQ_RUNARGS := +verilator+rand+reset+2

# Builds: full has every option, min leaves all four out
JQ_FULL := -GENCODER_EN=1 -GHARQ_EN=1 -GTABLE_EN=1 -GSOFT_OUT_EN=1
JQ_MIN  := -GENCODER_EN=0 -GHARQ_EN=0 -GTABLE_EN=0 -GSOFT_OUT_EN=0

$(JQ_BUILD)/check_%/Vtb_jq_check: $(JQ_RTL) $(JQ_DIR)/jq_ref_pkg.sv $(JQ_DIR)/tb_jq_check.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(JQ_VFLAGS) $(JQ_$(call jq_upper,$*)) --top-module tb_jq_check \
		--Mdir $(@D) -o $(@F) $(JQ_RTL) $(JQ_DIR)/jq_ref_pkg.sv $(JQ_DIR)/tb_jq_check.sv

$(JQ_BUILD)/queue_%/Vtb_jq: $(JQ_RTL) $(JQ_CHK) $(JQ_DIR)/jq_ref_pkg.sv $(JQ_DIR)/tb_jq.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(JQ_VFLAGS) $(JQ_$(call jq_upper,$*)) --top-module tb_jq \
		--Mdir $(@D) -o $(@F) $(JQ_RTL) $(JQ_CHK) $(JQ_DIR)/jq_ref_pkg.sv $(JQ_DIR)/tb_jq.sv

jq_upper = $(if $(filter full,$(1)),FULL,MIN)

.PHONY: test-jq
test-jq: $(foreach build,full min,$(JQ_BUILD)/check_$(build)/Vtb_jq_check $(JQ_BUILD)/queue_$(build)/Vtb_jq)
	@set -e; for build in full min; do \
	  for seed in $(JQ_SEEDS); do \
	    echo "tb_jq_check $$build seed $$seed"; \
	    $(JQ_BUILD)/check_$$build/Vtb_jq_check $(JQ_RUNARGS) +verilator+seed+$$seed; \
	    echo "tb_jq $$build seed $$seed"; \
	    $(JQ_BUILD)/queue_$$build/Vtb_jq $(JQ_RUNARGS) +verilator+seed+$$seed; \
	  done; \
	done
