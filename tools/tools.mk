# command lines of the team's simulator, synthesis, router and equivalence checker

SIM_TOOL := poppy
SYNTH_TOOL := gatesyn
PNR_TOOL := laypnr
EQUIV_TOOL := eqcheck
TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# simulation: file list, top, seed, extra arguments
# One thread a run: the simulator's own threads took twice the processor time of a
# top-level run for a small gain in wall time, so tests run side by side instead.
# --repeat keeps the run on one path, which took a third less memory for the same time.
SIM_THREADS ?= 1
# SIM_FIRST_ERROR=1 ends a run at its first error, which is all a mutant run needs
SIM_FIRST_ERROR ?= 0
# The simulator compiles the design again at higher levels on a thread of its own while a
# run goes on. A mutant run mostly ends soon after initialization, before the faster code
# pays off, so it builds its code on the simulation thread alone (--build-threads 0): a
# top-level mutant run killed at the same error took 126 s of processor time against
# 163 s, at half the peak memory. So does a test whose last run (dv/test_cost.txt) took at
# most SIM_SHORT_CLOCKS clocks and SIM_SHORT_CPU seconds, mostly initialization: top_short
# took 84 s against 113 s, top_l2l3_ci 112 s against 134 s and top_ternary_commit
# (16,347 clocks) 127 s against 161 s, where top_table_bounds (20,043 clocks) came out
# even and top_reset_traffic_ci took 959 s against 745 s.
# SIM_BUILD_THREADS sets the count for every run. The fifth argument of SIM_RUN is the
# test's name.
SIM_SHORT_CLOCKS ?= 17000
SIM_SHORT_CPU ?= 90
SIM_SHORT_TESTS := $(shell awk -v clocks=$(SIM_SHORT_CLOCKS) -v cpu=$(SIM_SHORT_CPU) \
  '$$4 > 0 && $$4 <= clocks && $$2 <= cpu { print $$1 }' $(dir $(lastword $(MAKEFILE_LIST)))../dv/test_cost.txt)
# The egress and system tests build on the simulation thread whatever their length.
# Measured in pairs side by side, top_egress_reset took 111 s and 142 s at 1.0 GB against
# 173 s at 1.5 GB with the second thread (and 220 s against 457 s at 3.9 GB on a machine
# at a load of 15 to 20), top_egress 187 s and 190 s at 1.1 and 1.3 GB against 233 s and
# 203 s at 1.3 and 1.9 GB, and top_system 235 s and 260 s at 2.0 and 2.1 GB against 334 s
# and 350 s at 3.1 and 3.6 GB. top_egress_reset_2state came out even (118 s and 133 s
# against 168 s and 133 s, with a higher peak), so it keeps the second thread.
SIM_ALONE_TESTS ?= top_egress top_egress_reset top_system
sim_build_threads = $(or $(SIM_BUILD_THREADS),$(if $(filter 1,$(SIM_FIRST_ERROR)),0,$(if $(filter \
  $(SIM_SHORT_TESTS) $(SIM_ALONE_TESTS),$(1)),0,$(SIM_THREADS))))
# The cover points are counted in the Verilator coverage run; in these runs they cost
# about 15 % of a top-level test's processor time, so they are dropped (--no-cover).
SIM_RUN = $(SIM_TOOL) sim --timescale 1ns/1ps --threads $(SIM_THREADS) --build-threads $(call sim_build_threads,$(5)) \
  --no-cover $(if $(filter 1,$(SIM_THREADS)),--repeat) $(if $(filter 1,$(SIM_FIRST_ERROR)),--stop-after-errors 1) \
  -f $(1) --top $(2) --seed $(3) $(4)

# rtl with netlists beside it in library gate, on one thread and without timing:
# rtl file list, netlist file list, top or config, seed, extra arguments
GATE_SIM_RUN = $(SIM_TOOL) sim --timescale 1ns/1ps --threads 1 --build-threads 1 -nospecify $(5) \
  -f $(1) -work gate -f $(2) --top $(3) --seed $(4)

# elaboration check of the synthesis build: top, file list
ELAB_RUN = $(SYNTH_TOOL) lint --top $(1) --rules chip --no-latches -D PZL_RAM_MACROS \
  $(foreach f,$(MACRO_MODELS),--ours $(f)) $(foreach m,$(MACRO_NAMES),--blackbox $(m)) -f $(2)

# synthesis at the slow corner, macro libraries last because the first library sets the time unit
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS = $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib) \
  $(foreach m,$(MACRO_NAMES),$(ASAP7_LIB_DIR)/$(m).lib)

# threads below the core count, leaving room for the simulations alongside
SYNTH_THREADS ?= 6

# unit name, top, black boxes, output folder, parameter settings (NAME=VALUE), file list
# (TOP_F where none is given); the script writes the netlist, the cell counts and the
# estimate behind the slack note
SYNTH_RUN = $(SYNTH_TOOL) $(TOOLS_DIR)synth.tcl $(2) $(4) $(SDC) $(SYNTH_THREADS) $(or $(6),$(TOP_F)) \
  "$(strip $(5))" "$(strip $(3))" $(SYNTH_LIBS)

SYNTH_REF = $(SYNTH_TOOL) ref --top $(2) $(foreach g,$(5),-G $(g)) $(foreach l,$(SYNTH_LIBS),--lib $(l)) -D PZL_RAM_MACROS --boxes-by-parameters \
  $(foreach b,$(3),--blackbox $(b)) --findings $(4)/ref_findings.txt -o $(4)/out/ref.v -f $(or $(6),$(TOP_F))

# equivalence of the netlist with the rtl, run in the unit's folder
comma := ,
empty :=
space := $(empty) $(empty)
EQUIV_LIBS = $(subst $(space),$(comma)$(space),$(strip $(foreach l,$(SYNTH_LIBS),'$(l)')))
EQUIV_JOB = sed -e "s|@TOP@|$(2)|g" -e "s|@LIBS@|$(EQUIV_LIBS)|" $(TOOLS_DIR)equiv_job.yaml.in > $(4)/equiv.yaml
EQUIV_RUN = cd $(4) && $(EQUIV_TOOL) --config equiv.yaml

# layout of one unit through the stock flow, the router standing in for
# OpenROAD: unit, netlist, flow folder
PNR_CORES ?= 4
PNR_RUN = $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PZL_ROOT=$(CURDIR) PNR_UNIT=$(1) \
  OPENROAD_EXE=$(shell command -v $(PNR_TOOL)) \
  SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(PNR_CORES)

# worst setup slack of each netlist from the FLOW-040 note of its log, NAME=LOG each
SYNTH_SLACK_CHECK = python3 $(TOOLS_DIR)check_slack.py synth

TOOL_VERSIONS = $(SIM_TOOL) --version; $(SYNTH_TOOL) --version; $(PNR_TOOL) -version; $(EQUIV_TOOL) --version

# two stage netlists joined at the stage bus, buffered and timed as one design by the router:
# driver, receiver, folder, the driver's stage index
ASAP7_LEF_DIR = $(FLOW_HOME)/platforms/asap7/lef
BOUNDARY_LEFS = $(ASAP7_LEF_DIR)/asap7_tech_1x_201209.lef $(ASAP7_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(MACRO_NAMES),$(ASAP7_LEF_DIR)/$(m).lef)
BOUNDARY_RUN = PZL_DRIVER=$(1) PZL_RECEIVER=$(2) PZL_OUT=$(3) PZL_DRIVER_INDEX=$(4) PZL_SDC=$(SDC) \
  PZL_LEFS="$(BOUNDARY_LEFS)" PZL_LIBS="$(SYNTH_LIBS)" $(PNR_TOOL) -no_init -exit syn/stage_boundary.tcl

# worst setup slack through each join and over the pair from the router's slack_only reports:
# the allowance in ps, then NAME=REPORT each
BOUNDARY_SLACK_CHECK = python3 $(TOOLS_DIR)check_slack.py boundary
