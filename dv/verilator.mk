# tests in Verilator: one binary per file list, top and parameter set, so every
# top-level test runs from the same build

VERILATOR ?= verilator
VL_DIR := $(BUILD)/vl
COV_DIR := $(BUILD)/cov
VL_TEST_TIMEOUT ?= 1800

# Builds and runs share the job slots of make and the memory of the job pool
# (dv/pool.py). A compiler of the top-level build took up to 1.1 GB, and the build as a
# whole peaked at 1.8 GB in one process.
VL_JOB_KB ?= 1200000
VL_COST := dv/vl_test_cost.txt

# Every C++ file costs the compiler about half a second before its first line (the
# precompiled header and the compiler's own start), so Verilator writes few large files.
VL_SPLIT ?= 50000
VL_FLAGS := --cc --exe --timing --assert --timescale 1ns/1ps --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --prefix Vsim -o sim \
  --output-split $(VL_SPLIT) --output-split-cfuncs 2000
VL_COV_FLAGS := --coverage-line --coverage-user $(COV_DIR)/coverage_off.vlt

# The evaluation code of the top level is optimized: the top-level runs are most of the
# processor time of a coverage run. At -O2 instead of -O1 the top-level build took 4 % more
# processor time and top_short and top_l2l3_ci ran in 10 % and 13 % less, with the same
# coverage data. A unit bench runs for seconds, so its evaluation code is not optimized,
# which halves its compiler time, except in the benches of VL_OPT_TESTS (at -O1), whose
# runs would then take longer than the compiler saves. The code that runs once at the
# start is never optimized.
VL_OPT ?= -O2
VL_OPT_UNIT_RUNS ?= -O1
VL_UNIT_OPT ?= -O0
VL_OPT_SLOW ?= -O0
VL_TEST_OPT ?= -O0
VL_TEST_MK := $(abspath dv/vl_test_opt.mk)
VL_OPT_TESTS ?= parser exact
vl_fast_opt = $(if $(filter $(1),$(VL_TOP_BUILDS)),$(VL_OPT),$(if $(filter $(1),$(foreach \
  t,$(VL_OPT_TESTS),$(call vl_build,$(t)))),$(VL_OPT_UNIT_RUNS),$(VL_UNIT_OPT)))
vl_make_flags = OPT_FAST=$(call vl_fast_opt,$(1)) OPT_SLOW=$(VL_OPT_SLOW) OPT_GLOBAL=-O2 \
  VL_OPT=$(call vl_fast_opt,$(1)) VL_TEST_OPT=$(VL_TEST_OPT) $(if $(VL_CCACHE),OBJCACHE=ccache)

# every build compiles the same Verilator runtime, which ccache then does only once
VL_CCACHE := $(shell command -v ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Each of these modules is verilated once per parameter set and linked in as a block of
# its own, so the twelve stages share one build of their units. The empty parameter file
# is given because Verilator 5.052 otherwise flattens every parameterized block into the
# top again, without a message. Only blocks that the top instantiates directly are built
# apart: a block's first evaluation carries no clock or reset, so a block nested in
# another one saw a clock edge from its random start state before reset and its
# assertions fired at time 0.
VL_HIER_BLOCKS ?= pzl_stage pzl_parser_engine pzl_parser_config pzl_deparser
VL_HIER_FLAGS = --hierarchical $(BUILD)/vl_hier.vlt --hierarchical-params-file $(BUILD)/vl_hier_params.sv

# The top-level tests call functions and tasks from long test sequences. Inlined, they gave
# single C++ functions of over 90,000 lines (75 MB of C++ in all) that took the compiler most
# of the build, so the top level keeps them as calls (17 MB). The blocks are design only and
# keep the default. The top level has its own main, which writes the coverage before the final
# blocks run, because the final block of each hierarchical block deletes that block's model and
# its counters with it.
# The benches other than the ingress bench take only the files that Verilator alone compiles,
# without a bench.
vl_top_flags = -fno-inline-funcs -f $(if $(filter dv.tb.top_tb-% dv.tb.top_sva_tb-%,$(1)),dv/tb/verilator.f,$(strip \
  dv/tb/verilator_peek.f)) dv/tb/verilator_main.cpp
VL_UNIT_FLAGS = --main

# simulator arguments: -G and +define go to the build, a random start state
# (-initreg random:N, --two-state=random:N) becomes Verilator's random reset
# with seed N, plusargs pass through
vl_empty :=
vl_space := $(vl_empty) $(vl_empty)
vl_build_args = $(filter -G% -D% +define+%,$(call test_extra,$(1)))
vl_state_seed = $(patsubst random:%,%,$(filter random:%,$(call test_extra,$(1))))$(patsubst \
  --two-state=random:%,%,$(filter --two-state=random:%,$(call test_extra,$(1))))
vl_unmapped = $(filter-out -G% -D% +% -initreg --two-state=random:% --two-state-module,$(filter \
  -%,$(call test_extra,$(1))))
vl_run_args = $(if $(call vl_state_seed,$(1)),+verilator+rand+reset+2 \
  +verilator+seed+$(call vl_state_seed,$(1)),+verilator+seed+$(call test_seed,$(1))) \
  $(filter-out +define+%,$(filter +%,$(call test_extra,$(1))))
vl_build = $(subst /,.,$(basename $(call test_files,$(1))))-$(call test_top,$(1))$(subst \
  =,-,$(subst $(vl_space),,$(call vl_build_args,$(1))))

$(foreach t,$(TESTS),$(eval VL_ARGS.$(call vl_build,$(t)) := -f $(call test_files,$(t)) \
  --top-module $(call test_top,$(t)) $(call vl_build_args,$(t))))
$(foreach d,$(VL_DIR) $(COV_DIR),$(foreach t,$(TESTS),$(eval \
  $(d)/test/$(t).rc: $(d)/bin/$(call vl_build,$(t))/sim)))

VL_BUILDS := $(sort $(foreach t,$(TESTS),$(call vl_build,$(t))))
VL_TOP_BUILDS := $(sort $(foreach t,$(filter top_%,$(TESTS)),$(call vl_build,$(t))))
$(foreach b,$(VL_BUILDS),$(eval VL_ARGS.$(b) += $$(if $$(filter $(b),$$(VL_TOP_BUILDS)),$$(VL_HIER_FLAGS) \
  $$(call vl_top_flags,$(b)),$$(VL_UNIT_FLAGS))))

$(COV_DIR)/%: VL_FLOW_FLAGS = $(VL_COV_FLAGS)
$(COV_DIR)/%: VL_COV_RUN = +verilator+coverage+file+$(@:.rc=.dat)

.PHONY: vl-test vl-build vl-force vl-test-cost

# A build that fails leaves no binary, so each of its runs fails with a note, and the
# other targets of the pool go on.
# Verilator only writes the C++ and the make files here (its own make is replaced by true),
# and this make then compiles them in its own job slots. A block is verilated without the
# testbench's packages and classes, which it never uses but would otherwise compile again.
VL_TB_ONLY := \,^dv/(model|tb)/,d; \,^dv/tests/.*\.(sv|c)$$,{\,/pzl_test_peek\.sv$$,!d}; \
  s/ "-fno-inline-funcs"//

define vl_build_recipe
@mkdir -p $(@D)
@rm -f $(@D)/build.time $(@D)/sim
@echo "build $*"
@{ MAKE=true $(TIMER) -a -o $(@D)/build.time -f 'verilated $* in %e s, %U s of CPU, %M kB peak' \
  $(VERILATOR) $(VL_FLAGS) $(VL_FLOW_FLAGS) --Mdir $(@D) $(VL_ARGS.$*) && \
  if [[ -f $(@D)/Vsim_hier.mk ]]; then \
  for args in $(@D)/V*__hierMkArgs.f; do [[ $$args == */Vsim__hierMkArgs.f ]] || \
  sed -i -E '$(VL_TB_ONLY)' $$args; done && \
  MAKEFILES=$(VL_TEST_MK) $(TIMER) -a -o $(@D)/build.time -f 'blocks verilated and compiled in %e s, %U s of CPU, %M kB peak' \
  $(MAKE) --no-print-directory -C $(@D) -f Vsim_hier.mk hier_build $(call vl_make_flags,$*); else \
  MAKEFILES=$(VL_TEST_MK) $(TIMER) -a -o $(@D)/build.time -f 'compiled in %e s, %U s of CPU, %M kB peak' \
  $(MAKE) --no-print-directory -C $(@D) -f Vsim.mk $(call vl_make_flags,$*); fi; } > $(@D)/build.log 2>&1 \
  || { grep -m 5 '%Error' $(@D)/build.log; echo "build $*: failed, see $(@D)/build.log"; rm -f $(@D)/sim; }
@cat $(@D)/build.time 2>/dev/null || true
endef

VL_BUILD_INPUTS := $(BUILD)/vl_hier.vlt $(BUILD)/vl_hier_params.sv

$(VL_DIR)/bin/%/sim: vl-force | $(VL_BUILD_INPUTS)
	$(vl_build_recipe)

$(COV_DIR)/bin/%/sim: vl-force | $(COV_DIR)/coverage_off.vlt $(VL_BUILD_INPUTS)
	$(vl_build_recipe)

# Each recipe line of a build takes its memory in the job pool. A top-level build holds
# two job slots' worth, since its compilers run side by side in the slots that make hands
# its own make.
VL_TOP_BUILD_KB ?= 2400000
vl_build_kb = $(if $(filter $(1),$(VL_TOP_BUILDS)),$(VL_TOP_BUILD_KB),$(VL_JOB_KB))
$(VL_DIR)/bin/%/sim: SHELL = python3 dv/pool.py shell vl-test build-$* $(call vl_build_kb,$*) bash
$(COV_DIR)/bin/%/sim: SHELL = python3 dv/pool.py shell coverage build-$* $(call vl_build_kb,$*) bash

# coverage is counted in the design only; the block wrappers that Verilator writes into
# the build folder are left out too
# The small inputs of every build are written when make reads this file. Made by rules,
# they would still be in flight when make first reached the builds, and make would then
# start every later job of the pool ahead of the builds.
VL_INPUT_GOALS := coverage vl-test vl-build
ifneq ($(filter $(VL_INPUT_GOALS),$(MAKECMDGOALS)),)
  $(shell mkdir -p $(COV_DIR) && printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' \
    'coverage_off -file "$(COV_DIR)/*"' > $(COV_DIR)/coverage_off.vlt)
  $(shell { echo '`verilator_config'; for m in $(VL_HIER_BLOCKS); do echo "hier_block -module \"$$m\""; \
    done; } > $(BUILD)/vl_hier.vlt)
  $(shell echo '// no type parameters' > $(BUILD)/vl_hier_params.sv)
endif

$(COV_DIR)/coverage_off.vlt:
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' 'coverage_off -file "$(COV_DIR)/*"' > $@

$(BUILD)/vl_hier.vlt:
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; for m in $(VL_HIER_BLOCKS); do echo "hier_block -module \"$$m\""; done; } > $@

$(BUILD)/vl_hier_params.sv:
	@mkdir -p $(@D)
	@echo '// no type parameters' > $@

define vl_run_recipe
@mkdir -p $(@D)
@rm -f $@ $(@:.rc=.log) $(@:.rc=.time) $(@:.rc=.dat)
@test -z "$(call vl_unmapped,$*)" || { echo "$*: no Verilator mapping of $(call vl_unmapped,$*)" \
  > $(@:.rc=.log); echo 2 > $@; exit 0; }
@test -x $(@D)/../bin/$(call vl_build,$*)/sim || { echo "$*: no binary, the build $(call vl_build,$*) failed" \
  > $(@:.rc=.log); echo 2 > $@; exit 0; }
@echo "$(2): run $*"
@rc=0; $(POOL_RUN) $(2) $* $(call vl_kb,$*) -- $(TIMER) -f '%e %U %S %M' -o $(@:.rc=.time) timeout $(VL_TEST_TIMEOUT) \
  $(@D)/../bin/$(call vl_build,$*)/sim $(call vl_run_args,$*) $(VL_COV_RUN) \
  > $(@:.rc=.log) 2>&1 || rc=$$?; echo $$rc > $@
endef

$(VL_DIR)/test/%.rc:
	$(call vl_run_recipe,,vl-test)

$(COV_DIR)/test/%.rc:
	$(call vl_run_recipe,,coverage)

# the tests of a result folder: make vl-test runs VL_TESTS, make coverage COV_TESTS
vl_list = $(if $(filter $(COV_DIR),$(1)),$(COV_TESTS),$(VL_TESTS))

# first error of each failed test
vl_report = for t in $(call vl_list,$(1)); do grep -qx 0 $(1)/test/$$t.rc 2>/dev/null && grep -q '^PASS' \
  $(1)/test/$$t.log || echo "$$t: $$(grep -m 1 -E '%Error|^FAIL' $(1)/test/$$t.log 2>/dev/null \
  || echo "no error line, exit status $$(cat $(1)/test/$$t.rc 2>/dev/null)")"; done

# tests that fail in either simulator
VL_KNOWN = $(BUILD)/vl_known_failing.txt
vl_known = cat dv/known_failing.txt dv/vl_known_failing.txt > $(VL_KNOWN)

# the list that CI runs, or where none is defined every unit bench and each top-level test
# at its first seed. The checker-bound copy of the CI list is left out: it runs the same
# lines of rtl/ as its plain test, its checkers sit in dv/, and make test runs it in the
# simulator. VL_TESTS=top_l2l3_ci_sva runs it here.
VL_TESTS ?= $(if $(CI_TESTS),$(filter-out %_sva,$(CI_TESTS)),$(filter-out top_%_s2 top_%_s3 top_%_s4 \
  top_%_sva,$(TESTS)))
# make coverage runs the list of dv/tests.mk, or the one above where none is defined
COV_TESTS ?= $(VL_TESTS)

vl_needed = $(sort $(foreach t,$(call vl_list,$(1)),$(call vl_build,$(t))))

# The checker-bound top level differs from the plain one only in the blocks that carry
# checkers, so it is built after it and takes every other block from ccache.
VL_PLAIN_TOP := $(firstword $(foreach t,$(filter top_%,$(TESTS)),$(if $(filter $(TOP_FILES),$(call \
  test_files,$(t))),$(call vl_build,$(t)))))
$(foreach d,$(VL_DIR) $(COV_DIR),$(if $(filter $(VL_PLAIN_TOP),$(call vl_needed,$(d))),$(foreach \
  b,$(filter-out $(VL_PLAIN_TOP),$(filter $(VL_TOP_BUILDS),$(call vl_needed,$(d)))),$(eval \
  $(d)/bin/$(b)/sim: | $(d)/bin/$(VL_PLAIN_TOP)/sim))))

# Every unit bench's build compiles the same Verilator runtime (24 s of processor time),
# which ccache gives the later builds only, so one unit build goes ahead of the others.
vl_first_unit = $(firstword $(filter-out $(VL_TOP_BUILDS),$(call vl_needed,$(1))))
$(foreach d,$(VL_DIR) $(COV_DIR),$(foreach b,$(filter-out $(call vl_first_unit,$(d)) $(VL_TOP_BUILDS),$(call \
  vl_needed,$(d))),$(eval $(d)/bin/$(b)/sim: | $(d)/bin/$(call vl_first_unit,$(d))/sim)))

# The builds and runs of a result folder, the costliest first. A run costs its processor
# time in dv/vl_test_cost.txt (or half as much again as in the simulator where it is not
# listed), and a build its estimate and the longest run behind it.
VL_TOP_BUILD_CPU ?= 600
VL_UNIT_BUILD_CPU ?= 40
$(foreach entry,$(shell awk '!/^\#/ && NF >= 3 { print $$1 "=" $$2 "=" $$3 }' $(VL_COST)),$(eval \
  VL_CPU.$(word 1,$(subst =, ,$(entry))) := $(word 2,$(subst =, ,$(entry))))$(eval \
  VL_KB.$(word 1,$(subst =, ,$(entry))) := $(word 3,$(subst =, ,$(entry)))))
vl_cpu = $(or $(VL_CPU.$(1)),$(TEST_CPU.$(1):%=%*1.5),1000)
vl_kb = $(or $(VL_KB.$(1):%=$$((% * 6 / 5 + 100000))),$(VL_JOB_KB))
vl_build_cost = $(if $(filter $(1),$(VL_TOP_BUILDS)),$(VL_TOP_BUILD_CPU),$(VL_UNIT_BUILD_CPU))+max($(subst \
  $(vl_space),$(comma),$(strip 0 $(foreach t,$(call vl_list,$(2)),$(if $(filter $(1),$(call \
  vl_build,$(t))),$(call vl_cpu,$(t)))))))
vl_jobs = $(call pool_sorted,$(foreach b,$(call vl_needed,$(1)),$(1)/bin/$(b)/sim=$(call vl_build_cost,$(b),$(1))) \
  $(foreach t,$(call vl_list,$(1)),$(1)/test/$(t).rc=$(call vl_cpu,$(t))))

VL_BUILD_SIMS = $(addprefix $(VL_DIR)/bin/,$(addsuffix /sim,$(call vl_needed,$(VL_DIR))))
vl-build: $$(VL_BUILD_SIMS)
vl-build:
	@for sim in $(VL_BUILD_SIMS); do test -x $$sim || { echo "vl-build: $$sim was not built"; exit 1; }; done

vl-test: $$(call vl_jobs,$$(VL_DIR))
vl-test:
	@$(call vl_report,$(VL_DIR))
	@since=$(POOL_NOW); $(vl_known); dv/test_summary.sh $(VL_DIR)/test $(VL_KNOWN) $(VL_TESTS); rc=$$?; \
	  $(POOL_DONE) vl-test $$rc --since $$since; exit $$rc

# dv/vl_test_cost.txt from the costs of the last coverage run
vl-test-cost:
	@{ echo "# test, processor seconds, peak kB and clocks of its last coverage run, written by make vl-test-cost"; \
	  cat $(wildcard $(VL_COST) $(COV_DIR)/test/cost.txt) | grep -v '^#' | \
	  awk '{ line[$$1] = $$0 } END { for (name in line) print line[name] }' | sort; } > $(BUILD)/vl_test_cost.txt
	mv $(BUILD)/vl_test_cost.txt $(VL_COST)

COV_REPORT = python3 dv/coverage_report.py --exclusions dv/coverage_exclusions.txt \
  --plan doc/test_plan.rst $(addprefix --skip ,$(MACRO_MODELS)) --holes $(COV_DIR)/holes.txt

# Only the runs that passed are merged, and each of them must have written its data.
coverage: $$(call vl_jobs,$$(COV_DIR))
coverage:
	@rm -f $(COV_DIR)/merged.dat $(COV_DIR)/report.txt
	@$(call vl_report,$(COV_DIR))
	@since=$(POOL_NOW); $(vl_known); dv/test_summary.sh $(COV_DIR)/test $(VL_KNOWN) $(COV_TESTS) > $(COV_DIR)/summary.txt; \
	  tests=$$?; cat $(COV_DIR)/summary.txt; \
	  passed=$$(awk '$$1 == "PASS" { printf "$(COV_DIR)/test/%s.dat ", $$2 }' $(COV_DIR)/summary.txt); \
	  rc=0; if [[ -z $$passed ]]; then echo "coverage: no test passed"; rc=1; fi; \
	  for data in $$passed; do test -s $$data || { echo "coverage: $$data was not written"; rc=1; }; done; \
	  if [[ $$rc -eq 0 ]]; then verilator_coverage --write $(COV_DIR)/merged.dat $$passed || rc=1; fi; \
	  if [[ $$rc -eq 0 ]]; then $(COV_REPORT) $(COV_DIR)/merged.dat | tee $(COV_DIR)/report.txt || rc=1; fi; \
	  [[ $$tests -eq 0 ]] || rc=1; $(POOL_DONE) coverage $$rc --since $$since; exit $$rc
