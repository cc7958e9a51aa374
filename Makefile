SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

NPROC ?= $(shell nproc)
BUILD ?= build
TOP ?= pzl_top
TOP_F := rtl/pzl_top.f
SDC := syn/pzl.sdc
# wall-clock limit of one test; a hang is caught by the cycle watchdog of each test
TEST_TIMEOUT ?= 1800
MACRO_MODELS := $(shell grep -v '^//' rtl/mem/macro_models.f)
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))

# units synthesized on their own, then the rest of the top around them
SYNTH_UNITS := pzl_stage pzl_parser_engine pzl_parser_config
PNR_TOP ?= pzl_stage

include tools/tools.mk
include dv/tests.mk

TESTS := $(sort $(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))
test_files = $(word 1,$(TEST.$(1)))
test_top = $(word 2,$(TEST.$(1)))
test_seed = $(word 3,$(TEST.$(1)))
test_extra = $(wordlist 4,$(words $(TEST.$(1))),$(TEST.$(1)))

VERILATOR_LINT = verilator --lint-only -Wall --top-module $(TOP) rtl/lint_waivers.vlt
SLANG_LINT = slang -q --error-limit 0 --top $(TOP)
MACRO_BUILD = +define+PZL_RAM_MACROS -f rtl/mem/macro_models.f

LINT_JOBS := lint-verilator-sim lint-verilator-macro lint-slang-sim lint-slang-macro

.PHONY: help lint $(LINT_JOBS) elab test run-one synth boundary-timing pnr mutants coverage formal clean

help:
	@echo "make lint       lint both builds (simulation and macro) of $(TOP_F)"
	@echo "make elab       elaboration check: no latches, loops, undriven or multiply driven nets"
	@echo "make test       every test of dv/tests.mk in the simulator, $(NPROC) at a time"
	@echo "make run-one T=name   one test"
	@echo "make coverage   every test in Verilator with line, branch and toggle coverage"
	@echo "make vl-test    every test in Verilator without coverage"
	@echo "make synth      synthesis of $(SYNTH_UNITS) and the rest, with equivalence checks"
	@echo "make synth-unit U=module   one module alone, with its equivalence check"
	@echo "make boundary-timing   two stage netlists timed across the stage bus (after synth)"
	@echo "make pnr        layout of $(PNR_TOP) in the stock OpenROAD flow (after synth)"
	@echo "make formal     SymbiYosys jobs in formal/"
	@echo "make mutants    mutation run over the mutant table in dv/mutants"
	@echo "make clean      remove $(BUILD)/"

lint:
	@$(MAKE) --no-print-directory -j4 $(LINT_JOBS)

lint-verilator-sim:
	$(VERILATOR_LINT) -f $(TOP_F)

lint-verilator-macro:
	$(VERILATOR_LINT) $(MACRO_BUILD) -f $(TOP_F)

lint-slang-sim:
	$(SLANG_LINT) -f $(TOP_F)

lint-slang-macro:
	$(SLANG_LINT) $(MACRO_BUILD) -f $(TOP_F)

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB_RUN) 2>&1 | tee $(BUILD)/elab/elab.log

# tests

test:
	@rm -rf $(BUILD)/test
	@$(MAKE) --no-print-directory -j$(NPROC) $(TESTS:%=$(BUILD)/test/%.rc)
	@dv/test_summary.sh $(BUILD)/test dv/known_failing.txt $(TESTS)

run-one:
	@rm -f $(BUILD)/test/$(T).rc $(BUILD)/test/$(T).log
	@$(MAKE) --no-print-directory $(BUILD)/test/$(T).rc
	@dv/test_summary.sh $(BUILD)/test dv/known_failing.txt $(T)

$(BUILD)/test/%.rc:
	@mkdir -p $(@D)
	@echo "run $*"
	@rc=0; timeout $(TEST_TIMEOUT) $(call SIM_RUN,$(call test_files,$*),$(call test_top,$*),$(call test_seed,$*),$(call test_extra,$*)) \
	  > $(BUILD)/test/$*.log 2>&1 || rc=$$?; echo $$rc > $@

# the same tests in Verilator, and line, branch and toggle coverage

include dv/verilator.mk

# synthesis and equivalence, per unit and for the rest of the top

# One unit at a time, whatever -j says, because synthesis of the top or the stage
# takes 8 to 11 GB and their equivalence checks 11 GB or more. The stage runs last.
SYNTH_ORDER := pzl_parser_engine pzl_parser_config $(TOP) pzl_stage pzl_stage_id1

synth: $(foreach unit,$(SYNTH_ORDER),.WAIT $(BUILD)/synth/$(unit)/equiv.done)

# unit, black boxes
define synth_rules
$(BUILD)/synth/$(1)/out/$(1).v: | synth-inputs
	@mkdir -p $$(@D)
	$$(call SYNTH_REF,$(1),$(1),$(2),$(BUILD)/synth/$(1))
	$$(call SYNTH_RUN,$(1),$(1),$(2),$(BUILD)/synth/$(1)) 2>&1 | tee $(BUILD)/synth/$(1)/synth.log

$(BUILD)/synth/$(1)/equiv.done: $(BUILD)/synth/$(1)/out/$(1).v
	$$(call EQUIV_JOB,$(1),$(1),$(2),$(BUILD)/synth/$(1))
	$$(call EQUIV_RUN,$(1),$(1),$(2),$(BUILD)/synth/$(1))
	touch $$@
endef

$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_rules,$(unit),)))
$(eval $(call synth_rules,$(TOP),$(SYNTH_UNITS)))

# one module alone, such as a stateful unit
UNIT_ALONE := $(filter-out $(SYNTH_UNITS) $(TOP),$(U))
$(foreach unit,$(UNIT_ALONE),$(eval $(call synth_rules,$(unit),)))

.PHONY: synth-unit
synth-unit:
	@test -n "$(U)" || { echo "synth-unit: name the module, U=name"; exit 1; }
	@$(MAKE) --no-print-directory $(BUILD)/synth/$(U)/equiv.done

# stages 1 to 11 take their entry slot through the dependency select, which
# stage 0 does not have, so the stage is built a second time as stage 1
STAGE_VARIANT := $(BUILD)/synth/pzl_stage_id1

$(STAGE_VARIANT)/out/pzl_stage.v: | synth-inputs
	@mkdir -p $(@D)
	$(call SYNTH_REF,pzl_stage,pzl_stage,,$(STAGE_VARIANT),STAGE_ID=1)
	$(call SYNTH_RUN,pzl_stage,pzl_stage,,$(STAGE_VARIANT),STAGE_ID=1) 2>&1 | tee $(STAGE_VARIANT)/synth.log

$(STAGE_VARIANT)/equiv.done: $(STAGE_VARIANT)/out/pzl_stage.v
	$(call EQUIV_JOB,pzl_stage,pzl_stage,,$(STAGE_VARIANT))
	$(call EQUIV_RUN,pzl_stage,pzl_stage,,$(STAGE_VARIANT))
	touch $@

# The stage-to-stage path crosses two netlists, so stage 0 driving stage 1 and stage 1
# driving another stage 1 are each linked into one design and timed as a whole.
BOUNDARY := $(BUILD)/synth/boundary
BOUNDARY_PAIRS ?= s0_s1 s1_s1
STAGE0_NETLIST := $(BUILD)/synth/pzl_stage/out/pzl_stage.v
STAGE1_NETLIST := $(STAGE_VARIANT)/out/pzl_stage.v

boundary-timing: $(foreach pair,$(BOUNDARY_PAIRS),$(BOUNDARY)/$(pair)/boundary_timing.txt)
	@for pair in $(BOUNDARY_PAIRS); do \
	  grep -m1 '^Endpoint' $(BOUNDARY)/$$pair/boundary_timing.txt | sed "s/^/$$pair: worst across the boundary: /" || \
	  { echo "boundary-timing: no timed path across the boundary in $$pair"; exit 1; }; done

# driver netlist, receiver netlist, pair folder
define boundary_rule
$(3)/boundary_timing.txt: $(1) $(2)
	@mkdir -p $$(@D)
	sed -E '0,/^module pzl_stage\b/s//module pzl_stage_driver/' $(1) > $(3)/driver.v
	sed -E '0,/^module pzl_stage\b/s//module pzl_stage_receiver/' $(2) > $(3)/receiver.v
	$$(call BOUNDARY_RUN,$(3)/driver.v,$(3)/receiver.v,$(3)) 2>&1 | tee $(3)/boundary.log
	@grep -q '^Endpoint' $$@ || { echo "boundary-timing: $$@ holds no timed path"; exit 1; }
endef

$(eval $(call boundary_rule,$(STAGE0_NETLIST),$(STAGE1_NETLIST),$(BOUNDARY)/s0_s1))
$(eval $(call boundary_rule,$(STAGE1_NETLIST),$(STAGE1_NETLIST),$(BOUNDARY)/s1_s1))

.PHONY: synth-inputs
synth-inputs:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, the ASAP7 libraries are not found"; exit 1; }
	@for f in $(SYNTH_LIBS) $(SDC) $$(grep -Ev '^(//|$$)' $(TOP_F)); do \
	  test -f $$f || { echo "synth: missing input $$f"; exit 1; }; done

# layout of one unit from its netlist

pnr:
	@test -f $(BUILD)/synth/$(PNR_TOP)/out/$(PNR_TOP).v || { echo "pnr: no netlist of $(PNR_TOP), run make synth first"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: the OpenROAD flow is not found (FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD)/pnr
	$(PNR_RUN)

# formal proofs and mutants

FORMAL_JOBS := $(wildcard formal/*.sby)
# jobs at once and the limit of each in seconds
FORMAL_PAR ?= 2
FORMAL_LIMIT ?= 300

formal:
	@test -n "$(FORMAL_JOBS)" || { echo "formal: no SymbiYosys jobs in formal/"; exit 1; }
	@rm -rf $(BUILD)/formal
	python3 formal/run.py --out $(BUILD)/formal --jobs $(FORMAL_PAR) --limit $(FORMAL_LIMIT) $(FORMAL_JOBS)

mutants:
	@test -f dv/mutants/run.py || { echo "mutants: no mutant runner (dv/mutants/run.py)"; exit 1; }
	python3 dv/mutants/run.py --build $(BUILD) --jobs $(NPROC)


clean:
	rm -rf $(BUILD) obj_dir
