# =============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# =============================================================================
DESIGN_NAME ?= ptd_top
WORK        ?= $(abspath ../build/syn/$(DESIGN_NAME))
FLOW        = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
              DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK) FLOW_VARIANT=base

# Units of ptd_top laid out one by one, those with the longest paths first.
# One SISO engine stands for the eight of the array and one channel row buffer
# for its eight row buffers. The array itself is laid out as its boundary
# metric pool and the rest without engines and row buffers. The AGU is laid
# out as its table RAM and the rest, and the extrinsic store as its sub-banks
# and its output sets. The de-rate-matcher, DMA and encoder are laid
# out in pieces, each body piece without the sub-units of the others. One part
# of the encoder's table check stands for both.
PNR_UNITS ?= ptd_siso_engine ptd_perm_net_flat ptd_ext_sets_flat ptd_siso_array_flat \
             ptd_array_pool ptd_array_rowbuf ptd_agu_table_flat ptd_job_queue_flat \
             ptd_iter_ctrl_flat ptd_llr_store_flat ptd_ext_banks_flat ptd_csr_flat \
             ptd_output_flat ptd_agu_body_flat ptd_derm_body_flat ptd_derm_bytes_flat \
             ptd_derm_expand_flat ptd_derm_wb_flat ptd_dma_body_flat ptd_dma_rd_clients_flat \
             ptd_dma_wr_clients_flat ptd_encoder_body_flat ptd_enc_core_flat ptd_enc_seen \
             ptd_enc_output_flat

.PHONY: fresh synth floorplan pnr signoff pnr-all pnr-report keep keep-signoff keep-synth timing units equiv equiv-kept

# The flow does not see a change of the constraints, the port arrivals of the
# piece or the clock-tree hook, so a work folder synthesized before such a
# change is removed and the piece starts again
SYNTH_SDC    = $(WORK)/results/asap7/$(DESIGN_NAME)/base/1_2_yosys.sdc
TIMING_FILES = constraint.sdc cts_latency.tcl $(wildcard budget/$(DESIGN_NAME).tcl)
fresh:
	@if [ -f $(SYNTH_SDC) ] && [ -n "$$(find $(TIMING_FILES) -newer $(SYNTH_SDC))" ]; then \
	  echo "syn: timing files newer than the synthesis of $(DESIGN_NAME), starting again"; \
	  rm -rf $(WORK); \
	fi

# Synthesis followed by the setup summary at the slow corner and the unit
# breakdown
synth: fresh
	test -n "$(FLOW_HOME)"
	$(FLOW) synth
	$(MAKE) timing TIMING_STAGE=1_synth
	$(MAKE) units UNITS_STAGE=1_synth

floorplan:
	$(FLOW) floorplan

# One unit to the end of the flow, then routed nets and slack per corner. The
# flow's run target pipes through tee and never fails, so the report is
# removed first and must be there afterwards.
SIGNOFF_RPT = $(WORK)/reports/asap7/$(DESIGN_NAME)/base/signoff.rpt
pnr: fresh
	test -n "$(FLOW_HOME)"
	$(FLOW) finish
	$(MAKE) signoff

# Sign-off of a finished layout, also on its own to judge a kept layout again
# with the sign-off script of this tree
signoff:
	test -n "$(FLOW_HOME)"
	rm -f $(SIGNOFF_RPT)
	$(FLOW) run RUN_SCRIPT=$(abspath signoff.tcl) RUN_LOG_NAME_STEM=signoff
	test -s $(SIGNOFF_RPT)

# Every unit is laid out even after a failure, and the target fails at the
# end with the names of the units whose layout or table row failed
pnr-all:
	@failed=; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) pnr keep DESIGN_NAME=$$unit WORK=$(abspath ../build/syn/$$unit) || \
	    failed="$$failed $$unit"; \
	done; \
	$(MAKE) pnr-report || failed="$$failed pnr-report"; \
	if [ -n "$$failed" ]; then echo "pnr-all: failed:$$failed"; exit 1; fi

# Table of the kept layouts against a release tree (RELEASE=HEAD when not
# given), which fails on a unit without reports or kept from another tree
RELEASE ?= HEAD
pnr-report:
	../scripts/pnr_report.py --release $(RELEASE) signoff $(PNR_UNITS)

# The sign-off reports of a finished layout are copied into the repository,
# with the step times of the flow and the commit the layout was taken from,
# because the flow's own work folder is not kept
KEEP_DIR     = signoff/$(DESIGN_NAME)
KEEP_REPORTS = $(WORK)/reports/asap7/$(DESIGN_NAME)/base
KEEP_LOGS    = $(WORK)/logs/asap7/$(DESIGN_NAME)/base

# Step times, the commit, and a check that no folder of this machine is kept.
# The kept reports themselves do not mark the tree modified.
define KEEP_TAIL
cd $(KEEP_LOGS) && grep -H '^Elapsed time' *.log > $(abspath $(KEEP_DIR))/steps.txt
{ git -C $(WORK) rev-parse --short=7 HEAD; \
  git -C $(WORK) diff --quiet HEAD -- ':(top)' ':(top,exclude)syn/signoff' || echo modified; } \
  | paste -sd- > $(KEEP_DIR)/tree.txt
! grep -rlF -e '$(FLOW_HOME)' -e '$(abspath ..)' -e '$(WORK)' $(KEEP_DIR)
endef

# Commit of the sign-off script that wrote signoff.rpt, which can be later
# than the layout when a kept layout is judged again
define KEEP_JUDGE
{ git rev-parse --short=7 HEAD; git diff --quiet HEAD -- signoff.tcl || echo modified; } \
  | paste -sd- > $(KEEP_DIR)/judge.txt
endef

keep:
	test -s $(SIGNOFF_RPT)
	rm -rf $(KEEP_DIR)
	mkdir -p $(KEEP_DIR)
	for report in synth_stat.txt signoff.rpt 5_route_drc.rpt; do \
	  sed '/^Found gzip magic/d' $(KEEP_REPORTS)/$$report > $(KEEP_DIR)/$$report || exit 1; \
	done
	$(KEEP_TAIL)
	$(KEEP_JUDGE)

# A kept layout judged again replaces only its sign-off report, from the work
# folder of the same tree
keep-signoff:
	test -s $(SIGNOFF_RPT)
	test "$$(cat $(KEEP_DIR)/tree.txt)" = "$$(git -C $(WORK) rev-parse --short=7 HEAD)"
	sed '/^Found gzip magic/d' $(SIGNOFF_RPT) > $(KEEP_DIR)/signoff.rpt
	$(KEEP_JUDGE)

# The same for a synthesis with its slow-corner timing and unit breakdown
keep-synth:
	rm -rf $(KEEP_DIR)
	mkdir -p $(KEEP_DIR)
	for report in timing_1_synth.rpt units_1_synth.rpt; do \
	  sed '/^Found gzip magic/d' $(KEEP_REPORTS)/$$report > $(KEEP_DIR)/$$report || exit 1; \
	done
	sed -n '/^timing: /,$$p' $(KEEP_LOGS)/timing_1_synth.log > $(KEEP_DIR)/timing_1_synth.txt
	test -s $(KEEP_DIR)/timing_1_synth.txt
	$(KEEP_TAIL)

# Stage to time (1_synth, 2_1_floorplan or 3_place)
TIMING_STAGE ?= 1_synth
timing:
	$(FLOW) run RUN_SCRIPT=$(abspath timing.tcl) TIMING_STAGE=$(TIMING_STAGE) \
	  RUN_LOG_NAME_STEM=timing_$(TIMING_STAGE)

# Cells, flops, macros and area of each unit, and the largest flop registers
UNITS_STAGE  ?= 1_synth
UNITS_EXPAND ?= u_siso_array
units:
	$(FLOW) run RUN_SCRIPT=$(abspath units.tcl) UNITS_STAGE=$(UNITS_STAGE) \
	  UNITS_EXPAND="$(UNITS_EXPAND)" RUN_LOG_NAME_STEM=units_$(UNITS_STAGE)

# A layout piece of an earlier tree against the same piece of a release tree
# (PIECE=ptd_derm_body_flat TREE=02b03d8, RELEASE=HEAD when not given)
equiv:
	test -n "$(PIECE)" -a -n "$(TREE)"
	cd .. && scripts/equiv_piece.sh $(PIECE) $(TREE) $(RELEASE)

# Every kept layout against a release tree (RELEASE=HEAD when not given)
equiv-kept:
	cd .. && scripts/equiv_kept.sh $(RELEASE)
