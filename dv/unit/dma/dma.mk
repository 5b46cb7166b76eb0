# =============================================================================
# dma.mk : DMA unit test build and seeds
# =============================================================================

BUILD ?= build

DMA_DIR   := dv/unit/dma
DMA_BUILD := $(BUILD)/dma
DMA_SEEDS ?= amber basalt cobalt dunlin ember

# Second build with the stop of the completion client (WR_CPL, bit 3)
DMA_STOP_BUILD := $(BUILD)/dma_stop
DMA_STOP_SEEDS ?= amber basalt

DMA_RTL := \
	rtl/ptd_pkg.sv \
	rtl/ptd_dma_rd_if.sv \
	rtl/ptd_dma_wr_if.sv \
	rtl/ptd_ram_1r1w.sv \
	rtl/ptd_dma_fifo.sv \
	rtl/ptd_dma_arb.sv \
	rtl/ptd_dma_burst_gen.sv \
	rtl/ptd_dma_rd_client.sv \
	rtl/ptd_dma_rd.sv \
	rtl/ptd_dma_wr_client.sv \
	rtl/ptd_dma_wr.sv \
	rtl/ptd_dma.sv

DMA_CHK := \
	rtl/chk/ptd_axi_chk.sv \
	rtl/chk/ptd_dma_arb_chk.sv \
	rtl/chk/ptd_dma_fifo_chk.sv \
	rtl/chk/ptd_dma_burst_gen_chk.sv \
	rtl/chk/ptd_dma_rd_client_chk.sv \
	rtl/chk/ptd_dma_wr_client_chk.sv \
	rtl/chk/ptd_dma_wr_chk.sv \
	rtl/chk/ptd_dma_chk.sv

DMA_TB := \
	$(DMA_DIR)/ptd_dma_tb_pkg.sv \
	$(DMA_DIR)/ptd_dma_tb_mem.sv \
	$(DMA_DIR)/ptd_dma_tb_rd_client.sv \
	$(DMA_DIR)/ptd_dma_tb_wr_client.sv \
	$(DMA_DIR)/ptd_dma_tb.sv

DMA_VFLAGS := --binary --timing --assert --timescale 1ns/1ps \
	--x-initial unique --x-assign unique -j $(JOBS) \
	--top-module ptd_dma_tb -Mdir $(DMA_BUILD) -o Vptd_dma_tb

# Each seed name maps to a number through cksum, below 2^31 for Verilator
DMA_RUN_FLAGS := +verilator+rand+reset+2

.PHONY: test-dma

$(DMA_BUILD)/Vptd_dma_tb: $(DMA_RTL) $(DMA_CHK) $(DMA_TB) $(DMA_DIR)/dma.mk
	@mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(DMA_VFLAGS) $(DMA_RTL) $(DMA_CHK) $(DMA_TB)

$(DMA_STOP_BUILD)/Vptd_dma_tb: $(DMA_RTL) $(DMA_CHK) $(DMA_TB) $(DMA_DIR)/dma.mk
	@mkdir -p $(DMA_STOP_BUILD)
	$(VERILATOR) $(DMA_VFLAGS:$(DMA_BUILD)=$(DMA_STOP_BUILD)) -GWR_STOP=5\'h8 \
	  $(DMA_RTL) $(DMA_CHK) $(DMA_TB)

test-dma: $(DMA_BUILD)/Vptd_dma_tb $(DMA_STOP_BUILD)/Vptd_dma_tb
	@for run in $(addprefix $(DMA_BUILD):,$(DMA_SEEDS)) \
	            $(addprefix $(DMA_STOP_BUILD):,$(DMA_STOP_SEEDS)); do \
	  dir=$${run%%:*}; seed=$${run#*:}; \
	  number=$$(( $$(printf '%s' $$seed | cksum | cut -d' ' -f1) % 2147483647 + 1 )); \
	  log=$$dir/$$seed.log; \
	  if $$dir/Vptd_dma_tb +seed=$$seed +verilator+seed+$$number $(DMA_RUN_FLAGS) \
	       > $$log 2>&1 && grep -q '^PASS' $$log && ! grep -q 'FAIL' $$log; then \
	    grep -E "^(RATE|PASS|stop:|held:)" $$log; \
	  else \
	    grep -m 20 -E 'FAIL|Error' $$log; \
	    echo "FAIL: dma seed $$seed of $$dir, log in $$log"; \
	    exit 1; \
	  fi; \
	done
