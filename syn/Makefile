# ============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# ============================================================================
REPO      := $(abspath ..)
WORK      := $(REPO)/build/syn
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/config.mk \
             WORK_HOME=$(WORK) NUM_CORES=$(shell nproc)
RESULTS   := $(WORK)/results/asap7/mdc_top/base

export TMPDIR := /tmp

.PHONY: synth pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	    { echo "FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }

synth: check-flow
	$(ORFS) synth
	sta -no_init -exit timing.tcl | tee $(WORK)/timing.txt
	python3 report.py $(WORK)

pnr: check-flow
	$(ORFS)
