# =============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# =============================================================================
DESIGN_NAME ?= ptd_top
WORK        ?= $(abspath ../build/syn/$(DESIGN_NAME))
FLOW        = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath config.mk) \
              DESIGN_NAME=$(DESIGN_NAME) WORK_HOME=$(WORK) FLOW_VARIANT=base

.PHONY: synth floorplan pnr

synth:
	test -n "$(FLOW_HOME)"
	$(FLOW) synth

floorplan:
	$(FLOW) floorplan

pnr:
	$(FLOW) grt
