# =============================================================================
# enc.mk : encoder and rate matcher unit testbench
# =============================================================================

ENC_DIR   := dv/unit/enc
ENC_BUILD := $(BUILD)/enc

ENC_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_job_if.sv \
	rtl/ptd_dma_rd_if.sv \
	rtl/ptd_dma_wr_if.sv \
	rtl/ptd_enc_pkg.sv \
	rtl/ptd_ram_1r1w.sv \
	rtl/ptd_perm_blocked.sv \
	rtl/ptd_enc_prep.sv \
	rtl/ptd_enc_load.sv \
	rtl/ptd_enc_inbuf.sv \
	rtl/ptd_enc_lanes.sv \
	rtl/ptd_enc_rsc.sv \
	rtl/ptd_enc_seen.sv \
	rtl/ptd_enc_core.sv \
	rtl/ptd_enc_wqueue.sv \
	rtl/ptd_enc_cbuf.sv \
	rtl/ptd_rm_setup.sv \
	rtl/ptd_rm_compact.sv \
	rtl/ptd_rm_pack.sv \
	rtl/ptd_rate_match.sv \
	rtl/ptd_enc_write.sv \
	rtl/ptd_encoder.sv \
	rtl/chk/ptd_encoder_chk.sv

ENC_TB := \
	$(ENC_DIR)/ptd_enc_tb_pkg.sv \
	$(ENC_DIR)/ptd_enc_tb_mem.sv \
	$(ENC_DIR)/ptd_enc_tb.sv

# Test, seed and extra arguments. The perf runs behind a 200-cycle port model
# must sustain 16 bits per cycle. The backlog run must fill the completion
# queue and the slowout run the output beat queue up to its room margin.
ENC_TESTS := \
	basic:101 \
	sizes:102 \
	rates:103 \
	table:104 \
	errors:105 \
	mixed:106 \
	stream:107 \
	reset:112:+reset_at=2500 \
	rows:113 \
	tblerr:114 \
	edges:115 \
	backlog:116:+done_min=8 \
	slowout:117:+queue_min=56 \
	tokerr:118 \
	stale:119 \
	perf:108:+rate_min=16 \
	perf095:109:+rate_min=16 \
	perf504:110:+rate_min=16 \
	perf096:120:+rate_min=16 \
	perf128:121:+rate_min=16 \
	fast504:111:+rate_min=16

ENC_VFLAGS := --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -CFLAGS -O1 -j $(JOBS) \
	--top-module ptd_enc_tb -Mdir $(ENC_BUILD)/obj

ENC_SIM := $(ENC_BUILD)/obj/Vptd_enc_tb

.PHONY: test-enc

$(ENC_SIM): $(ENC_RTL) $(ENC_TB)
	@mkdir -p $(ENC_BUILD)
	$(VERILATOR) $(ENC_VFLAGS) $(ENC_RTL) $(ENC_TB) > $(ENC_BUILD)/build.log 2>&1 || \
		(tail -n 30 $(ENC_BUILD)/build.log; exit 1)

$(ENC_BUILD)/vectors.stamp: $(ENC_DIR)/enc_vectors.py $(wildcard dv/model/ptd_model/*.py)
	@mkdir -p $(ENC_BUILD)
	$(PYTHON) $(ENC_DIR)/enc_vectors.py --out $(ENC_BUILD)
	@touch $@

test-enc: $(ENC_SIM) $(ENC_BUILD)/vectors.stamp
	@status=0; for run in $(ENC_TESTS); do \
	  name=$$(echo $$run | cut -d: -f1); seed=$$(echo $$run | cut -d: -f2); \
	  extra=$$(echo $$run | cut -d: -f3- | tr ':' ' '); log=$(ENC_BUILD)/$$name.log; \
	  $(ENC_SIM) +verilator+rand+reset+2 +verilator+seed+$$seed +test=$$name +seed=$$seed \
	    +vectors=$(ENC_BUILD)/$$name.vec $$extra > $$log 2>&1; \
	  if grep -q "^PASS enc $$name" $$log && ! grep -q "FAIL\|%Error" $$log; then \
	    echo "PASS enc $$name: $$(grep -h 'bits per cycle' $$log)"; \
	  else \
	    echo "FAIL enc $$name"; tail -n 20 $$log; status=1; \
	  fi; \
	done; exit $$status
