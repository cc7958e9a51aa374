# tests in Verilator: one binary per file list, top and parameter set, so every
# top-level test runs from the same build

VERILATOR ?= verilator
VL_DIR := $(BUILD)/vl
COV_DIR := $(BUILD)/cov
VL_TEST_TIMEOUT ?= 1800

# builds and runs at once. The top-level coverage build verilates in up to 6 GB and its
# C++ jobs take about 0.6 GB each, and six jobs kept a coverage run under 7.4 GB.
VL_JOBS ?= 6

# the tasks of dv/tests are kept out of line (no_inline_task), so each test compiles to a
# function of its own. Inlined into one initial block, they stalled the optimizer for over
# an hour and gave one 80 MB C++ function. Verilator reports the testbench state these
# functions reach as IMPURE, and compiles it correctly. A task that forces a signal stays
# inline with its callers, because Verilator refuses a force in an out-of-line task.
VL_FLAGS := --cc --exe --main --timing --assert --timescale 1ns/1ps --x-assign unique \
  --x-initial unique -Wno-fatal -Wno-lint -Wno-style -Wno-IMPURE --prefix Vsim -o sim
VL_COV_FLAGS := --coverage-line --coverage-toggle $(COV_DIR)/coverage_off.vlt

VL_OPT ?= -O1
VL_MAKE_FLAGS = OPT_FAST=$(VL_OPT) OPT_SLOW=$(VL_OPT) OPT_GLOBAL=-O2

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
VL_TOP_BUILD := $(call vl_build,$(firstword $(filter top_%,$(TESTS))))

$(COV_DIR)/%: VL_FLOW_FLAGS = $(VL_COV_FLAGS)
$(COV_DIR)/%: VL_COV_RUN = +verilator+coverage+file+$(@:.rc=.dat)

.PHONY: vl-test vl-build vl-force

# verilation is skipped when its inputs are unchanged, and the C++ make rebuilds what changed
define vl_build_recipe
@mkdir -p $(@D)
@echo "verilate $*"
@date +%s > $(@D)/build.start
@$(VERILATOR) $(VL_FLAGS) $(VL_FLOW_FLAGS) --Mdir $(@D) $(VL_ARGS.$*) > $(@D)/build.log 2>&1 \
  || { grep -m 5 '%Error' $(@D)/build.log; echo "verilate $*: failed, see $(@D)/build.log"; exit 1; }
@echo "verilated $* in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
+@$(MAKE) --no-print-directory -C $(@D) -f Vsim.mk $(VL_MAKE_FLAGS) >> $(@D)/build.log 2>&1 \
  || { echo "compile $*: failed, see $(@D)/build.log"; exit 1; }
@echo "built $* in $$(( $$(date +%s) - $$(cat $(@D)/build.start) )) s"
endef

$(VL_DIR)/bin/%/sim: vl-force
	$(vl_build_recipe)

$(COV_DIR)/bin/%/sim: vl-force | $(COV_DIR)/coverage_off.vlt
	$(vl_build_recipe)

# coverage is counted in the design only
$(COV_DIR)/coverage_off.vlt:
	@mkdir -p $(@D)
	@printf '%s\n' '`verilator_config' 'coverage_off -file "dv/*"' > $@

define vl_run_recipe
@mkdir -p $(@D)
@test -z "$(call vl_unmapped,$*)" || { echo "$*: no Verilator mapping of $(call vl_unmapped,$*)" \
  > $(@:.rc=.log); echo 2 > $@; exit 0; }
@echo "run $*"
@start=$$(date +%s); rc=0; timeout $(VL_TEST_TIMEOUT) $(@D)/../bin/$(call vl_build,$*)/sim \
  $(call vl_run_args,$*) $(VL_COV_RUN) \
  > $(@:.rc=.log) 2>&1 || rc=$$?; echo $$rc > $@; \
  echo "$* $$(( $$(date +%s) - start )) s" > $(@:.rc=.time)
endef

$(VL_DIR)/test/%.rc:
	$(vl_run_recipe)

$(COV_DIR)/test/%.rc:
	$(vl_run_recipe)

# first error of each failed test
vl_report = for t in $(TESTS); do grep -qx 0 $(1)/test/$$t.rc 2>/dev/null && grep -q '^PASS' \
  $(1)/test/$$t.log || echo "$$t: $$(grep -m 1 -E '%Error|^FAIL' $(1)/test/$$t.log 2>/dev/null \
  || echo "no error line, exit status $$(cat $(1)/test/$$t.rc 2>/dev/null)")"; done

vl-build:
	@$(MAKE) --no-print-directory -j$(VL_JOBS) $(VL_BUILDS:%=$(VL_DIR)/bin/%/sim)

vl-test:
	@rm -rf $(VL_DIR)/test
	@start=$$(date +%s); $(MAKE) --no-print-directory -j$(VL_JOBS) -k $(VL_DIR)/bin/$(VL_TOP_BUILD)/sim \
	  $(TESTS:%=$(VL_DIR)/test/%.rc); echo "builds and tests: $$(( $$(date +%s) - start )) s"
	@$(call vl_report,$(VL_DIR))
	@dv/test_summary.sh $(VL_DIR)/test dv/known_failing.txt $(TESTS)

coverage:
	@rm -rf $(COV_DIR)/test $(COV_DIR)/annotated
	@start=$$(date +%s); $(MAKE) --no-print-directory -j$(VL_JOBS) -k $(COV_DIR)/bin/$(VL_TOP_BUILD)/sim \
	  $(TESTS:%=$(COV_DIR)/test/%.rc); echo "builds and tests: $$(( $$(date +%s) - start )) s"
	@$(call vl_report,$(COV_DIR))
	@dv/test_summary.sh $(COV_DIR)/test dv/known_failing.txt $(TESTS) > $(COV_DIR)/summary.txt; \
	  rc=$$?; cat $(COV_DIR)/summary.txt; \
	  ls $(COV_DIR)/test/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data written"; exit 1; }; \
	  verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/test/*.dat \
	  && verilator_coverage --write-info $(COV_DIR)/coverage.info $(COV_DIR)/merged.dat \
	  && verilator_coverage --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  | tee $(COV_DIR)/coverage.txt || exit 1; exit $$rc
