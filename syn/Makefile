# =============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# =============================================================================
DESIGN_NAME ?= ptd_top
WORK        ?= $(abspath ../build/syn/$(DESIGN_NAME))
FLOW        = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
              DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK) FLOW_VARIANT=base

.PHONY: synth floorplan pnr timing

synth:
	test -n "$(FLOW_HOME)"
	$(FLOW) synth

floorplan:
	$(FLOW) floorplan

pnr:
	$(FLOW) grt

# Stage to time (1_synth, 2_1_floorplan or 3_place)
TIMING_STAGE ?= 1_synth
timing:
	$(FLOW) run RUN_SCRIPT=$(abspath timing.tcl) TIMING_STAGE=$(TIMING_STAGE) \
	  RUN_LOG_NAME_STEM=timing_$(TIMING_STAGE)
