SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := help

NPROC ?= $(shell nproc)
BUILD ?= build
# the ingress block and the egress block, each with a file list rtl/TOP.f
TOPS := pzl_top pzl_egress_top
TOP_F := rtl/pzl_top.f
top_f = rtl/$(1).f
list_files = $(shell grep -Ev '^(//|$$)' $(1))
SDC := syn/pzl.sdc
# wall-clock limit of one test in make test and make regress; a hang is caught by the
# cycle watchdog of each test
TEST_TIMEOUT ?= 1800
REGRESS_TIMEOUT ?= 7200
TIMER ?= /usr/bin/time
MACRO_MODELS := $(shell grep -v '^//' rtl/mem/macro_models.f)
MACRO_NAMES := $(basename $(notdir $(MACRO_MODELS)))
RTL_FILES := $(call list_files,$(TOP_F))

# units synthesized on their own, then the rest of the top around them
SYNTH_UNITS := pzl_stage pzl_parser_engine pzl_parser_config

include tools/tools.mk
include dv/tests.mk

# job slots of the test targets
# Make runs as many jobs as the cores this process may use, and dv/pool.py starts each
# job only when the memory it is expected to need fits beside that of the running jobs,
# within the memory free when make started. Targets given together share one pool, the
# costliest jobs first.
POOL_GOALS := lint elab test regress coverage vl-test vl-build formal mutants
CI_GOALS := lint elab test coverage formal mutants
POOL_GIVEN := $(filter $(CI_GOALS),$(MAKECMDGOALS))
POOL_RESERVE_KB ?= 1000000
export POOL_DIR := $(abspath $(BUILD))/pool
export POOL_MEM_KB := $(shell awk -v reserve=$(POOL_RESERVE_KB) '/^MemAvailable/ { print $$2 - reserve }' /proc/meminfo)
POOL_RUN = python3 dv/pool.py run
POOL_DONE = python3 dv/pool.py done
POOL_NOW = $$(date +%s.%N)
ifneq ($(filter $(POOL_GOALS),$(MAKECMDGOALS)),)
  ifeq ($(filter -j%,$(MAKEFLAGS)),)
    MAKEFLAGS += -j$(NPROC)
  endif
  MAKEFLAGS += -k
endif
# Every target given starts with the jobs of all of them in one order. Its summary then
# follows the last job of the pool, so its time is taken from the spans of its own jobs.
ifneq ($(word 2,$(POOL_GIVEN)),)
$(POOL_GIVEN): pool-order
endif
pool_sorted = $(shell echo '$(strip $(1))' | python3 dv/pool.py order)
# the spans and results of the targets given are those of this run
ifeq ($(MAKELEVEL),0)
  $(foreach goal,$(filter $(POOL_GOALS),$(MAKECMDGOALS)),$(shell rm -f $(POOL_DIR)/spans/$(goal) $(POOL_DIR)/$(goal).status))
endif

# processor seconds and peak kB of each test's last run
$(foreach entry,$(shell awk '!/^\#/ && NF >= 3 { print $$1 "=" $$2 "=" $$3 }' dv/test_cost.txt),$(eval \
  TEST_CPU.$(word 1,$(subst =, ,$(entry))) := $(word 2,$(subst =, ,$(entry))))$(eval \
  TEST_KB.$(word 1,$(subst =, ,$(entry))) := $(word 3,$(subst =, ,$(entry)))))
test_cpu = $(or $(TEST_CPU.$(1)),1000000)
test_kb = $(or $(TEST_KB.$(1)),$(TEST_MEM_KB))

TESTS := $(sort $(patsubst TEST.%,%,$(filter TEST.%,$(.VARIABLES))))
test_files = $(word 1,$(TEST.$(1)))
test_top = $(word 2,$(TEST.$(1)))
test_seed = $(word 3,$(TEST.$(1)))
test_extra = $(wordlist 4,$(words $(TEST.$(1))),$(TEST.$(1)))

# Verilator runs its optimizer in lint too. Its DFG passes report nothing and took half of
# each lint job's time, so they are turned off.
VERILATOR_LINT = verilator --lint-only -Wall -fno-dfg --top-module $(1) rtl/lint_waivers.vlt
SLANG_LINT = slang -q --error-limit 0 --top $(1)
MACRO_BUILD = +define+PZL_RAM_MACROS -f rtl/mem/macro_models.f

LINT_KINDS := verilator-sim verilator-macro slang-sim slang-macro
LINT_JOBS := $(foreach top,$(TOPS),$(LINT_KINDS:%=lint-%-$(top)))
ELAB_JOBS := $(TOPS:%=elab-%)

.PHONY: help lint $(LINT_JOBS) elab $(ELAB_JOBS) test regress test-cost run-one synth boundary-timing pnr gate gate-top mutants coverage formal clean

help:
	@echo "make lint       lint both builds (simulation and macro) of $(TOPS)"
	@echo "make elab       elaboration check of $(TOPS): no latches, loops, undriven or multiply driven nets"
	@echo "make test       the tests of CI_TESTS in dv/tests.mk in the simulator"
	@echo "make regress    every test of dv/tests.mk: every seed, full lengths, formal checkers bound"
	@echo "make run-one T=name   one test"
	@echo "make coverage   the coverage list (COV_TESTS in dv/tests.mk) in Verilator, with coverage"
	@echo "make vl-test    the CI list in Verilator without coverage"
	@echo "make synth      synthesis of $(SYNTH_UNITS) and the rest of each top, with equivalence checks"
	@echo "make synth-unit U=module   one module alone, with its equivalence check"
	@echo "make boundary-timing   two stage netlists timed across the stage bus (after synth)"
	@echo "make pnr        layout of every unit in syn/units, with equivalence checks and the report"
	@echo "make pnr-UNIT   layout of one unit"
	@echo "make gate       unit benches on the routed netlists of the units laid out"
	@echo "make gate-top   $(GATE_TOP_TEST) with one stage's netlist (GATE_STAGE, GATE_NETLIST, GATE_BUILT)"
	@echo "make gate-top GATE_TOP=pzl_egress_top   an egress test with the egress admission's netlist"
	@echo "make formal     SymbiYosys jobs in formal/"
	@echo "make mutants    mutation run over the mutant table in dv/mutants"
	@echo "make clean      remove $(BUILD)/"

# Memory of one lint job and one elaboration job. A job's exit status goes to its span,
# and the target fails when any of its jobs failed or did not run, so that a failed job
# stops no other target of the pool.
LINT_KB ?= 2500000
ELAB_KB ?= 1000000
POOL_JOB = $(POOL_RUN) --keep-going

lint: $(LINT_JOBS)
lint:
	@$(POOL_DONE) lint --expect $(words $(LINT_JOBS))

define lint_rules
lint-verilator-sim-$(1):
	$$(POOL_JOB) lint $$@ $$(LINT_KB) -- $$(call VERILATOR_LINT,$(1)) -f $$(call top_f,$(1))

lint-verilator-macro-$(1):
	$$(POOL_JOB) lint $$@ $$(LINT_KB) -- $$(call VERILATOR_LINT,$(1)) $$(MACRO_BUILD) -f $$(call top_f,$(1))

lint-slang-sim-$(1):
	$$(POOL_JOB) lint $$@ $$(LINT_KB) -- $$(call SLANG_LINT,$(1)) -f $$(call top_f,$(1))

lint-slang-macro-$(1):
	$$(POOL_JOB) lint $$@ $$(LINT_KB) -- $$(call SLANG_LINT,$(1)) $$(MACRO_BUILD) -f $$(call top_f,$(1))

elab-$(1):
	@mkdir -p $$(BUILD)/elab
	$$(POOL_JOB) elab $$@ $$(ELAB_KB) -- $$(call ELAB_RUN,$(1),$$(call top_f,$(1))) 2>&1 | tee $$(BUILD)/elab/$(1).log
endef

$(foreach top,$(TOPS),$(eval $(call lint_rules,$(top))))

elab: $(ELAB_JOBS)
elab:
	@$(POOL_DONE) elab --expect $(words $(ELAB_JOBS))

# tests

# Every test is one simulator thread. The tests start the costliest first, and each
# waits until its peak memory of dv/test_cost.txt fits (TEST_MEM_KB
# for a test not listed there).
TEST_MEM_KB ?= 2500000

REGRESS_TESTS := $(TESTS)
ifneq ($(filter-out $(TESTS),$(CI_TESTS)),)
  $(error CI_TESTS names tests that dv/tests.mk does not define: $(filter-out $(TESTS),$(CI_TESTS)))
endif

# the result files of a list of tests, the costliest first
test_jobs = $(call pool_sorted,$(foreach t,$(1),$(2)/$(t).rc=$(call test_cpu,$(t))))
TEST_JOBS_CI = $(call test_jobs,$(CI_TESTS),$(BUILD)/test)

# the job lists are worked out only for the targets that make builds
.SECONDEXPANSION:

test: $$(TEST_JOBS_CI)
test:
	@since=$(POOL_NOW); dv/test_summary.sh $(BUILD)/test dv/known_failing.txt $(CI_TESTS); rc=$$?; \
	  $(POOL_DONE) test $$rc --since $$since; exit $$rc

regress: $$(call test_jobs,$$(REGRESS_TESTS),$$(BUILD)/regress)
regress:
	@since=$(POOL_NOW); dv/test_summary.sh $(BUILD)/regress dv/known_failing.txt $(REGRESS_TESTS); rc=$$?; \
	  $(POOL_DONE) regress $$rc --since $$since; exit $$rc

# dv/test_cost.txt from the costs of the last runs, make regress then make test
test-cost:
	@{ echo "# test, processor seconds, peak kB and clocks of its last run, written by make test-cost"; \
	  cat $(wildcard dv/test_cost.txt $(BUILD)/regress/cost.txt $(BUILD)/test/cost.txt) | grep -v '^#' | \
	  awk '{ line[$$1] = $$0 } END { for (name in line) print line[name] }' | sort; } > $(BUILD)/test_cost.txt
	mv $(BUILD)/test_cost.txt dv/test_cost.txt

run-one:
	@$(MAKE) --no-print-directory $(BUILD)/test/$(T).rc
	@dv/test_summary.sh $(BUILD)/test dv/known_failing.txt $(T)

# A test stops on its own cycle watchdog. The wall-clock limit is a backstop only, and
# a test stopped by it fails. Processor time and peak memory go to NAME.time.
$(BUILD)/regress/%.rc: TEST_TIMEOUT = $(REGRESS_TIMEOUT)

define test_rule
$(1)/%.rc: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@ $(1)/$$*.log $(1)/$$*.time
	@echo "$(2): run $$*"
	@rc=0; $$(POOL_RUN) $(2) $$* $$(call test_kb,$$*) -- $$(TIMER) -f '%e %U %S %M' -o $(1)/$$*.time timeout $$(TEST_TIMEOUT) \
	  $$(call SIM_RUN,$$(call test_files,$$*),$$(call test_top,$$*),$$(call test_seed,$$*),$$(call test_extra,$$*),$$*) \
	  > $(1)/$$*.log 2>&1 || rc=$$$$?; echo $$$$rc > $$@
endef

$(eval $(call test_rule,$(BUILD)/test,test))
$(eval $(call test_rule,$(BUILD)/regress,regress))

.PHONY: FORCE
FORCE:

# the same tests in Verilator, and line and branch coverage

include dv/verilator.mk

# synthesis and equivalence, per unit and for the rest of the top

# One unit at a time, whatever -j says, because synthesis of a top or the stage
# takes 8 to 11 GB and their equivalence checks 10 to 17 GB. The stage runs last.
SYNTH_ORDER := pzl_parser_engine pzl_parser_config $(TOPS) pzl_stage pzl_stage_first

# every netlist is built and proved before the slack check, so a miss in one does not stop the rest
synth: $(foreach unit,$(SYNTH_ORDER),.WAIT $(BUILD)/synth/$(unit)/equiv.done)
	$(SYNTH_SLACK_CHECK) $(foreach unit,$(SYNTH_ORDER),$(unit)=$(BUILD)/synth/$(unit)/synth.log)

# unit, black boxes, file list
define synth_rules
$(BUILD)/synth/$(1)/out/$(1).v: $$(call list_files,$(3)) $(SDC) | synth-inputs
	@mkdir -p $$(@D)
	$$(call SYNTH_REF,$(1),$(1),$(2),$(BUILD)/synth/$(1),,$(3))
	$$(call SYNTH_RUN,$(1),$(1),$(2),$(BUILD)/synth/$(1),,$(3)) 2>&1 | tee $(BUILD)/synth/$(1)/synth.log

$(BUILD)/synth/$(1)/equiv.done: $(BUILD)/synth/$(1)/out/$(1).v
	$$(call EQUIV_JOB,$(1),$(1),$(2),$(BUILD)/synth/$(1))
	$$(call EQUIV_RUN,$(1),$(1),$(2),$(BUILD)/synth/$(1))
	touch $$@
endef

# the rest of each top, around the units as black boxes
$(foreach unit,$(SYNTH_UNITS),$(eval $(call synth_rules,$(unit),,$(TOP_F))))
$(foreach top,$(TOPS),$(eval $(call synth_rules,$(top),$(SYNTH_UNITS),$(call top_f,$(top)))))

# one module alone, such as a stateful unit
UNIT_ALONE := $(filter-out $(SYNTH_UNITS) $(TOPS),$(U))
$(foreach unit,$(UNIT_ALONE),$(eval $(call synth_rules,$(unit),,$(TOP_F))))

.PHONY: synth-unit
synth-unit:
	@test -n "$(U)" || { echo "synth-unit: name the module, U=name"; exit 1; }
	@$(MAKE) --no-print-directory $(BUILD)/synth/$(U)/equiv.done
	$(SYNTH_SLACK_CHECK) $(U)=$(BUILD)/synth/$(U)/synth.log

# Every stage takes its index on a tied input, so one netlist serves stages 1 to 11.
# Stage 0 has no dependency select at its entry and is built a second time with
# FIRST_STAGE set.
STAGE_VARIANT := $(BUILD)/synth/pzl_stage_first

$(STAGE_VARIANT)/out/pzl_stage.v: $(RTL_FILES) $(SDC) | synth-inputs
	@mkdir -p $(@D)
	$(call SYNTH_REF,pzl_stage,pzl_stage,,$(STAGE_VARIANT),FIRST_STAGE=1)
	$(call SYNTH_RUN,pzl_stage,pzl_stage,,$(STAGE_VARIANT),FIRST_STAGE=1) 2>&1 | tee $(STAGE_VARIANT)/synth.log

$(STAGE_VARIANT)/equiv.done: $(STAGE_VARIANT)/out/pzl_stage.v
	$(call EQUIV_JOB,pzl_stage,pzl_stage,,$(STAGE_VARIANT))
	$(call EQUIV_RUN,pzl_stage,pzl_stage,,$(STAGE_VARIANT))
	touch $@

# The stage-to-stage path crosses two netlists, so stage 0 driving stage 1 and stage 1
# driving stage 2 are each linked into one design and timed as a whole.
BOUNDARY := $(BUILD)/synth/boundary
BOUNDARY_PAIRS ?= s0_s1 s1_s1
STAGE0_NETLIST := $(STAGE_VARIANT)/out/pzl_stage.v
STAGE1_NETLIST := $(BUILD)/synth/pzl_stage/out/pzl_stage.v

# A path through the join must keep the wire allowance of the constraints as setup slack,
# because the joined netlists have no wire between the stages, and every path of the pair 0.
WIRE_ALLOWANCE := $(shell sed -n 's/^set wire_allowance \([0-9][0-9.]*\)$$/\1/p' $(SDC))

boundary-timing: $(foreach pair,$(BOUNDARY_PAIRS),$(BOUNDARY)/$(pair)/boundary_timing.txt)
	@test -n "$(WIRE_ALLOWANCE)" || { echo "boundary-timing: no wire allowance in $(SDC)"; exit 1; }
	$(BOUNDARY_SLACK_CHECK) $(WIRE_ALLOWANCE) $(foreach pair,$(BOUNDARY_PAIRS),$(pair)=$(BOUNDARY)/$(pair)/boundary_timing.txt)

# driver netlist, receiver netlist, pair folder, driver's stage index
define boundary_rule
$(3)/boundary_timing.txt: $(1) $(2) syn/stage_boundary.tcl
	@mkdir -p $$(@D)
	sed -E '0,/^module pzl_stage\b/s//module pzl_stage_driver/' $(1) > $(3)/driver.v
	sed -E '0,/^module pzl_stage\b/s//module pzl_stage_receiver/' $(2) > $(3)/receiver.v
	$$(call BOUNDARY_RUN,$(3)/driver.v,$(3)/receiver.v,$(3),$(4)) 2>&1 | tee $(3)/boundary.log
	@grep -q '^Endpoint' $$@ || { echo "boundary-timing: $$@ holds no timed path"; exit 1; }
endef

$(eval $(call boundary_rule,$(STAGE0_NETLIST),$(STAGE1_NETLIST),$(BOUNDARY)/s0_s1,0))
$(eval $(call boundary_rule,$(STAGE1_NETLIST),$(STAGE1_NETLIST),$(BOUNDARY)/s1_s1,1))

.PHONY: synth-inputs
synth-inputs:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set, the ASAP7 libraries are not found"; exit 1; }
	@for f in $(SYNTH_LIBS) $(SDC) $(foreach top,$(TOPS),$(call list_files,$(call top_f,$(top)))); do \
	  test -f $$f || { echo "synth: missing input $$f"; exit 1; }; done

# layout, unit by unit, each from its own netlist at the sizes of syn/units

PNR_UNITS := $(basename $(notdir $(wildcard syn/units/*.mk)))
pnr_params = $(shell sed -n 's/^PZL_PARAMS *= *//p' syn/units/$(1).mk)
# the RTL module of a unit, which is the unit's own name unless its file gives another
pnr_module = $(or $(shell sed -n 's/^PZL_MODULE *= *//p' syn/units/$(1).mk),$(1))
PNR_FLOW_OUT = flow/results/asap7/$(1)/base/6_final.v

pnr: $(foreach unit,$(PNR_UNITS),.WAIT $(BUILD)/pnr/$(unit)/equiv.done)
	python3 syn/pnr_report.py $(BUILD)/pnr $(PNR_UNITS)

define pnr_rules
.PHONY: pnr-$(1)
pnr-$(1): $(BUILD)/pnr/$(1)/equiv.done
	python3 syn/pnr_report.py $(BUILD)/pnr $(1)

$(BUILD)/pnr/$(1)/synth/out/$(1).v: $(RTL_FILES) $(SDC) syn/units/$(1).mk | synth-inputs
	@mkdir -p $$(@D)
	$$(call SYNTH_RUN,$(1),$(2),,$(BUILD)/pnr/$(1)/synth,$(call pnr_params,$(1))) 2>&1 | tee $(BUILD)/pnr/$(1)/synth/synth.log
	$$(call rename_module,$(2),$(1),$(BUILD)/pnr/$(1)/synth/out)

$(BUILD)/pnr/$(1)/$(call PNR_FLOW_OUT,$(1)): $(BUILD)/pnr/$(1)/synth/out/$(1).v syn/config.mk syn/units/$(1).mk syn/pnr_final.tcl syn/pnr_hold.tcl \
  syn/pnr_macros.tcl syn/pnr_route.tcl syn/pnr_grt.tcl
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: the OpenROAD flow is not found (FLOW_HOME)"; exit 1; }
	rm -rf $(BUILD)/pnr/$(1)/flow
	@mkdir -p $(BUILD)/pnr/$(1)/flow
	$$(call PNR_RUN,$(1),$$<,$(BUILD)/pnr/$(1)/flow) 2>&1 | tee $(BUILD)/pnr/$(1)/flow/flow.log

# the routed netlist against the rtl, in a folder of its own
$(BUILD)/pnr/$(1)/equiv.done: $(BUILD)/pnr/$(1)/$(call PNR_FLOW_OUT,$(1))
	rm -rf $(BUILD)/pnr/$(1)/equiv $$@
	@mkdir -p $(BUILD)/pnr/$(1)/equiv/out
	$$(call SYNTH_REF,$(1),$(2),,$(BUILD)/pnr/$(1)/equiv,$(call pnr_params,$(1)))
	cp $$< $(BUILD)/pnr/$(1)/equiv/out/$(1).v
	$$(call rename_module,$(1),$(2),$(BUILD)/pnr/$(1)/equiv/out)
	cp -r $(BUILD)/pnr/$(1)/synth/out/stages $(BUILD)/pnr/$(1)/equiv/out/stages
	$$(call EQUIV_JOB,$(1),$(2),,$(BUILD)/pnr/$(1)/equiv)
	$$(call EQUIV_RUN,$(1),$(2),,$(BUILD)/pnr/$(1)/equiv)
	touch $$@
endef

# A unit built from another module under a name of its own, so that its layout can sit
# beside that module's in one library, takes the name in its netlist after synthesis.
# A copy of the routed netlist gets the module's name back for the proof, whose reference
# names the module. Old name, new name, folder of OLD.v and NEW.v.
rename_module = $(if $(filter-out $(1),$(2)),test "$$(grep -c '^module ' $(3)/$(1).v)" -eq 1 && \
  sed -E 's/^module $(1)\b/module $(2)/' $(3)/$(1).v > $(3)/$(2).v && grep -qE '^module $(2)\b' $(3)/$(2).v,true)

$(foreach unit,$(PNR_UNITS),$(eval $(call pnr_rules,$(unit),$(call pnr_module,$(unit)))))

# gate level: each routed unit under its own unit bench, from unknown register values,
# with the kit's cell models and no timing, and the control unit's reset bench

# unit and the test of dv/tests.mk whose bench, seed and arguments it takes
GATE_TESTS := pzl_csr:csr pzl_ingress:ingress pzl_gateway:gateway pzl_meter:meter \
  pzl_salu:salu pzl_exact:exact pzl_counter:counter pzl_parser_config:parser pzl_deparser:deparser \
  pzl_vliw:vliw pzl_digest:digest pzl_parser_engine:parser pzl_ternary:ternary \
  pzl_ingress_egress:ingress_egress pzl_select:select
GATE_UNITS := $(foreach t,$(GATE_TESTS),$(firstword $(subst :, ,$(t))))
gate_test = $(lastword $(subst :, ,$(filter $(1):%,$(GATE_TESTS))))
# a unit laid out at reduced sizes or another direction runs its bench at the same settings
gate_sizes = $(addprefix -G,$(call pnr_params,$(1)))
# The parser's first engine is built without the extraction step, but its contexts carry no
# extraction (the parser bench checks this), so the engine netlist stands in for it too.
GATE_FREE.pzl_parser_engine := -PAPPLY_EXTRACT=1
# The control unit's bench starts the packet counters near their largest value through the
# RTL hierarchy, which the netlist does not have, so its netlist run leaves that check out.
GATE_BENCH.pzl_csr := -GCOUNTER_PRESET=0
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_NAMES := $(GATE_UNITS:%=gate_%) gate_pzl_csr_reset

gate: $(GATE_NAMES:%=$(BUILD)/gate/%.rc)
	@dv/test_summary.sh $(BUILD)/gate dv/known_failing.txt $(GATE_NAMES)

# unit, its RTL module, whose name the proof's copy of the routed netlist carries
define gate_rules
$(BUILD)/gate/gate_$(1).rc: $(BUILD)/pnr/$(1)/equiv.done dv/gate/gate_wrap.py
	@test -n "$$(TEST.$(call gate_test,$(1)))" || { echo "gate: no test $(call gate_test,$(1)) in dv/tests.mk"; exit 1; }
	@mkdir -p $(BUILD)/gate/$(1)
	python3 dv/gate/gate_wrap.py $(BUILD)/pnr/$(1)/equiv/out/$(2).v $(2) $(BUILD)/gate/$(1) \
	  $$(call test_files,$(call gate_test,$(1))) $(call gate_sizes,$(1)) $$(GATE_FREE.$(1)) $$(GATE_CELLS) $$(MACRO_MODELS)
	@rc=0; timeout $$(TEST_TIMEOUT) $$(call SIM_RUN,$(BUILD)/gate/$(1)/bench.f,$$(call test_top,$(call gate_test,$(1))),$$(call \
	  test_seed,$(call gate_test,$(1))),-nospecify $(call gate_sizes,$(1)) $$(GATE_BENCH.$(1)) $$(call test_extra,$(call gate_test,$(1)))) \
	  > $(BUILD)/gate/gate_$(1).log 2>&1 || rc=$$$$?; echo $$$$rc > $$@
endef

$(foreach unit,$(GATE_UNITS),$(eval $(call gate_rules,$(unit),$(call pnr_module,$(unit)))))

$(BUILD)/gate/gate_pzl_csr_reset.rc: $(BUILD)/gate/gate_pzl_csr.rc dv/gate/pzl_csr_reset_tb.sv
	{ grep -v '_tb.sv$$' $(BUILD)/gate/pzl_csr/bench.f; echo dv/gate/pzl_csr_reset_tb.sv; } \
	  > $(BUILD)/gate/pzl_csr/reset.f
	@rc=0; timeout $(TEST_TIMEOUT) $(call SIM_RUN,$(BUILD)/gate/pzl_csr/reset.f,pzl_csr_reset_tb,1,-nospecify) \
	  > $(BUILD)/gate/gate_pzl_csr_reset.log 2>&1 || rc=$$?; echo $$rc > $@

# gate level of a block: one netlist in place of its rtl in a top-level test, from
# unknown register values, with the kit's cell models and the macro models. In the
# ingress block a stage stands in, or a unit of the stage (GATE_MODULE, and GATE_INSTANCE
# below g_stage[i]); in the egress block (GATE_TOP=pzl_egress_top) the egress admission's
# routed netlist stands in for the admission unit.

GATE_TOP ?= pzl_top
ifeq ($(GATE_TOP),pzl_egress_top)
GATE_TOP_TEST ?= top_egress
GATE_MODULE ?= pzl_ingress
GATE_PATH ?= u_core.u_ingress
ifeq ($(origin GATE_NETLIST),undefined)
GATE_NETLIST := $(BUILD)/pnr/pzl_ingress_egress/equiv/out/pzl_ingress.v
GATE_NETLIST_MADE_BY := $(BUILD)/pnr/pzl_ingress_egress/equiv.done
endif
GATE_BUILT ?= $(call pnr_params,pzl_ingress_egress)
else
GATE_TOP_TEST ?= top_l2l3_ci
# stage 5 holds the ECMP selector of the L2/L3 program
GATE_STAGE ?= 5
GATE_MODULE ?= pzl_stage
GATE_INSTANCE ?= u_stage
GATE_PATH ?= u_core.g_stage[$(GATE_STAGE)].$(GATE_INSTANCE)
GATE_NETLIST ?= $(BUILD)/synth/$(GATE_MODULE)/out/$(GATE_MODULE).v
# parameter settings (NAME=VALUE) the netlist was synthesized with, where not the defaults
GATE_BUILT ?=
endif
GATE_NETLIST_MADE_BY ?= $(GATE_NETLIST)
GATE_TOP_FILES = $(call list_files,$(call top_f,$(GATE_TOP)))
GATE_MODULE_RTL = $(shell grep -lE '^module $(GATE_MODULE)\b' $(GATE_TOP_FILES))
GATE_TOP_DIR := $(BUILD)/gate_top/$(GATE_TOP_TEST)
GATE_TOP_LOG := $(GATE_TOP_DIR)/$(GATE_TOP_TEST).log
# the stateful row checks reach into every stage by name but the one that is a netlist
GATE_TOP_ARGS = '+define+PZL_GATE_PATH=$(GATE_PATH)' $(if $(GATE_STAGE),+define+PZL_GATE_STAGE=$(GATE_STAGE)) \
  $(filter +%,$(call test_extra,$(GATE_TOP_TEST)))

gate-top: $(GATE_NETLIST_MADE_BY)
	@test -n "$(TEST.$(GATE_TOP_TEST))" || { echo "gate-top: no test $(GATE_TOP_TEST) in dv/tests.mk"; exit 1; }
	@test -n "$(GATE_MODULE_RTL)" || { echo "gate-top: module $(GATE_MODULE) not found in $(call top_f,$(GATE_TOP))"; exit 1; }
	@mkdir -p $(GATE_TOP_DIR)
	python3 dv/gate/pzl_top_gate_netlist.py --module $(GATE_MODULE) --rtl $(GATE_MODULE_RTL) \
	  --netlist $(GATE_NETLIST) --out $(GATE_TOP_DIR)/$(GATE_MODULE).v $(GATE_BUILT:%=--built %)
	printf '%s\n' $(GATE_CELLS) $(MACRO_MODELS) $(GATE_TOP_DIR)/$(GATE_MODULE).v > $(GATE_TOP_DIR)/netlist.f
	python3 dv/gate/gate_top_list.py $(call test_files,$(GATE_TOP_TEST)) $(GATE_TOP_DIR)/rtl.f \
	  dv/gate/$(GATE_TOP)_gate_check.sv dv/gate/pzl_top_gate_cfg.sv
	@echo "gate-top: $(GATE_TOP_TEST) with tb.dut.$(GATE_PATH) from $(GATE_NETLIST)"
	@start=$$SECONDS; rc=0; \
	  $(call GATE_SIM_RUN,$(GATE_TOP_DIR)/rtl.f,$(GATE_TOP_DIR)/netlist.f,pzl_top_gate_cfg,$(call test_seed,$(GATE_TOP_TEST)),$(GATE_TOP_ARGS)) \
	    > $(GATE_TOP_LOG) 2>&1 || rc=$$?; \
	  echo "gate-top: exit status $$rc after $$((SECONDS - start)) s, log $(GATE_TOP_LOG)"; \
	  grep -E '^(PASS|FAIL)\b|^gate: ' $(GATE_TOP_LOG); \
	  test $$rc -eq 0 && grep -q '^PASS' $(GATE_TOP_LOG) && \
	  grep -Eq '^gate: control outputs checked in [1-9][0-9]* clocks after reset, unknown in 0$$' $(GATE_TOP_LOG)

# formal proofs and mutants

# Each job carries its own time limit. The jobs at once follow the cores this
# process may use and the memory free when the run starts.
FORMAL_JOBS := $(wildcard formal/*.sby)
FORMAL_JOB_MEM_MB ?= 1000

formal: formal-jobs
formal:
	@rc=$$(cat $(BUILD)/formal.rc); $(POOL_DONE) formal $$rc; exit $$rc

# The formal and mutant runners take make's free slots for their own jobs, which would
# otherwise keep make's jobs, such as the top-level Verilator build, waiting until the
# runners end. Each runner keeps to a share of the cores.
FORMAL_CORES ?= $(shell echo $$(( $(NPROC) >= 4 ? $(NPROC) / 4 : 1 )))
MUTANT_CORES ?= $(shell echo $$(( $(NPROC) >= 2 ? $(NPROC) / 2 : 1 )))

formal-jobs:
	@rm -rf $(BUILD)/formal $(BUILD)/formal.rc
	@rc=0; test -n "$(FORMAL_JOBS)" || { echo "formal: no SymbiYosys jobs in formal/"; rc=1; }; \
	  [[ $$rc -ne 0 ]] || POOL_SHARE_CORES=$(FORMAL_CORES) $(POOL_RUN) formal jobs 0 --share -- python3 formal/run.py --out $(BUILD)/formal \
	  --job-mem-mb $(FORMAL_JOB_MEM_MB) --known dv/known_failing.txt $(FORMAL_JOBS) || rc=$$?; \
	  echo $$rc > $(BUILD)/formal.rc

# rows side by side as the cores and the free memory allow, each at one simulator thread;
# MUTANTS names some rows only
mutants: mutant-rows
mutants:
	@rc=$$(cat $(BUILD)/mutants.rc); $(POOL_DONE) mutants $$rc; exit $$rc

mutant-rows:
	@rm -f $(BUILD)/mutants.rc
	@rc=0; test -f dv/mutants/run.py || { echo "mutants: no mutant runner (dv/mutants/run.py)"; rc=1; }; \
	  [[ $$rc -ne 0 ]] || POOL_SHARE_CORES=$(MUTANT_CORES) $(POOL_RUN) mutants rows 0 --share -- python3 dv/mutants/run.py --build $(BUILD) $(MUTANTS) || rc=$$?; \
	  echo $$rc > $(BUILD)/mutants.rc

# The jobs of every target given, the costliest first by processor seconds. The lint jobs
# and the runners of the formal jobs and the mutant rows are put at the seconds of their
# longest part.
POOL_JOBS.lint = $(LINT_JOBS:%=%=100)
POOL_JOBS.elab = $(ELAB_JOBS:%=%=10)
POOL_JOBS.test = $(foreach t,$(CI_TESTS),$(BUILD)/test/$(t).rc=$(call test_cpu,$(t)))
POOL_JOBS.coverage = $(foreach b,$(call vl_needed,$(COV_DIR)),$(COV_DIR)/bin/$(b)/sim=$(call vl_build_cost,$(b),$(COV_DIR))) \
  $(foreach t,$(COV_TESTS),$(COV_DIR)/test/$(t).rc=$(call vl_cpu,$(t)))
POOL_JOBS.formal = formal-jobs=$(FORMAL_PRIORITY)
POOL_JOBS.mutants = mutant-rows=$(MUTANT_PRIORITY)
FORMAL_PRIORITY ?= 200
MUTANT_PRIORITY ?= 300

.PHONY: pool-order formal-jobs mutant-rows
pool-order: $$(call pool_sorted,$$(foreach goal,$$(POOL_GIVEN),$$(POOL_JOBS.$$(goal))))
	@:


clean:
	rm -rf $(BUILD) obj_dir
