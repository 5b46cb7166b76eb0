# =============================================================================
# Makefile : lint, test and elaboration of Pinios-TDEC
# =============================================================================

BUILD     ?= build
PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
FORMATTER ?= verible-verilog-format
JOBS      ?= $(shell nproc)
COVERAGE  ?= 0

# Yosys abc can hang with a long TMPDIR
export TMPDIR := /tmp

DEFAULT_F := rtl/ptd_default.f
MINIMAL_F := rtl/ptd_minimal.f
CHECK_F   := rtl/ptd_chk.f
CHECK_MIN_F := rtl/ptd_chk_minimal.f
MINIMAL_G := -GENCODER_EN=0 -GHARQ_EN=0 -GTABLE_EN=0 -GSOFT_OUT_EN=0

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall rtl/lint/ptd_lint.vlt --top-module ptd_top

# Common Verilator options of every simulation build
VSIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal \
              --x-initial unique --x-assign unique -CFLAGS -O1
VSIM_RUN   := +verilator+rand+reset+2

.PHONY: all ci lint format-check lint-default lint-minimal test elab elab-default elab-minimal \
        test-ram test-regs accuracy synth pnr clean

all: ci

# The tests of ci carry the coverage instrumentation, so each runs once and
# the coverage report reads the data those runs leave
ci: override COVERAGE := 1
ci: lint test elab coverage formal mutants

# Inside ci the mutant builds wait for the test builds, which bounds the
# memory peak of the run
mutants: | $(if $(filter ci,$(MAKECMDGOALS)),test)

# =============================================================================
# Lint
# =============================================================================
lint: format-check lint-default lint-minimal tb-lint lint-formal

FORMAT_FLAGS := rtl/lint/verible_format.flags
FORMAT_DIRS  := rtl rtl/chk rtl/asap7 dv/tb dv/unit/* dv/cov dv/gl formal syn
FORMAT_FILES := $(sort $(wildcard $(addsuffix /*.sv,$(FORMAT_DIRS))))

format-check:
	@FORMATTER=$(FORMATTER) scripts/format_check.sh $(FORMAT_FLAGS) $(FORMAT_FILES)

lint-default:
	$(VERILATOR_LINT) -f $(DEFAULT_F) -f $(CHECK_F)
	$(SLANG) -q --top ptd_top -f $(DEFAULT_F) -f $(CHECK_F)

lint-minimal:
	$(VERILATOR_LINT) $(MINIMAL_G) -f $(MINIMAL_F) -f $(CHECK_MIN_F)
	$(SLANG) -q --top ptd_top $(MINIMAL_G) -f $(MINIMAL_F) -f $(CHECK_MIN_F)

# =============================================================================
# Elaboration
# =============================================================================
elab: elab-default elab-minimal

elab-default:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/default.log -c syn/elab.tcl -- $(DEFAULT_F) ""

elab-minimal:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/minimal.log -c syn/elab.tcl -- $(MINIMAL_F) "$(MINIMAL_G)"

# =============================================================================
# Tests
# =============================================================================
# Every target in TESTS runs. A failure that carries the text its entry in
# dv/tests/known_fail.txt gives is reported as XFAIL and does not fail the run.
TESTS := test-regs test-ram test-siso test-dma test-derm test-array test-enc test-agu test-perm test-jq test-model test-top

include dv/unit/common/unit.mk
include dv/unit/siso/siso.mk
include dv/unit/dma/dma.mk
include dv/unit/derm/derm.mk
include dv/unit/array/array.mk
include dv/unit/enc/enc.mk
include dv/unit/agu/agu.mk
include dv/unit/perm/perm.mk
include dv/unit/jq/jq.mk
include dv/model/model.mk
include dv/tb/tb.mk
include formal/formal.mk
include dv/gl/gl.mk
include dv/cov/cov.mk
include dv/mutants/mutants.mk

# COVERAGE=1 builds and runs the same targets under $(BUILD)/cov with coverage
test:
	@mkdir -p $(BUILD)
	@$(if $(filter 1,$(COVERAGE)),,scripts/run_tests.sh $(BUILD)/test_summary.txt $(JOBS) $(TESTS))
	@$(if $(filter 1,$(COVERAGE)),$(MAKE) --no-print-directory coverage-test)

# Register file against the map, default build and the build without options
CSR_TB_SRC := rtl/ptd_pkg.sv rtl/ptd_csr_if.sv rtl/ptd_csr.sv rtl/chk/ptd_axil_chk.sv \
              dv/unit/regs/ptd_csr_tb.sv
CSR_RUNS   := csr_obj:alder csr_obj:rowan csr_min_obj:hazel

test-regs:
	mkdir -p $(BUILD)/regs
	cc -O1 -Wall -Werror -Isw -o $(BUILD)/regs/dump_c dv/unit/regs/ptd_regs_dump.c
	$(BUILD)/regs/dump_c > $(BUILD)/regs/header.txt
	$(VERILATOR) --binary -Wno-fatal -Mdir $(BUILD)/regs/obj --top-module ptd_regs_dump \
	  rtl/ptd_pkg.sv dv/unit/regs/ptd_regs_dump.sv > $(BUILD)/regs/build.log
	$(BUILD)/regs/obj/Vptd_regs_dump | grep '^PTD_' > $(BUILD)/regs/package.txt
	test -s $(BUILD)/regs/header.txt
	diff $(BUILD)/regs/header.txt $(BUILD)/regs/package.txt
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(BUILD)/regs/csr_obj --top-module ptd_csr_tb \
	  $(CSR_TB_SRC) > $(BUILD)/regs/csr_build.log
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(BUILD)/regs/csr_min_obj --top-module ptd_csr_tb \
	  $(MINIMAL_G) $(CSR_TB_SRC) > $(BUILD)/regs/csr_min_build.log
	@for run in $(CSR_RUNS); do \
	  obj=$${run%%:*}; seed=$${run##*:}; log=$(BUILD)/regs/$$obj-$$seed.log; \
	  number=$$(( $$(printf '%s' $$seed | cksum | cut -d' ' -f1) % 2147483647 + 1 )); \
	  $(BUILD)/regs/$$obj/Vptd_csr_tb $(VSIM_RUN) +verilator+seed+$$number +seed=$$number \
	    > $$log 2>&1; \
	  grep -q '^PASS csr' $$log && ! grep -q 'FAIL\|%Error' $$log || \
	    { grep -m 20 'FAIL\|%Error' $$log; echo "FAIL regs $$obj seed $$seed"; exit 1; }; \
	done
	@echo "PASS regs"

test-ram:
	mkdir -p $(BUILD)/ram
	$(VERILATOR) $(VSIM_FLAGS) -Mdir $(BUILD)/ram/obj --top-module ptd_ram_tb \
	  rtl/ptd_ram_sp.sv rtl/ptd_ram_1r1w.sv rtl/ptd_ram_1r1w_mask.sv rtl/asap7/ptd_ram_sp_asap7.sv \
	  rtl/asap7/ptd_ram_1r1w_asap7.sv syn/models/*.v dv/unit/ram/ptd_ram_tb.sv > $(BUILD)/ram/build.log
	$(BUILD)/ram/obj/Vptd_ram_tb $(VSIM_RUN) | tee $(BUILD)/ram/run.log
	grep -q '^PASS ram' $(BUILD)/ram/run.log

# =============================================================================
# Outside CI
# =============================================================================
synth:
	$(MAKE) -C syn synth

# Layout of every unit of ptd_top, one at a time, and the sign-off table
pnr:
	$(MAKE) -C syn pnr-all

clean:
	rm -rf $(BUILD)
