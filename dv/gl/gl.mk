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

.PHONY: test-netlist test-gl-top test-gl-reset gl-inputs

test-netlist: test-gl-reset test-gl-top

# A missing flow or netlist fails here rather than in the simulator
gl-inputs:
	test -n "$(FLOW_HOME)"
	test -s $(GL_NETLIST)

# The testbench passes the build options as parameters, which the netlist
# no longer has, so PINNOTFOUND is waived. The bound checkers reach into RTL
# internals and are left out.
$(GL_BUILD)/tb_gl/Vptd_tb_top: $(GL_NETLIST) $(TB_SOURCES) | gl-inputs
	rm -f $@
	mkdir -p $(GL_BUILD)/tb_gl
	$(VERILATOR) $(VSIM_FLAGS) -Wno-PINNOTFOUND --timescale 1ns/1ps -Mdir $(GL_BUILD)/tb_gl \
	  --top-module ptd_tb_top $(GL_NETLIST) $(GL_CELLS) syn/models/*.v $(TB_SOURCES) \
	  -o Vptd_tb_top > $(GL_BUILD)/tb_gl/build.log 2>&1 || (tail -n 20 $(GL_BUILD)/tb_gl/build.log; false)

$(GL_BUILD)/cases/k40_m1/info.txt: $(CASE_DIR)/k40_m1.json $(MODEL_SRC)
	$(PYTHON) -B $(MODEL_DIR)/gen_case.py $< $(@D)

test-gl-top: $(GL_BUILD)/tb_gl/Vptd_tb_top $(GL_BUILD)/cases/k40_m1/info.txt
	$(TB_DIR)/run_top.sh $(GL_DIR)/gl_tests.txt $(GL_BUILD)

# Icarus starts every register at X
test-gl-reset: gl-inputs
	mkdir -p $(GL_BUILD)
	$(IVERILOG) -g2012 -o $(GL_BUILD)/reset.vvp -s ptd_gl_reset_tb $(GL_NETLIST) $(GL_CELLS) \
	  syn/models/*.v $(GL_DIR)/ptd_gl_reset_tb.sv > $(GL_BUILD)/reset_build.log 2>&1 \
	  || (tail -n 20 $(GL_BUILD)/reset_build.log; false)
	$(VVP) $(GL_BUILD)/reset.vvp | tee $(GL_BUILD)/reset.log
	grep -q '^PASS gl_reset' $(GL_BUILD)/reset.log
