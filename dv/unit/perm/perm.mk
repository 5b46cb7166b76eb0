# =============================================================================
# perm.mk : permutation network and extrinsic store testbench
# =============================================================================

PERM_BUILD := $(BUILD)/perm
PERM_SRC   := rtl/ptd_pkg.sv rtl/ptd_half_if.sv rtl/ptd_addr_if.sv rtl/ptd_ext_rd_if.sv \
              rtl/ptd_ext_wr_if.sv rtl/ptd_bank_if.sv rtl/ptd_hd_rd_if.sv rtl/ptd_soft_rd_if.sv \
              rtl/ptd_ram_1r1w.sv rtl/ptd_ram_1r1w_mask.sv rtl/ptd_perm_map.sv \
              rtl/ptd_perm_blocked.sv \
              rtl/ptd_perm_net.sv rtl/ptd_ext_hd_port.sv rtl/ptd_ext_soft.sv rtl/ptd_ext_store.sv \
              rtl/chk/ptd_perm_net_chk.sv rtl/chk/ptd_ext_store_chk.sv rtl/chk/ptd_soft_rd_chk.sv \
              dv/unit/perm/ptd_perm_tb.sv

# Test and seed of each run, in the default build and in the build without
# soft output
PERM_RUNS     := qpp:41 qpp:42 table:53 table:54 rate:61 reset:71 flush:73
PERM_MIN_RUNS := qpp:43 reset:72

# Build into directory 1 with the parameters of 2, then run the list of 3
define perm_runs
	@if [ -n "$(3)" ]; then \
	  mkdir -p $(PERM_BUILD) && \
	  $(VERILATOR) $(VSIM_FLAGS) -Mdir $(PERM_BUILD)/$(1) --top-module ptd_perm_tb $(2) $(PERM_SRC) \
	    > $(PERM_BUILD)/$(1).log 2>&1 || { tail -n 20 $(PERM_BUILD)/$(1).log; exit 1; }; \
	fi
	@status=0; for run in $(3); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(PERM_BUILD)/$(1)-$$test-$$seed.log; \
	  $(PERM_BUILD)/$(1)/Vptd_perm_tb $(VSIM_RUN) +test=$$test +seed=$$seed > $$log 2>&1; \
	  if grep -q "^PASS perm $$test" $$log && ! grep -q "FAIL\|%Error" $$log; then \
	    echo "PASS perm $(1) $$test seed $$seed"; \
	  else \
	    echo "FAIL perm $(1) $$test seed $$seed"; tail -n 20 $$log; status=1; \
	  fi; \
	done; exit $$status
endef

.PHONY: test-perm
test-perm:
	$(call perm_runs,obj,,$(PERM_RUNS))
	$(call perm_runs,min_obj,-GSOFT_OUT_EN=0,$(PERM_MIN_RUNS))
