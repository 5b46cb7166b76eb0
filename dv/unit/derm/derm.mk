# =============================================================================
# derm.mk : de-rate-matcher, channel store and output stage unit tests
# =============================================================================

DERM_DIR   := dv/unit/derm
DERM_BUILD := $(BUILD)/derm

DERM_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_derm_pkg.sv \
	rtl/ptd_job_if.sv \
	rtl/ptd_dma_rd_if.sv \
	rtl/ptd_dma_wr_if.sv \
	rtl/ptd_llr_wr_if.sv \
	rtl/ptd_llr_rd_if.sv \
	rtl/ptd_ram_sp.sv \
	rtl/ptd_dma_wr_idle.sv \
	rtl/ptd_derm_bytes.sv \
	rtl/ptd_derm_walk.sv \
	rtl/ptd_derm_setup.sv \
	rtl/ptd_derm_expand.sv \
	rtl/ptd_derm_rows.sv \
	rtl/ptd_derm_wb.sv \
	rtl/ptd_derm.sv \
	rtl/ptd_llr_store.sv \
	rtl/chk/ptd_derm_chk.sv \
	rtl/chk/ptd_llr_store_chk.sv

DERM_TB := \
	$(DERM_DIR)/ptd_derm_tb_pkg.sv \
	$(DERM_DIR)/ptd_derm_tb_rd.sv \
	$(DERM_DIR)/ptd_derm_tb_wr.sv \
	$(DERM_DIR)/ptd_derm_tb.sv

OUTPUT_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_job_if.sv \
	rtl/ptd_dma_wr_if.sv \
	rtl/ptd_hd_rd_if.sv \
	rtl/ptd_soft_rd_if.sv \
	rtl/ptd_dma_wr_idle.sv \
	rtl/ptd_output.sv \
	rtl/chk/ptd_output_chk.sv

OUTPUT_TB := \
	$(DERM_DIR)/ptd_derm_tb_pkg.sv \
	$(DERM_DIR)/ptd_derm_tb_wr.sv \
	$(DERM_DIR)/ptd_output_tb.sv

# Included by both testbench tops
DERM_INC := $(DERM_DIR)/ptd_derm_tb_reset.svh

# Run name, job list, seed, stall percent and memory latency range
DERM_RUNS := \
	directed:directed:1101:0:20:20 \
	directed_stall:directed:1102:40:1:80 \
	random:random:2201:0:5:60 \
	random_stall:random:2202:30:5:150 \
	errors:errors:3301:0:20:20 \
	errors_stall:errors:3302:25:3:40 \
	perf:perf:4401:0:100:100

# Runs of the build without HARQ
DERM_MIN_RUNS := \
	no_harq:no_harq:6601:20:5:60

# Run name, seed and stall percent, for the default and the minimal build
OUTPUT_RUNS := \
	output:5501:0 \
	output_stall:5502:40
OUTPUT_MIN_RUNS := \
	output_no_soft:7701:30

# Reset under traffic: run name, which is also the seed name, job list, reset
# point, beat of the point and reset cycles (0 for a length drawn from the seed)
DERM_RESET_RUNS := \
	derm_reset_input_first:directed:input:first:1 \
	derm_reset_input_beat:random:input:any:1 \
	derm_reset_input_last:random:input:last:0 \
	derm_reset_harq_rd_first:directed:harq_rd:first:0 \
	derm_reset_harq_rd_beat:random:harq_rd:any:1 \
	derm_reset_harq_rd_last:random:harq_rd:last:0 \
	derm_reset_wb_first:directed:harq_wr:first:1 \
	derm_reset_wb_beat:random:harq_wr:any:0 \
	derm_reset_wb_last:random:harq_wr:last:1 \
	derm_reset_errors:errors:input:any:0 \
	derm_reset_backpressure:random:backpressure:any:1 \
	derm_reset_backpressure_long:directed:backpressure:any:0
DERM_RESET_MIN_RUNS := \
	derm_reset_no_harq_input:no_harq:input:any:0 \
	derm_reset_no_harq_backpressure:no_harq:backpressure:any:1
OUTPUT_RESET_RUNS := \
	output_reset_hard_first:-:hard:first:1 \
	output_reset_hard_beat:-:hard:any:1 \
	output_reset_hard_last:-:hard:last:0 \
	output_reset_soft_first:-:soft:first:0 \
	output_reset_soft_last:-:soft:last:1 \
	output_reset_stream_first:-:stream:first:1 \
	output_reset_stream_beat:-:stream:any:0 \
	output_reset_backpressure:-:backpressure:any:1 \
	output_reset_backpressure_long:-:backpressure:any:0
OUTPUT_RESET_MIN_RUNS := \
	output_reset_no_soft_hard:-:hard:any:0 \
	output_reset_no_soft_backpressure:-:backpressure:any:1

# The memory models keep their bookkeeping in blocking variables, and their
# package carries constants that only one of the two testbenches uses
DERM_VFLAGS := --binary --timing --assert -Wall -Wno-BLKSEQ -Wno-UNUSEDPARAM rtl/lint/ptd_lint.vlt \
	--x-initial unique --x-assign unique --timescale 1ns/1ps -O2 -I$(DERM_DIR)

DERM_SIM       := $(DERM_BUILD)/obj/Vptd_derm_tb
DERM_MIN_SIM   := $(DERM_BUILD)/min_obj/Vptd_derm_tb
OUTPUT_SIM     := $(DERM_BUILD)/output_obj/Vptd_output_tb
OUTPUT_MIN_SIM := $(DERM_BUILD)/output_min_obj/Vptd_output_tb

.PHONY: test-derm

$(DERM_SIM): $(DERM_RTL) $(DERM_TB) $(DERM_INC)
	@mkdir -p $(DERM_BUILD)
	$(VERILATOR) $(DERM_VFLAGS) --top-module ptd_derm_tb -Mdir $(DERM_BUILD)/obj \
		$(DERM_RTL) $(DERM_TB) > $(DERM_BUILD)/build.log 2>&1 || \
		(cat $(DERM_BUILD)/build.log; exit 1)

$(OUTPUT_SIM): $(OUTPUT_RTL) $(OUTPUT_TB) $(DERM_INC)
	@mkdir -p $(DERM_BUILD)
	$(VERILATOR) $(DERM_VFLAGS) --top-module ptd_output_tb -Mdir $(DERM_BUILD)/output_obj \
		$(OUTPUT_RTL) $(OUTPUT_TB) > $(DERM_BUILD)/output_build.log 2>&1 || \
		(cat $(DERM_BUILD)/output_build.log; exit 1)

$(DERM_MIN_SIM): $(DERM_RTL) $(DERM_TB) $(DERM_INC)
	@mkdir -p $(DERM_BUILD)
	$(VERILATOR) $(DERM_VFLAGS) -GHARQ_EN=0 --top-module ptd_derm_tb -Mdir $(DERM_BUILD)/min_obj \
		$(DERM_RTL) $(DERM_TB) > $(DERM_BUILD)/min_build.log 2>&1 || \
		(cat $(DERM_BUILD)/min_build.log; exit 1)

$(OUTPUT_MIN_SIM): $(OUTPUT_RTL) $(OUTPUT_TB) $(DERM_INC)
	@mkdir -p $(DERM_BUILD)
	$(VERILATOR) $(DERM_VFLAGS) -GSOFT_OUT_EN=0 --top-module ptd_output_tb \
		-Mdir $(DERM_BUILD)/output_min_obj $(OUTPUT_RTL) $(OUTPUT_TB) \
		> $(DERM_BUILD)/output_min_build.log 2>&1 || \
		(cat $(DERM_BUILD)/output_min_build.log; exit 1)

$(DERM_BUILD)/cases.stamp: $(DERM_DIR)/derm_cases.py $(wildcard dv/model/ptd_model/*.py)
	@mkdir -p $(DERM_BUILD)/cases
	$(PYTHON) $(DERM_DIR)/derm_cases.py --out $(DERM_BUILD)/cases
	@touch $@

# Each run is name:list:seed:stall:lat_min:lat_max for derm_run, name:seed:stall
# for output_run
define derm_run
	@set -e; for run in $(2); do \
		name=$${run%%:*}; rest=$${run#*:}; list=$${rest%%:*}; rest=$${rest#*:}; \
		seed=$${rest%%:*}; rest=$${rest#*:}; stall=$${rest%%:*}; rest=$${rest#*:}; \
		lat_min=$${rest%%:*}; lat_max=$${rest#*:}; log=$(DERM_BUILD)/$$name.log; \
		$(call unit_stop_on_fail,derm,$$name,$$log,$(1) +cases=$(DERM_BUILD)/cases/$$list.txt \
			+seed=$$seed +stall=$$stall +lat_min=$$lat_min +lat_max=$$lat_max \
			+verilator+seed+$$seed +verilator+rand+reset+2); \
		grep -h '^INFO' $$log || true; \
		echo "PASS derm $$name: $$(grep -h '^PASS' $$log | sed 's/^PASS derm: //')"; \
	done
endef

define output_run
	@set -e; for run in $(2); do \
		name=$${run%%:*}; rest=$${run#*:}; seed=$${rest%%:*}; stall=$${rest#*:}; \
		log=$(DERM_BUILD)/$$name.log; \
		$(call unit_stop_on_fail,derm,$$name,$$log,$(1) +seed=$$seed +stall=$$stall \
			+lat_min=2 +lat_max=40 +verilator+seed+$$seed +verilator+rand+reset+2); \
		echo "PASS derm $$name: $$(grep -h '^PASS' $$log | sed 's/^PASS output: //')"; \
	done
endef

# Every reset run goes, and a failure not in dv/tests/known_fail.txt fails
# the target after the rest have run
RESET_RUN := $(DERM_DIR)/run_reset.sh

test-derm: $(DERM_SIM) $(DERM_MIN_SIM) $(OUTPUT_SIM) $(OUTPUT_MIN_SIM) $(DERM_BUILD)/cases.stamp
	$(call derm_run,$(DERM_SIM),$(DERM_RUNS))
	$(call derm_run,$(DERM_MIN_SIM),$(DERM_MIN_RUNS))
	$(call output_run,$(OUTPUT_SIM),$(OUTPUT_RUNS))
	$(call output_run,$(OUTPUT_MIN_SIM),$(OUTPUT_MIN_RUNS))
	@status=0; \
	$(RESET_RUN) $(DERM_SIM) $(DERM_BUILD) $(DERM_BUILD)/cases 5 60 $(DERM_RESET_RUNS) || status=1; \
	$(RESET_RUN) $(DERM_MIN_SIM) $(DERM_BUILD) $(DERM_BUILD)/cases 5 60 $(DERM_RESET_MIN_RUNS) || status=1; \
	$(RESET_RUN) $(OUTPUT_SIM) $(DERM_BUILD) - 2 40 $(OUTPUT_RESET_RUNS) || status=1; \
	$(RESET_RUN) $(OUTPUT_MIN_SIM) $(DERM_BUILD) - 2 40 $(OUTPUT_RESET_MIN_RUNS) || status=1; \
	exit $$status
