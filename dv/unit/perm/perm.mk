# =============================================================================
# perm.mk : permutation network and extrinsic store testbench
# =============================================================================

PERM_BUILD := $(BUILD)/perm
PERM_SRC   := rtl/ptd_pkg.sv rtl/ptd_half_if.sv rtl/ptd_addr_if.sv rtl/ptd_ext_rd_if.sv \
              rtl/ptd_ext_wr_if.sv rtl/ptd_bank_if.sv rtl/ptd_hd_rd_if.sv rtl/ptd_soft_rd_if.sv \
              rtl/ptd_ram_1r1w.sv rtl/ptd_ram_1r1w_mask.sv rtl/ptd_perm_map.sv \
              rtl/ptd_perm_blocked.sv \
              rtl/ptd_perm_net.sv rtl/ptd_ext_banks.sv rtl/ptd_ext_hd_port.sv rtl/ptd_ext_soft.sv \
              rtl/ptd_ext_sets.sv rtl/ptd_ext_store.sv \
              rtl/chk/ptd_perm_net_chk.sv rtl/chk/ptd_ext_store_chk.sv rtl/chk/ptd_soft_rd_chk.sv \
              dv/unit/common/ptd_qpp_tb_pkg.sv dv/unit/perm/ptd_perm_tb.sv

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
	$(call unit_seed_runs,perm,perm $(1),$(PERM_BUILD)/$(1)/Vptd_perm_tb,$(PERM_BUILD)/$(1)-,$(3))
endef

.PHONY: test-perm
test-perm:
	$(call perm_runs,obj,,$(PERM_RUNS))
	$(call perm_runs,min_obj,-GSOFT_OUT_EN=0,$(PERM_MIN_RUNS))
