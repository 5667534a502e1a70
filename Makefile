# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL        := /bin/bash
TOP          := mdc_top
BUILD        ?= build
SEED         ?= 1
VERILATOR    ?= verilator
VFLAGS       := --timing --assert -Wno-fatal -Irtl/include --x-assign unique --x-initial unique -j 4
UNITS        := $(notdir $(wildcard dv/unit/*))

.PHONY: lint test elab unit-% top model formal synth pnr mutants clean

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
lint:
	$(VERILATOR) --lint-only -Wall -Irtl/include rtl/lint.vlt -f rtl/mdc.f --top-module $(TOP)
	slang -q -Irtl/include -f rtl/mdc.f --top $(TOP)

# ----------------------------------------------------------------------------
# Unit tests, one folder each under dv/unit
# ----------------------------------------------------------------------------
unit-%:
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) --binary $(VFLAGS) -f dv/unit/$*/tb.f --top-module tb_$* \
	    -Mdir $(BUILD)/unit/$* -o sim > $(BUILD)/unit/$*/build.log 2>&1 || \
	    (tail -40 $(BUILD)/unit/$*/build.log; exit 1)
	@for s in $(SEEDS_$*) ; do \
	    $(BUILD)/unit/$*/sim +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s \
	        > $(BUILD)/unit/$*/run_$$s.log 2>&1 ; rc=$$? ; \
	    tail -3 $(BUILD)/unit/$*/run_$$s.log ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $(BUILD)/unit/$*/run_$$s.log ; then \
	        echo "FAIL unit $* seed $$s" ; exit 1 ; fi ; \
	done

SEEDS_DEFAULT := 1 2 3
$(foreach u,$(UNITS),$(eval SEEDS_$(u) ?= $(SEEDS_DEFAULT)))

test: $(addprefix unit-,$(UNITS))

# ----------------------------------------------------------------------------
# Elaboration checks
# ----------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	TMPDIR=/tmp yosys -q -l $(BUILD)/elab/elab.log -s syn/elab.ys

clean:
	rm -rf $(BUILD)
