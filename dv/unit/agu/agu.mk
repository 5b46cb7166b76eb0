# =============================================================================
# agu.mk : AGU unit testbench
# =============================================================================

AGU_BUILD := $(BUILD)/agu
AGU_SRC   := rtl/ptd_pkg.sv rtl/ptd_job_if.sv rtl/ptd_dma_rd_if.sv rtl/ptd_half_if.sv \
             rtl/ptd_addr_if.sv rtl/ptd_ram_1r1w.sv rtl/ptd_dma_rd_idle.sv \
             rtl/ptd_perm_blocked.sv rtl/ptd_agu_prep.sv rtl/ptd_agu_table.sv rtl/ptd_agu.sv \
             rtl/chk/ptd_agu_chk.sv rtl/chk/ptd_agu_perm_chk.sv \
             dv/unit/common/ptd_qpp_tb_pkg.sv dv/unit/agu/ptd_agu_tb.sv

# Test and seed of each run
AGU_RUNS  := sweep:11 table:23 table:24 table:25 reset:37 edges:26 wb_hold:41

.PHONY: test-agu
test-agu:
	mkdir -p $(AGU_BUILD)
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(AGU_BUILD)/obj --top-module ptd_agu_tb $(AGU_SRC) \
	  > $(AGU_BUILD)/build.log
	$(call unit_seed_runs,agu,agu,$(AGU_BUILD)/obj/Vptd_agu_tb,$(AGU_BUILD)/,$(AGU_RUNS))
