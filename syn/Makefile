# ============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# ============================================================================
REPO      := $(abspath ..)
BUILD     ?= build
DESIGN    ?= mdc_top
NUM_CORES ?= 4
WORK      := $(abspath $(REPO)/$(BUILD))/syn
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/config.mk \
             WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES) \
             DESIGN_NAME=$(DESIGN) DESIGN_NICKNAME=$(DESIGN)

# ABC hangs on a long temporary path
export TMPDIR := /tmp
export MDC_SYN_WORK := $(WORK)
export MDC_SYN_TOP  := $(DESIGN)

.PHONY: synth pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	    { echo "FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }

synth: check-flow
	$(ORFS) synth
	MDC_SYN_LIBS="$$($(ORFS) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	    sta -no_init -exit timing.tcl > $(WORK)/timing_$(DESIGN).txt
	python3 report.py $(WORK)/timing_$(DESIGN).txt

pnr: check-flow
	$(ORFS)
