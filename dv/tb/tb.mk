# =============================================================================
# tb.mk : top-level testbench builds and the top-level test list
# =============================================================================

TB_DIR    := dv/tb
TB_LIST   := dv/tests/top_tests.txt
BUILD_CFG ?= default

TB_SOURCES := $(TB_DIR)/ptd_tb_pkg.sv \
              $(TB_DIR)/ptd_top_bus_pkg.sv \
              $(TB_DIR)/ptd_top_shell.sv \
              $(TB_DIR)/ptd_axi_mem_bfm.sv \
              $(TB_DIR)/ptd_axi_mgr_chk.sv \
              $(TB_DIR)/ptd_axi_mem_chk.sv \
              $(TB_DIR)/ptd_axil_master.sv \
              $(TB_DIR)/ptd_irq_monitor.sv \
              $(TB_DIR)/ptd_irq_checker.sv \
              $(TB_DIR)/ptd_tb_driver.sv \
              $(TB_DIR)/ptd_tb_case.sv \
              $(TB_DIR)/ptd_tb_tests.sv \
              $(TB_DIR)/ptd_tb_bounds.sv \
              $(TB_DIR)/ptd_tb_top.sv

# Build options of each configuration
TB_F_default := $(DEFAULT_F)
TB_F_minimal := $(MINIMAL_F)
TB_G_default :=
TB_G_minimal := $(MINIMAL_G)
TB_C_default := $(CHECK_F)
TB_C_minimal := $(CHECK_MIN_F)

TB_DEPS := $(TB_SOURCES) $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f syn/models/*.v)

.PHONY: tb-build tb-lint test-top soak enc-sweep

tb-build: $(BUILD)/tb_$(BUILD_CFG)/Vptd_tb_top

# A failed rebuild must not leave an old binary behind
$(BUILD)/tb_%/Vptd_tb_top: $(TB_DEPS)
	rm -f $@
	mkdir -p $(BUILD)/tb_$*
	$(VERILATOR) $(VSIM_FLAGS) --timescale 1ns/1ps -Mdir $(BUILD)/tb_$* \
	  --top-module ptd_tb_top $(TB_G_$*) -f $(TB_F_$*) -f $(TB_C_$*) $(TB_SOURCES) \
	  -o Vptd_tb_top > $(BUILD)/tb_$*/build.log 2>&1 || (tail -n 20 $(BUILD)/tb_$*/build.log; false)

# Tests of a build or case that could not be made are reported as failures
test-top:
	-$(MAKE) --no-print-directory -k -j 3 cases $(BUILD)/tb_default/Vptd_tb_top \
	  $(BUILD)/tb_minimal/Vptd_tb_top
	$(TB_DIR)/run_top.sh $(TB_LIST) $(BUILD)

# Lint of the testbench sources with the default build
tb-lint:
	$(VERILATOR) --lint-only -Wall --timing --timescale 1ns/1ps rtl/lint/ptd_lint.vlt \
	  $(TB_DIR)/ptd_tb_lint.vlt --top-module ptd_tb_top -f $(DEFAULT_F) -f $(CHECK_F) $(TB_SOURCES)
	$(SLANG) -q --top ptd_tb_top -f $(DEFAULT_F) -f $(CHECK_F) $(TB_SOURCES)

# Random mixed traffic outside make test, one seed at a time
SOAK_SEEDS ?= 20
SOAK_FIRST ?= 1
SOAK_BUILD ?= default

soak: $(BUILD)/tb_$(SOAK_BUILD)/Vptd_tb_top
	PYTHON=$(PYTHON) $(TB_DIR)/run_soak.sh $(SOAK_SEEDS) $(SOAK_FIRST) $(BUILD) $(SOAK_BUILD)

# Encode stream rate over placement seeds, outside make test
ENC_SWEEP_SEEDS ?= 24

enc-sweep: $(BUILD)/tb_default/Vptd_tb_top
	PYTHON=$(PYTHON) TOP_JOBS=$(JOBS) $(TB_DIR)/run_enc_sweep.sh $(ENC_SWEEP_SEEDS) $(BUILD)
