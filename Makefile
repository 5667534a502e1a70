# ============================================================================
# Makefile : lint, test, elab and sign-off targets
# ============================================================================

SHELL        := /bin/bash
TOP          := mdc_top
BUILD        ?= build
VERILATOR    ?= verilator
JOBS         ?= 4
COVERAGE     ?= 0
CCACHE       := $(shell command -v ccache 2> /dev/null)
VFLAGS       := --timing --assert -Wno-fatal -Irtl/include \
                --x-assign unique --x-initial unique -j $(JOBS) \
                -MAKEFLAGS "OPT_FAST=-Og OPT_SLOW=-O0 OPT_GLOBAL=-O1 OBJCACHE=$(CCACHE)"
ifeq ($(COVERAGE),1)
VFLAGS       += --coverage-line --coverage-user dv/coverage/coverage.vlt
endif
UNITS        := $(sort $(notdir $(wildcard dv/unit/*)))
TOP_TESTS    := $(shell grep -v '^\#' dv/tb/tests.txt 2>/dev/null | awk '{print $$1}')
SEEDS        ?= 1 2 3
MUTANTS      := $(shell awk -F'\t' 'NR > 1 {print $$1}' dv/mutants/mutants.tsv)
FORMAL_TASKS := $(foreach f,$(wildcard dv/formal/*/*.sby),$(addprefix $(basename $(notdir $(f)))_, \
                $(or $(shell awk '/^\[tasks\]/{t=1;next} /^\[/{t=0} t&&NF{print $$1}' $(f)),default)))
EQUIV_TASKS  := $(shell grep -o -E 'make formal-[A-Za-z0-9_]+' dv/mutants/equivalent.txt | cut -d- -f2-)

export TMPDIR := /tmp
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: ci lint test elab model formal coverage synth pnr pnr-place pnr-report mutants mutants-ci clean top-build

# ----------------------------------------------------------------------------
# CI entry
# ----------------------------------------------------------------------------
# Every check below runs as one job of scripts/run_tests.sh, so that the
# top-level build overlaps lint, elaboration, formal tasks, unit tests and
# mutants. The tests run once, on models built for coverage, and the coverage
# report follows from the same run. A failed job fails CI before the report
# is read, and a failed report fails it as well.
CI_BUILD     := $(BUILD)/ci

ci:
	@rm -f $(CI_BUILD)/unit/*/cov_*.dat $(CI_BUILD)/top/cov_*.dat $(CI_BUILD)/mutants/*/result \
	    $(CI_BUILD)/formal/*.log
	@COVERAGE=1 BUILD=$(CI_BUILD) scripts/run_tests.sh lint elab \
	    $(addprefix formal-,$(FORMAL_TASKS)) $(addprefix unit-,$(UNITS)) \
	    $(addprefix top-,$(TOP_TESTS)) $(addprefix mutant-,$(MUTANTS)) ; jobs=$$? ; \
	BUILD=$(CI_BUILD) scripts/mutants.sh summary all ; mutants=$$? ; \
	python3 scripts/coverage.py $(CI_BUILD) ; report=$$? ; \
	[ $$jobs -eq 0 ] && [ $$mutants -eq 0 ] && [ $$report -eq 0 ]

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
	        +verilator+coverage+file+$(BUILD)/unit/$*/cov_$$s.dat > $$log 2>&1 ; rc=$$? ; \
	    grep -E '^(PASS|FAIL|RESULT|MEASURE)' $$log | tail -5 ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log ; then \
	        tail -20 $$log ; echo "FAIL unit $* seed $$s (rc $$rc)" ; exit 1 ; fi ; \
	done

top-build: $(BUILD)/top/sim

# The model is rebuilt when COVERAGE changes, so that a coverage run never
# reuses a model built without it
$(BUILD)/top/coverage_$(COVERAGE).flag:
	@mkdir -p $(BUILD)/top
	@rm -f $(BUILD)/top/coverage_*.flag
	@touch $@

$(BUILD)/top/sim: $(wildcard rtl/*.v rtl/include/*.vh dv/tb/* dv/tests/* dv/checkers/*.sv) \
                  $(BUILD)/top/coverage_$(COVERAGE).flag
	@mkdir -p $(BUILD)/top
	@$(VERILATOR) --binary $(VFLAGS) -f dv/tb/tb.f --top-module tb_top \
	    -Mdir $(BUILD)/top -o sim > $(BUILD)/top/build.log 2>&1 || \
	    { tail -30 $(BUILD)/top/build.log ; exit 1 ; }

top-%: $(BUILD)/top/sim
	@seeds="$(SEED)" ; [ -n "$$seeds" ] || seeds="$$(awk '$$1=="$*" {for (i=2;i<=NF;i++) print $$i}' dv/tb/tests.txt)" ; \
	for s in $${seeds:-1} ; do \
	    log=$(BUILD)/top/$*_$$s.log ; \
	    timeout 900 $(BUILD)/top/sim +test=$* +seed=$$s +verilator+rand+reset+2 \
	        +verilator+seed+$$s +verilator+coverage+file+$(BUILD)/top/cov_$*_$$s.dat \
	        > $$log 2>&1 ; rc=$$? ; \
	    grep -E '^(PASS|FAIL|RESULT|MEASURE|MISS)' $$log | tail -20 ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log ; then \
	        tail -20 $$log ; echo "FAIL top $* seed $$s (rc $$rc)" ; exit 1 ; fi ; \
	done

# ----------------------------------------------------------------------------
# Coverage: every unit and top-level test on instrumented models
# ----------------------------------------------------------------------------
coverage:
	@rm -f $(BUILD)/cov/unit/*/cov_*.dat $(BUILD)/cov/top/cov_*.dat
	@COVERAGE=1 BUILD=$(BUILD)/cov scripts/run_tests.sh $(addprefix unit-,$(UNITS)) \
	    $(addprefix top-,$(TOP_TESTS)) ; tests=$$? ; \
	python3 scripts/coverage.py $(BUILD)/cov && [ $$tests -eq 0 ]

# ----------------------------------------------------------------------------
# Sign-off steps outside the per-landing CI
# ----------------------------------------------------------------------------
model:
	dv/model/run.sh $(BUILD)/model

# A task that has not ended in PASS within the limit fails
FORMAL_LIMIT ?= 1200

formal:
	BUILD=$(BUILD) scripts/run_tests.sh $(addprefix formal-,$(FORMAL_TASKS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@t=$* ; base=$${t%_*} ; task=$${t##*_} ; dir=$$(dirname dv/formal/*/$$base.sby) ; \
	echo "sby $$base $$task" ; \
	(cd $$dir && timeout $(FORMAL_LIMIT) sby -f -d $(abspath $(BUILD))/formal/$$t $$base.sby \
	    $$( [ "$$task" != default ] && echo $$task )) > $(BUILD)/formal/$$t.log 2>&1 ; rc=$$? ; \
	[ $$rc -eq 124 ] && echo "time-out after $(FORMAL_LIMIT) s" >> $(BUILD)/formal/$$t.log ; \
	tail -1 $(BUILD)/formal/$$t.log ; \
	if [ $$rc -ne 0 ] || ! tail -1 $(BUILD)/formal/$$t.log | grep -q 'DONE (PASS'; then \
	    tail -5 $(BUILD)/formal/$$t.log ; echo "FAIL formal $$t" ; exit 1 ; fi

synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))

pnr-place:
	$(MAKE) -C syn pnr-place BUILD=$(abspath $(BUILD))

pnr-report:
	@$(MAKE) -s -C syn pnr-report BUILD=$(abspath $(BUILD))

# ----------------------------------------------------------------------------
# Gate level: synthesized netlists in the top-level smoke test and the
# X-start reset check
# ----------------------------------------------------------------------------
# Both checks run mdc_top with the units below replaced by their synthesized
# netlists (flattened, one module each). The smoke test leaves out the units'
# bound checkers, which look at internal signals. The full mdc_top netlist
# needs more than 7 GB in the Icarus compiler, so it is not used.
GATE_UNITS   ?= mdc_timing mdc_refresh mdc_power mdc_calib mdc_phy_if mdc_hazard mdc_qos_arb \
                mdc_tick mdc_txq mdc_port_fe mdc_regs mdc_sched
CELL_DIR     := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS   = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
GATE_DIR      = $(BUILD)/gate

# smoke leaves refresh off, so refresh_pb runs after it on the same build
GATE_TESTS   ?= smoke refresh_pb

GATE_SMOKE_UNITS ?= $(GATE_UNITS)

# The refresh pair checker is bound in mdc_chan but reads the refresh
# engine's internal nets, so it leaves with the engine's own checker. The
# power-state bound checker in the power checker's file reads the refresh
# debt, so that file leaves with the refresh engine as well.
# The read-return checker is bound inside the port front end, whose netlist
# is flat.
gate_checkers = $(1) $(if $(filter mdc_refresh,$(1)),mdc_refresh_pair mdc_power) \
                $(if $(filter mdc_port_fe,$(1)),mdc_rd_return)

# The testbench reads the QoS arbiter's bucket levels by hierarchical name,
# which a netlist gets back from a probe bound over its flops.
gate_probes   = $(wildcard $(foreach unit,$(1),dv/gate/$(unit)_probe.sv))

# A unit with a shell, dv/gate/<unit>_gate.v, has its netlist renamed
# <unit>_netlist and run inside the shell. A unit whose instances set
# parameters has one netlist per parameter set of syn/gate_params.txt,
# renamed <unit>_netlist_<values>, and its shell takes the parameters and
# picks the netlist synthesized with them. The refresh engine's and the
# power-state manager's shells give the tests and the channel checker back
# the state they read by hierarchical name.
GATE_PARAMS  := syn/gate_params.txt
GATE_SHELLS  := $(patsubst dv/gate/%_gate.v,%,$(wildcard dv/gate/mdc_*_gate.v))

# The port front end's write and read buffers are register-file macros in
# its netlist, which run on the models under dv/models.
gate_models   = $(if $(filter mdc_port_fe,$(1)),$(wildcard dv/models/fakeregfile_*.v))

# Verilator evaluates the UDP flops of the PDK models like continuous logic,
# so the smoke test takes its flops from dv/gate/mdc_gate_seq.v. Icarus runs
# the PDK models as they are.
SMOKE_CELL_MODELS = $(filter-out %_SEQ_RVT_TT_220101.v,$(CELL_MODELS)) dv/gate/mdc_gate_seq.v

gate_pattern  = $(subst $(eval) ,|,$(strip $(1)))
gate_rtl      = $(shell grep -v -E '/($(call gate_pattern,$(1)))\.v$$' rtl/mdc.f)
gate_netlist  = $(abspath $(BUILD))/syn/results/asap7/gate_$(1)/base/1_2_yosys.v
gate_netlists = $(foreach unit,$(1),$(if $(filter $(unit),$(GATE_SHELLS)), \
                    $(GATE_DIR)/$(unit)_netlist.v dv/gate/$(unit)_gate.v,$(call gate_netlist,$(unit)))) \
                $(call gate_models,$(1))

.PHONY: gate gate-netlists gate-shells gate-smoke gate-reset

gate: gate-smoke gate-reset

gate-netlists:
	$(MAKE) -C syn gate-netlists GATE_UNITS="$(GATE_UNITS)" BUILD=$(abspath $(BUILD))

gate-shells: gate-netlists
	@mkdir -p $(GATE_DIR)
	@for unit in $(filter $(GATE_SHELLS),$(GATE_UNITS)) ; do \
	    : > $(GATE_DIR)/$${unit}_netlist.v ; \
	    sets="$$(awk -v unit=$$unit '$$1 == unit {$$1 = "" ; sub(/^ +/, "") ; gsub(/[ =]+/, "_") ; print}' \
	        $(GATE_PARAMS))" ; \
	    for values in $${sets:-defaults} ; do \
	        if [ $$values = defaults ] ; then name=$$unit ; module=$${unit}_netlist ; \
	        else name=$${unit}_$$values ; module=$${unit}_netlist_$$values ; fi ; \
	        netlist=$(call gate_netlist,$$name) ; \
	        sed -E "s/^module $$unit ?\(/module $$module(/" $$netlist >> $(GATE_DIR)/$${unit}_netlist.v ; \
	        grep -q "^module $$module(" $(GATE_DIR)/$${unit}_netlist.v || \
	            { echo "FAIL no module $$unit in $$netlist" ; exit 1 ; } ; \
	    done ; \
	done

gate-smoke: gate-shells
	@[ -n "$(strip $(GATE_TESTS))" ] || { echo "FAIL no gate-level test named" ; exit 1 ; }
	@mkdir -p $(GATE_DIR)/smoke
	@echo "$(call gate_rtl,$(GATE_SMOKE_UNITS))" | tr ' ' '\n' > $(GATE_DIR)/smoke/tb.f
	@grep -v -E '^-f rtl/mdc.f|/($(call gate_pattern,$(call gate_checkers,$(GATE_SMOKE_UNITS))))_chk\.sv$$' dv/tb/tb.f \
	    >> $(GATE_DIR)/smoke/tb.f
	@echo "$(call gate_netlists,$(GATE_SMOKE_UNITS)) $(call gate_probes,$(GATE_SMOKE_UNITS)) $(SMOKE_CELL_MODELS)" | \
	    tr ' ' '\n' | grep . >> $(GATE_DIR)/smoke/tb.f
	$(VERILATOR) --binary $(VFLAGS) -Wno-lint -Wno-style -f $(GATE_DIR)/smoke/tb.f \
	    --top-module tb_top -Mdir $(GATE_DIR)/smoke -o sim > $(GATE_DIR)/smoke/build.log 2>&1 || \
	    { tail -30 $(GATE_DIR)/smoke/build.log ; exit 1 ; }
	@fail="" ; for test in $(GATE_TESTS) ; do \
	    log=$(GATE_DIR)/smoke/$$test.log ; \
	    timeout 1800 $(GATE_DIR)/smoke/sim +test=$$test +seed=1 +verilator+rand+reset+2 \
	        +verilator+seed+1 > $$log 2>&1 ; rc=$$? ; \
	    grep -E '^(PASS|FAIL)' $$log | tail -5 ; \
	    if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$log ; then \
	        tail -20 $$log ; echo "FAIL gate-level $$test with $(GATE_SMOKE_UNITS)" ; fail="$$fail $$test" ; fi ; \
	done ; \
	[ -z "$$fail" ]

# Icarus runs in SystemVerilog mode because mdc_hazard drives variables from
# continuous assignments, which Verilog-2005 does not allow, when GATE_UNITS
# leaves it in RTL.
#
# The Icarus compiler needs more than 8 GB for all the netlists at once, so
# the reset check runs twice: once with the units of GATE_RESET_SPLIT as
# netlists and once with the other units of GATE_UNITS, each time with the
# rest in RTL.
GATE_RESET_SPLIT ?= mdc_txq mdc_port_fe mdc_regs

gate_reset_run = $(if $(strip $(1)),dir=$(GATE_DIR)/reset_$(2) ; mkdir -p $$dir ; \
    echo "reset check with $(strip $(1))" ; \
    if iverilog -g2012 -Irtl/include -o $$dir/sim.vvp dv/gate/tb_gate_reset.v $(call gate_rtl,$(1)) \
        $(call gate_netlists,$(1)) $(CELL_MODELS) > $$dir/build.log 2>&1 ; then \
        vvp -n $$dir/sim.vvp > $$dir/run.log 2>&1 ; rc=$$? ; tail -3 $$dir/run.log ; \
        if [ $$rc -ne 0 ] || ! grep -q '^PASS' $$dir/run.log ; then \
            grep 'control bit' $$dir/run.log | head ; fail="$$fail $(2)" ; fi ; \
    else grep -v sorry $$dir/build.log | tail -30 ; fail="$$fail $(2)" ; fi ;)

gate-reset: gate-shells
	@fail="" ; \
	$(call gate_reset_run,$(filter $(GATE_RESET_SPLIT),$(GATE_UNITS)),split) \
	$(call gate_reset_run,$(filter-out $(GATE_RESET_SPLIT),$(GATE_UNITS)),rest) \
	[ -z "$$fail" ] || { echo "FAIL gate-level reset:$$fail" ; exit 1 ; }

# The proofs of the equivalent rows run first, so that the count can check them
mutants:
	@$(MAKE) --no-print-directory -k BUILD=$(BUILD) $(addprefix formal-,$(EQUIV_TASKS)) ; proofs=$$? ; \
	BUILD=$(BUILD) scripts/mutants.sh run all ; rows=$$? ; \
	[ $$proofs -eq 0 ] && [ $$rows -eq 0 ]

mutants-ci:
	@$(MAKE) --no-print-directory -k BUILD=$(BUILD) $(addprefix formal-,$(EQUIV_TASKS)) ; proofs=$$? ; \
	BUILD=$(BUILD) scripts/mutants.sh run ci ; rows=$$? ; \
	[ $$proofs -eq 0 ] && [ $$rows -eq 0 ]

mutant-%:
	@BUILD=$(BUILD) MUTANT_JOBS=$(JOBS) scripts/mutants.sh run $*

clean:
	rm -rf $(BUILD)
