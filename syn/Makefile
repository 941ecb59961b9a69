# Synthesis and layout through the OpenROAD flow

FLOW_HOME ?= /opt/orfs/flow
CONFIG := $(CURDIR)/config.mk
WORK ?= $(CURDIR)/../build/syn
NUM_CORES ?= $(shell nproc)

.PHONY: synth pnr

synth:
	@mkdir -p $(WORK)
	cd $(WORK) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
		WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES) synth
	@echo "synth: reports in $(WORK)/reports and logs in $(WORK)/logs"

pnr:
	@mkdir -p $(WORK)
	cd $(WORK) && TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CONFIG) \
		WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)
