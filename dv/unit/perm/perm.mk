# =============================================================================
# perm.mk : permutation network and extrinsic store testbench
# =============================================================================

PERM_BUILD := $(BUILD)/perm
PERM_SRC   := rtl/ptd_pkg.sv rtl/ptd_half_if.sv rtl/ptd_addr_if.sv rtl/ptd_ext_rd_if.sv \
              rtl/ptd_ext_wr_if.sv rtl/ptd_bank_if.sv rtl/ptd_hd_rd_if.sv rtl/ptd_soft_rd_if.sv \
              rtl/ptd_ram_1r1w.sv rtl/ptd_perm_map.sv rtl/ptd_perm_blocked.sv \
              rtl/ptd_perm_net.sv rtl/ptd_ext_hd_port.sv rtl/ptd_ext_soft.sv rtl/ptd_ext_store.sv \
              rtl/chk/ptd_perm_net_chk.sv rtl/chk/ptd_ext_store_chk.sv dv/unit/perm/ptd_perm_tb.sv

# Test and seed of each run
PERM_RUNS  := qpp:41 qpp:42 table:53 table:54 rate:61 reset:71

.PHONY: test-perm
test-perm:
	mkdir -p $(PERM_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(PERM_BUILD)/obj --top-module ptd_perm_tb $(PERM_SRC) \
	  > $(PERM_BUILD)/build.log
	@status=0; for run in $(PERM_RUNS); do \
	  test=$${run%%:*}; seed=$${run##*:}; log=$(PERM_BUILD)/$$test-$$seed.log; \
	  $(PERM_BUILD)/obj/Vptd_perm_tb $(VSIM_RUN) +test=$$test +seed=$$seed > $$log 2>&1; \
	  if grep -q "^PASS perm $$test" $$log && ! grep -q "FAIL\|%Error" $$log; then \
	    echo "PASS perm $$test seed $$seed"; \
	  else \
	    echo "FAIL perm $$test seed $$seed"; tail -n 20 $$log; status=1; \
	  fi; \
	done; exit $$status
