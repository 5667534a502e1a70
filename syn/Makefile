# ============================================================================
# Makefile : synthesis and layout through the OpenROAD flow
# ============================================================================
REPO      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD     ?= build
DESIGN    ?= mdc_top
NUM_CORES ?= 4

# An absolute BUILD is used as given and a relative one is taken from the
# repository root, so the flow's work folder never lands under syn/.
BUILD_DIR := $(if $(filter /%,$(BUILD)),$(BUILD),$(REPO)/$(BUILD))
WORK      := $(abspath $(BUILD_DIR))/syn
ORFS       = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(REPO)/syn/config.mk \
             WORK_HOME=$(WORK) NUM_CORES=$(NUM_CORES)

# Layout runs, one per line of pnr_runs.txt unless RUNS names some. A run
# marked place-only is left out of the full flow and taken by pnr-place.
RUNS      ?= $(shell awk '!/^\#/ && NF && $$NF != "place-only" {print $$1}' $(REPO)/syn/pnr_runs.txt)

# ABC hangs on a long temporary path
export TMPDIR := /tmp
export MDC_SYN_WORK := $(WORK)

.PHONY: synth pnr pnr-place pnr-report check-flow gate-netlists

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	    { echo "FLOW_HOME does not point at the OpenROAD flow scripts"; exit 1; }

# ----------------------------------------------------------------------------
# Synthesis at full size, timed at the slow corner
# ----------------------------------------------------------------------------
synth: check-flow
	$(ORFS) DESIGN_NAME=$(DESIGN) DESIGN_NICKNAME=$(DESIGN) synth
	MDC_SYN_TOP=$(DESIGN) \
	MDC_SYN_LIBS="$$($(ORFS) DESIGN_NAME=$(DESIGN) DESIGN_NICKNAME=$(DESIGN) -s print-LIB_FILES | \
	    sed -n 's/^LIB_FILES: //p')" \
	    sta -no_init -exit $(REPO)/syn/timing.tcl > $(WORK)/timing_$(DESIGN).txt
	python3 $(REPO)/syn/report.py $(WORK)/timing_$(DESIGN).txt

# ----------------------------------------------------------------------------
# Layout, one run at a time
# ----------------------------------------------------------------------------
# Every run goes to the end of the flow even when an earlier one failed, and
# the table lists each run's figures or its failing stage.
pnr: check-flow
	@fail="" ; for run in $(RUNS) ; do \
	    set -- $$(awk -v r=$$run '$$1 == r {$$1 = "" ; print}' $(REPO)/syn/pnr_runs.txt) ; \
	    [ $$# -ge 1 ] || { echo "no run $$run in pnr_runs.txt" ; exit 1 ; } ; \
	    module=$$1 ; shift ; params="$$(echo $$* | sed 's/place-only//' | tr '=' ' ')" ; \
	    echo "pnr $$run: $$module $$*" ; \
	    mkdir -p $(WORK)/logs ; \
	    $(ORFS) DESIGN_NAME=$$module DESIGN_NICKNAME=$$run \
	        VERILOG_TOP_PARAMS="$$params" \
	        > $(WORK)/logs/pnr_$$run.log 2>&1 || fail="$$fail $$run" ; \
	done ; \
	python3 $(REPO)/syn/pnr_report.py $(WORK) $(RUNS) ; report=$$? ; \
	[ -z "$$fail" ] || echo "flow stopped in:$$fail" ; \
	[ -z "$$fail" ] && [ $$report -eq 0 ]

# Placement timing only: each run stops after global and detailed placement
# and one timing repair on placement parasitics. place_timing.tcl writes the
# worst paths before and after the repair to place_timing.rpt.
pnr-place: check-flow
	@for run in $(RUNS) ; do \
	    set -- $$(awk -v r=$$run '$$1 == r {$$1 = "" ; print}' $(REPO)/syn/pnr_runs.txt) ; \
	    [ $$# -ge 1 ] || { echo "no run $$run in pnr_runs.txt" ; exit 1 ; } ; \
	    module=$$1 ; shift ; params="$$(echo $$* | sed 's/place-only//' | tr '=' ' ')" ; \
	    echo "pnr-place $$run: $$module $$*" ; \
	    mkdir -p $(WORK)/logs ; \
	    $(ORFS) DESIGN_NAME=$$module DESIGN_NICKNAME=$$run \
	        VERILOG_TOP_PARAMS="$$params" \
	        PRE_REPAIR_TIMING_POST_PLACE_TCL=$(REPO)/syn/place_timing.tcl \
	        POST_REPAIR_TIMING_POST_PLACE_TCL=$(REPO)/syn/place_timing.tcl \
	        place_repair_timing > $(WORK)/logs/place_$$run.log 2>&1 || \
	        { tail -20 $(WORK)/logs/place_$$run.log ; echo "flow stopped in: $$run" ; exit 1 ; } ; \
	    grep -E '^(STAGE|wns|tns)' $(WORK)/reports/asap7/$$run/base/place_timing.rpt ; \
	done

# Table of the runs as they stand, without running the flow
pnr-report:
	@python3 $(REPO)/syn/pnr_report.py $(WORK) $(RUNS)

# ----------------------------------------------------------------------------
# Flattened netlists for the gate-level smoke test
# ----------------------------------------------------------------------------
# Flattening leaves one module per unit, so no two netlists define the same
# submodule. A unit with lines in gate_params.txt gets one netlist per line,
# synthesized with that line's parameter values and named by them.
#
# ABC maps with its area script here. The speed script can run for hours on
# the 48-entry selects of the queue and scheduler, and the gate-level checks
# test function, not timing.
GATE_UNITS  ?= mdc_timing
GATE_PARAMS := $(REPO)/syn/gate_params.txt

gate-netlists: check-flow
	@mkdir -p $(WORK) ; for unit in $(GATE_UNITS) ; do \
	    sets="$$(awk -v unit=$$unit '$$1 == unit {$$1 = "" ; sub(/^ +/, "") ; gsub(/ +/, ",") ; print}' \
	        $(GATE_PARAMS))" ; \
	    for set in $${sets:-defaults} ; do \
	        if [ $$set = defaults ] ; then name=gate_$$unit ; params="" ; \
	        else name=gate_$${unit}_$$(echo $$set | tr ',=' '__') ; params="$$(echo $$set | tr ',=' '  ')" ; fi ; \
	        echo "synth $$name $$params" ; \
	        $(ORFS) DESIGN_NAME=$$unit DESIGN_NICKNAME=$$name VERILOG_TOP_PARAMS="$$params" \
	            SYNTH_HIERARCHICAL=0 ABC_AREA=1 synth \
	            > $(WORK)/$$name.log 2>&1 || { tail -20 $(WORK)/$$name.log ; exit 1 ; } ; \
	    done ; \
	done
