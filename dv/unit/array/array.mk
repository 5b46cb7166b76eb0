# =============================================================================
# array.mk : decode stage unit test (iteration control and SISO array)
# =============================================================================

ARRAY_DIR   := dv/unit/array
ARRAY_BUILD := $(BUILD)/array

ARRAY_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_array_pkg.sv \
	rtl/ptd_siso_pkg.sv \
	rtl/ptd_job_if.sv \
	rtl/ptd_half_if.sv \
	rtl/ptd_siso_ctl_if.sv \
	rtl/ptd_hd_rd_if.sv \
	rtl/ptd_llr_rd_if.sv \
	rtl/ptd_ext_rd_if.sv \
	rtl/ptd_ext_wr_if.sv \
	rtl/ptd_ram_1r1w.sv \
	$(SISO_ENGINE_RTL) \
	rtl/ptd_array_tail.sv \
	rtl/ptd_array_rowbuf.sv \
	rtl/ptd_array_fetch.sv \
	rtl/ptd_array_pool.sv \
	rtl/ptd_siso_array.sv \
	rtl/ptd_iter_crc.sv \
	rtl/ptd_iter_ctrl.sv \
	rtl/chk/ptd_siso_engine_chk.sv \
	rtl/chk/ptd_siso_array_chk.sv \
	rtl/chk/ptd_iter_ctrl_chk.sv

ARRAY_TB := $(ARRAY_DIR)/ptd_array_tb.sv

# Test name, vector set, seed, then percentages of read beats, write ready,
# output ready and AGU ready; budget=1 checks the decode-stage share of the cycle budget.
# An optional ninth field sets the cycle of the first read beat after the
# start (4 when left out). At 2 the beat lands with the systematic row of the
# first half-iteration, a cycle before its parity row.
ARRAY_TESTS := \
	short:short:31:100:100:100:100:1 \
	short_stall:short:32:55:70:40:60:0 \
	write_stall:short:40:100:25:100:100:0 \
	read_stall:short:41:30:100:100:100:0 \
	stops:stops:33:100:100:100:100:1 \
	stops_stall:stops:34:70:60:20:50:0 \
	crc:crc:38:100:100:100:100:1 \
	crc_stall:crc:39:60:70:30:70:0 \
	pool:pool:35:100:100:100:100:1 \
	pool_stall:pool:36:80:75:50:80:0 \
	rate:rate:37:100:100:100:100:1 \
	early_beat:short:42:100:100:100:100:1:2

ARRAY_VFLAGS := --binary --timing --assert -Wall rtl/lint/ptd_lint.vlt \
	--x-initial unique --x-assign unique --timescale 1ns/1ps \
	--top-module ptd_array_tb -Mdir $(ARRAY_BUILD)/obj -O2

ARRAY_SIM := $(ARRAY_BUILD)/obj/Vptd_array_tb

.PHONY: test-array

$(ARRAY_SIM): $(ARRAY_RTL) $(ARRAY_TB) rtl/lint/ptd_lint.vlt
	@mkdir -p $(ARRAY_BUILD)
	$(VERILATOR) $(ARRAY_VFLAGS) $(ARRAY_RTL) $(ARRAY_TB) > $(ARRAY_BUILD)/build.log 2>&1 || \
		(cat $(ARRAY_BUILD)/build.log; exit 1)

$(ARRAY_BUILD)/vectors.stamp: $(ARRAY_DIR)/array_vectors.py $(wildcard dv/model/ptd_model/*.py)
	@mkdir -p $(ARRAY_BUILD)
	$(PYTHON) $(ARRAY_DIR)/array_vectors.py --out $(ARRAY_BUILD) > $(ARRAY_BUILD)/vectors.log
	@touch $@

test-array: $(ARRAY_SIM) $(ARRAY_BUILD)/vectors.stamp
	@set -e; for test in $(ARRAY_TESTS); do \
		set -- $$(echo $$test | tr ':' ' '); \
		name=$$1; vec=$$2; seed=$$3; rd=$$4; wr=$$5; out=$$6; agu=$$7; budget=$$8; latency=$${9:-4}; \
		log=$(ARRAY_BUILD)/$$name.log; \
		$(call unit_stop_on_fail,array,$$name,$$log,$(ARRAY_SIM) +vectors=$(ARRAY_BUILD)/$$vec.vec \
			+seed=$$seed +rd_percent=$$rd +wr_percent=$$wr +out_percent=$$out +agu_percent=$$agu \
			+budget=$$budget +rd_latency=$$latency +verilator+seed+$$seed +verilator+rand+reset+2); \
		echo "PASS array $$name: $$(grep -h '^budget' $$log)"; \
	done
