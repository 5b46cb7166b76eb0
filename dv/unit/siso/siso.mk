# =============================================================================
# siso.mk : SISO engine unit test
# =============================================================================

SISO_DIR   := dv/unit/siso
SISO_BUILD := $(BUILD)/siso

# Engine sources, also built by the array bench
SISO_ENGINE_RTL := \
	rtl/ptd_siso_labels.sv \
	rtl/ptd_siso_bmu.sv \
	rtl/ptd_siso_acs4.sv \
	rtl/ptd_siso_fwd.sv \
	rtl/ptd_siso_bwd.sv \
	rtl/ptd_siso_swbuf.sv \
	rtl/ptd_siso_llr.sv \
	rtl/ptd_siso_scale.sv \
	rtl/ptd_siso_engine.sv

SISO_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_siso_pkg.sv \
	$(SISO_ENGINE_RTL) \
	rtl/chk/ptd_siso_engine_chk.sv

SISO_TB := $(SISO_DIR)/ptd_siso_engine_tb.sv

# Test name, seed, percentage of enabled cycles and extra arguments
SISO_TESTS := \
	sizes:11:100 \
	sizes_stall:12:60 \
	polys:13:85 \
	long:21:100 \
	iter_m3:14:80:+reset_window=5:+reset_delay=30 \
	iter_m2:15:100 \
	iter_long:16:90:+reset_window=2:+reset_delay=150 \
	saturated:17:90 \
	review:18:100

# Runs that the bound checker must stop, with the message it must give
SISO_FAIL_TESTS := \
	bound_violation:19:forward_start_vector_spread_600 \
	review_282:20:forward_candidate_spread_532

SISO_VFLAGS := --binary --timing --assert -Wall rtl/lint/ptd_lint.vlt \
	--x-initial unique --x-assign unique --timescale 1ns/1ps \
	--top-module ptd_siso_engine_tb -Mdir $(SISO_BUILD)/obj -O2

SISO_SIM := $(SISO_BUILD)/obj/Vptd_siso_engine_tb

.PHONY: test-siso

$(SISO_SIM): $(SISO_RTL) $(SISO_TB)
	@mkdir -p $(SISO_BUILD)
	$(VERILATOR) $(SISO_VFLAGS) $(SISO_RTL) $(SISO_TB) > $(SISO_BUILD)/build.log 2>&1 || \
		(cat $(SISO_BUILD)/build.log; exit 1)

$(SISO_BUILD)/vectors.stamp: $(SISO_DIR)/siso_vectors.py $(wildcard dv/model/ptd_model/*.py)
	@mkdir -p $(SISO_BUILD)
	$(PYTHON) $(SISO_DIR)/siso_vectors.py --out $(SISO_BUILD)
	@touch $@

test-siso: $(SISO_SIM) $(SISO_BUILD)/vectors.stamp
	@set -e; for test in $(SISO_TESTS); do \
		name=$$(echo $$test | cut -d: -f1); seed=$$(echo $$test | cut -d: -f2); \
		en=$$(echo $$test | cut -d: -f3); extra=$$(echo $$test | cut -d: -f4- | tr ':' ' '); \
		log=$(SISO_BUILD)/$$name.log; \
		$(call unit_stop_on_fail,siso,$$name,$$log,$(SISO_SIM) +vectors=$(SISO_BUILD)/$$name.vec \
			+seed=$$seed +en_percent=$$en $$extra +verilator+seed+$$seed +verilator+rand+reset+2); \
		echo "PASS siso $$name: $$(grep -h '^bound checker\|^largest' $$log | tr '\n' ' ')"; \
	done
	@set -e; for test in $(SISO_FAIL_TESTS); do \
		name=$$(echo $$test | cut -d: -f1); seed=$$(echo $$test | cut -d: -f2); \
		message=$$(echo $$test | cut -d: -f3 | tr '_' ' '); \
		log=$(SISO_BUILD)/$$name.log; \
		if $(SISO_SIM) +vectors=$(SISO_BUILD)/$$name.vec +seed=$$seed +verilator+seed+$$seed \
			+verilator+rand+reset+2 > $$log 2>&1; then \
			echo "FAIL siso $$name: the bound checker did not stop the run"; exit 1; fi; \
		grep -q "Assertion failed.*$$message" $$log || \
			{ tail -20 $$log; echo "FAIL siso $$name: wrong failure"; exit 1; }; \
		echo "PASS siso $$name: bound checker stopped the run ($$message)"; \
	done
