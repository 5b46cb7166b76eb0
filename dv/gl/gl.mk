# =============================================================================
# gl.mk : tests of the synthesized ptd_top netlist
# =============================================================================

GL_DIR     := dv/gl
GL_BUILD   := $(BUILD)/gl
GL_NETLIST ?= $(BUILD)/syn/ptd_top/results/asap7/ptd_top/base/1_2_yosys.v
GL_CELLS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
              $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
IVERILOG   ?= iverilog
VVP        ?= vvp
GL_INLINE_TIMEOUT ?= 300

.PHONY: test-netlist test-gl-top test-gl-reset test-gl-cells test-gl-inline gl-inputs FORCE

test-netlist: test-gl-reset test-gl-top

# A missing flow or netlist fails here rather than in the simulator
gl-inputs:
	test -n "$(FLOW_HOME)"
	test -s $(GL_NETLIST)

# Verilator builds the netlist with cell functions taken from Liberty and
# written in place of the cell instances, because the vendor models (UDP
# tables, notifiers, timing-only gates) and a million cell instances make
# the build too large for the machine.
GL_LIBERTY = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_2*.lib*)

$(GL_BUILD)/gl_cells.v: $(GL_DIR)/gen_gl_cells.py $(GL_LIBERTY) | gl-inputs
	mkdir -p $(@D)
	$(PYTHON) -B $(GL_DIR)/gen_gl_cells.py $@ $(GL_LIBERTY)

# Every generated model is compared with the vendor model before use
test-gl-cells: $(GL_BUILD)/gl_cells.v $(GL_DIR)/gl_cells_check.py
	mkdir -p $(GL_BUILD)/cells
	$(PYTHON) -B $(GL_DIR)/gl_cells_check.py $< $(GL_BUILD)/cells $(filter-out %empty.v,$(GL_CELLS))
	$(IVERILOG) -g2012 -o $(GL_BUILD)/cells/check.vvp -s gl_cells_check_tb $< \
	  $(GL_BUILD)/cells/vendor_cells.v $(GL_BUILD)/cells/gl_cells_check_tb.sv \
	  > $(GL_BUILD)/cells/build.log 2>&1 || (tail -n 20 $(GL_BUILD)/cells/build.log; false)
	$(VVP) $(GL_BUILD)/cells/check.vvp | tee $(GL_BUILD)/cells/check.log
	grep -q '^PASS gl_cells' $(GL_BUILD)/cells/check.log
	! grep -q '^FAIL' $(GL_BUILD)/cells/check.log

# A change of GL_NETLIST rebuilds even when the other file is older
FORCE:

$(GL_BUILD)/netlist_path: FORCE | gl-inputs
	mkdir -p $(@D)
	echo "$(abspath $(GL_NETLIST))" | cmp -s - $@ || echo "$(abspath $(GL_NETLIST))" > $@

$(GL_BUILD)/gl_netlist.v: $(GL_NETLIST) $(GL_BUILD)/netlist_path $(GL_BUILD)/gl_cells.v \
                          $(GL_DIR)/gl_inline.py
	$(PYTHON) -B $(GL_DIR)/gl_inline.py $(GL_BUILD)/gl_cells.v $(GL_NETLIST) $@

# The inlined netlist is proven equal to the original on a set of modules
# that uses every cell function. Each module has GL_INLINE_TIMEOUT seconds,
# after which it fails.
test-gl-inline: $(GL_BUILD)/gl_netlist.v $(GL_DIR)/gl_inline_check.py
	mkdir -p $(GL_BUILD)/inline
	YOSYS=$(YOSYS) GL_INLINE_TIMEOUT=$(GL_INLINE_TIMEOUT) $(PYTHON) -B $(GL_DIR)/gl_inline_check.py $(GL_BUILD)/gl_cells.v $(GL_NETLIST) $< \
	  $(GL_BUILD)/inline \
	  "$(wildcard syn/models/*.v)" $(GL_LIBERTY) | tee $(GL_BUILD)/inline/check.log
	grep -q '^PASS gl_inline' $(GL_BUILD)/inline/check.log

# A netlist has no build options, so both netlist builds define PTD_NETLIST,
# which leaves them out of the ptd_top instance of the shell. The bound
# checkers reach into RTL internals and are left out. Yosys writes each wide
# port connection on one line (up to about 230,000 characters), above the
# preprocessor token limit. The C++ files are compiled one by one, because
# Verilator otherwise joins them into one file per build job, and each of the
# two 400 MB files of a two-job build had taken 3.7 GB and not finished after
# 8 minutes.
GL_VFLAGS := +define+PTD_NETLIST --preproc-token-limit 1000000 --output-groups 0

$(GL_BUILD)/tb_gl/Vptd_tb_top: $(GL_BUILD)/gl_netlist.v $(TB_SOURCES) | gl-inputs
	rm -f $@
	mkdir -p $(GL_BUILD)/tb_gl
	$(VERILATOR) $(VSIM_FLAGS) $(GL_VFLAGS) --timescale 1ns/1ps -Mdir $(GL_BUILD)/tb_gl \
	  --top-module ptd_tb_top $(GL_BUILD)/gl_netlist.v syn/models/*.v $(TB_SOURCES) \
	  -o Vptd_tb_top > $(GL_BUILD)/tb_gl/build.log 2>&1 || (tail -n 20 $(GL_BUILD)/tb_gl/build.log; false)

$(GL_BUILD)/cases/k40_m1/info.txt: $(CASE_DIR)/k40_m1.json $(MODEL_SRC)
	$(PYTHON) -B $(MODEL_DIR)/gen_case.py $< $(@D)

test-gl-top: test-gl-cells test-gl-inline $(GL_BUILD)/tb_gl/Vptd_tb_top $(GL_BUILD)/cases/k40_m1/info.txt
	$(TB_DIR)/run_top.sh $(GL_DIR)/gl_tests.txt $(GL_BUILD)

# Icarus starts every register at X. Compiling the full netlist with the
# vendor models takes about 14 GB for 4 minutes, the run about 5 GB.
GL_RESET_SOURCES := $(TB_DIR)/ptd_top_bus_pkg.sv $(TB_DIR)/ptd_top_shell.sv $(GL_DIR)/ptd_gl_reset_tb.sv

test-gl-reset: gl-inputs
	mkdir -p $(GL_BUILD)
	$(IVERILOG) -g2012 -DPTD_NETLIST -o $(GL_BUILD)/reset.vvp -s ptd_gl_reset_tb $(GL_NETLIST) \
	  $(GL_CELLS) syn/models/*.v $(GL_RESET_SOURCES) > $(GL_BUILD)/reset_build.log 2>&1 \
	  || (tail -n 20 $(GL_BUILD)/reset_build.log; false)
	$(VVP) $(GL_BUILD)/reset.vvp | tee $(GL_BUILD)/reset.log
	grep -q '^PASS gl_reset' $(GL_BUILD)/reset.log
