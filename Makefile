# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL        := /bin/bash
TOP          := mdc_top
BUILD        ?= build
VERILATOR    ?= verilator
JOBS         ?= 4
VFLAGS       := --timing --assert -Wno-fatal -Irtl/include \
                --x-assign unique --x-initial unique -j $(JOBS)
UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS    := $(shell grep -v '^\#' dv/tb/tests.txt 2>/dev/null | awk '{print $$1}')
SEEDS        ?= 1 2 3

export TMPDIR := /tmp

.PHONY: ci lint test elab model formal synth pnr mutants mutants-ci clean top-build

# ----------------------------------------------------------------------------
# CI entry
# ----------------------------------------------------------------------------
ci: lint elab test mutants-ci

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on the shipped build
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/mdc.f --top-module $(TOP)
	slang -q -Irtl/include -f rtl/mdc.f --top $(TOP)

# ----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
test:
	BUILD=$(BUILD) scripts/run_tests.sh $(addprefix unit-,$(UNITS)) $(addprefix top-,$(TOP_TESTS))

unit-%:
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) --binary $(VFLAGS) -f dv/unit/$*/tb.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 || \
	    { tail -30 $(BUILD)/unit/$*/build.log ; exit 1 ; }
	@for s in $(SEEDS) ; do \
	    log=$(BUILD)/unit/$*/run_$$s.log ; \
	    timeout 600 $(BUILD)/unit/$*/sim +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s \
	        > $$log 2>&1 ; rc=$$? ; \
	    grep -E '^(PASS|FAIL|RESULT|MEASURE)' $$log | tail -5 ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log ; then \
	        tail -20 $$log ; echo "FAIL unit $* seed $$s (rc $$rc)" ; exit 1 ; fi ; \
	done

top-build: $(BUILD)/top/sim

$(BUILD)/top/sim: $(wildcard rtl/*.v rtl/include/*.vh dv/tb/* dv/tests/* dv/checkers/*.sv)
	@mkdir -p $(BUILD)/top
	@$(VERILATOR) --binary $(VFLAGS) -CFLAGS -O1 -f dv/tb/tb.f --top-module tb_top \
	    -Mdir $(BUILD)/top -o sim > $(BUILD)/top/build.log 2>&1 || \
	    { tail -30 $(BUILD)/top/build.log ; exit 1 ; }

top-%: $(BUILD)/top/sim
	@seeds="$$(awk '$$1=="$*" {for (i=2;i<=NF;i++) print $$i}' dv/tb/tests.txt)" ; \
	for s in $${seeds:-1} ; do \
	    log=$(BUILD)/top/$*_$$s.log ; \
	    timeout 900 $(BUILD)/top/sim +test=$* +seed=$$s +verilator+rand+reset+2 \
	        +verilator+seed+$$s > $$log 2>&1 ; rc=$$? ; \
	    grep -E '^(PASS|FAIL|RESULT|MEASURE|MISS)' $$log | tail -20 ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log ; then \
	        tail -20 $$log ; echo "FAIL top $* seed $$s (rc $$rc)" ; exit 1 ; fi ; \
	done

# ----------------------------------------------------------------------------
# Sign-off steps outside the per-landing CI
# ----------------------------------------------------------------------------
model:
	dv/model/run.sh

formal:
	@mkdir -p $(BUILD)/formal
	@set -e ; for f in $(wildcard dv/formal/*/*.sby) ; do \
	    dir=$$(dirname $$f) ; base=$$(basename $$f .sby) ; \
	    tasks=$$(awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t&&NF{print $$1}' $$f) ; \
	    for t in $${tasks:-default} ; do \
	        echo "sby $$base $$t" ; \
	        (cd $$dir && sby -f -d $(abspath $(BUILD))/formal/$${base}_$$t $$base.sby $$( [ "$$t" != default ] && echo $$t )) \
	            > $(BUILD)/formal/$${base}_$$t.log 2>&1 || { tail -5 $(BUILD)/formal/$${base}_$$t.log ; exit 1 ; } ; \
	        tail -1 $(BUILD)/formal/$${base}_$$t.log ; \
	    done ; \
	done

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

mutants:
	scripts/mutants.sh run all

mutants-ci:
	scripts/mutants.sh run ci

clean:
	rm -rf $(BUILD)
