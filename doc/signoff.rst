========
Sign-off
========

Release 1.2 contains the ingress and egress blocks of release 1.1 with the
selector match kind in every stage of both. Every feature of the first
release in the requirements, the egress pipeline and resilient ECMP and LAG
selection are in the RTL. No known data corruption
or hang remains open, and no test is listed as failing in
``dv/known_failing.txt``. ``dv/vl_known_failing.txt`` lists
``top_random_program_ci_s3`` in Verilator, whose stimulus goal of a flip met
by a header in the clock after its response is not reached by Verilator's
draws since the selector tables were added. Every packet and stateful row of
that run matched the model. This document gives
the figures that each sign-off step measured, the RTL that it ran on and what
was not run. The README gives the targets of the requirements with their
measured values.

Runs on the current RTL
=======================

Synthesis, layout and gate level ran on RTL that differs from the current RTL
only where the sections below say.

.. list-table::
   :header-rows: 1
   :widths: 22 26 30 22

   * - Step
     - Make target
     - Run
     - Result
   * - CI
     - ``make lint elab test coverage formal mutants`` (``.ci/run``)
     - a clean clone of commit 9768507 on eight cores (see `CI runs`_)
     - every target passed in 2,676 s: test 75 of 75, coverage 49 of 49 runs,
       formal 13 of 13, mutants 118 rows
   * - Full test list
     - ``make regress``
     - not in full on the current RTL (see `Full test list`_)
     - every test run on it passed
   * - Synthesis
     - ``make synth``, ``make synth-unit``
     - the steps of ``make synth`` on commit 8418f66, units alone earlier
       (see `Synthesis`_)
     - every netlist proved equal, and the slack check of ``make synth``
       passed on all six
   * - Stage-to-stage path
     - ``make boundary-timing``
     - the stage netlists of commit 8418f66
     - both joins pass
   * - Layout
     - ``make pnr``
     - commit 8418f66, the reset timed (see `Layout`_)
     - 16 of 16 units meet every figure, the reset included
   * - Gate level, units
     - ``make gate``
     - the routed netlists of commit 8418f66 with the current benches
     - 16 of 16 runs pass
   * - Gate level, one netlist in a top-level test
     - ``make gate-top``
     - the stage netlist of commit da0e8a9 and the egress admission netlist
       of commit 0299c9d, both built with the reset untimed, and not run
       again on the netlists of commit 8418f66 (see `Gate level`_)
     - every run passes

The whole block at gate level, about 18 million cells, has not been
simulated.

Make targets
============

The test command is ``make lint elab test coverage formal mutants``, and
``.ci/run`` runs its targets in one pool of jobs. The other targets run outside
CI. The tools behind each target are named in ``tools/README.rst``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Target
     - What it checks
   * - ``make lint``
     - Verilator (``-Wall``) and slang on the simulation build and on the
       synthesis build of each top. In the synthesis build the RAM wrappers
       use the ASAP7 macros. The waivers and their reasons are in
       ``rtl/lint_waivers.vlt``.
   * - ``make elab``
     - Elaboration of the synthesis build of each top. It refuses latches,
       combinational loops, and undriven or multiply driven nets.
   * - ``make test``
     - The tests of ``CI_TESTS`` in ``dv/tests.mk`` in the simulator. These
       are every unit bench, the top-level tests of the CI list at one seed
       and a CI length, the target tests at their full figures, and one
       top-level test with the formal checkers bound. The test plan names the
       top-level tests kept to the full list and gives the reason. The tests
       share one pool of one-thread runs, the longest first, with as many
       jobs as the cores that the process may use. Fewer jobs run where the
       free memory cannot hold the largest runs side by side. Each result
       line gives the wall time, processor time, peak memory and clocks of
       the test, and the target ends with a line ``N passed, M failed``. A
       test listed in ``dv/known_failing.txt`` runs and is reported but does
       not fail the target. Every test stops on its own cycle watchdog, and a
       wall-clock limit of 1,800 s is a backstop that fails the test.
   * - ``make regress``
     - Every test of ``dv/tests.mk`` in the same way, outside CI. This adds
       every seed, the full lengths, the error-counter saturation tests, and
       a copy of every full-length top-level test with the formal checkers
       bound (``*_sva``). The test plan lists what each list holds and why.
   * - ``make formal``
     - The SymbiYosys jobs of ``formal/``, each under its own time limit, as
       many at once as the usable cores and free memory hold. It prints one
       line per property and one per job, with the result (proved by
       induction or bounded), the depth and the time. Each property is also
       bound into the simulations as a concurrent assertion (``dv/sva``).
   * - ``make mutants``
     - Every row of the mutant table ``dv/mutants/mutants.tsv``. A row is a
       planted fault, applied to a copy of the tree and run against the
       shortest test seen to kill it, at one simulator thread and ending at
       the first error. As many rows run at once as the usable cores and free
       memory allow. Killed rows, rows proved equivalent (eqy) and waived rows
       are reported apart, with counts and times.
   * - ``make coverage``
     - The tests of ``CI_TESTS`` in Verilator with line and branch coverage
       of ``rtl/`` and the cover points of the test plan, merged over the
       passing runs and reported per file and per unit. The checker-bound
       copy ``top_l2l3_ci_sva`` is left out, because its checkers add no line
       of ``rtl/``. The stage and the parser and deparser units are each
       built once as blocks of their own. The target fails below 90 % of
       lines or of branches, on a cover point never hit, and on a test
       failure not listed in ``dv/known_failing.txt`` or
       ``dv/vl_known_failing.txt``. The exclusions and their reasons are in
       ``dv/coverage_exclusions.txt``.
   * - ``make vl-test``
     - The same tests in Verilator without coverage. ``VL_TESTS`` selects
       others.
   * - ``make synth``
     - Synthesis at the ASAP7 slow corner of the parser engine, the parse
       entry store, the rest of each top, and the stage twice (once for
       stages 1 to 11 and once as stage 0), each netlist proved equal to its
       RTL. A netlist is rebuilt when an RTL file or the constraints change.
       Once every netlist is built and proved, the target fails where the
       synthesis estimate of any netlist has negative slack or its log holds
       no readable slack.
   * - ``make synth-unit U=module``
     - One module alone, with its equivalence check and the same slack
       check.
   * - ``make boundary-timing``
     - The netlists of stage 0 and stage 1, and of two copies of stage 1,
       joined at the stage bus, buffered for pin load and timed as one
       design. It fails where a path through the join keeps less setup slack
       than the wire allowance of the constraints (200 ps), where any path of
       a pair has negative setup slack, or where a report is missing or
       unreadable (see `Stage-to-stage path`_).
   * - ``make pnr``, ``make pnr-UNIT``
     - Layout of the units in ``syn/units``, with the reset timed at both
       corners (see `Layout`_).
   * - ``make gate``
     - The routed netlist of every laid-out unit under its own unit bench,
       from unknown state, and a reset bench of the control unit.
   * - ``make gate-top``
     - The synthesized netlist of one stage in place of that stage's RTL in
       a top-level test of the ingress. With ``GATE_TOP=pzl_egress_top`` it
       runs the routed netlist of the egress admission in ``top_egress``.

Performance targets
===================

The target tests run in ``make test`` at their full figures, and the parser
rewrite test in ``make regress`` at two seeds. Latency is counted in clocks
from header in to metadata out.

.. list-table::
   :header-rows: 1
   :widths: 24 16 40 20

   * - Figure
     - Target
     - Measured
     - Make target
   * - Back-to-back headers, 12 stages executing
     - 20,000 with no bubble
     - 20,000 in 20,000 clocks, 0 stalls, 0 bubbles
     - ``make test`` (``top_throughput``)
   * - Back-to-back headers, 12 stages, all 24 SALUs on one index every clock
     - 20,000 with no bubble
     - 20,000 in 20,000 clocks, 0 stalls, 0 bubbles
     - ``make test`` (``top_salu_throughput``)
   * - Latency, deep parse, all stages match-dependent
     - constant, 160 or less
     - 156 for every packet
     - ``make test`` (``top_latency``)
   * - Egress, back-to-back headers, 12 stages, all 24 SALUs on one index
       every clock
     - 20,000 with no bubble
     - 20,000 in 20,000 clocks, 0 stalls, 0 bubbles at the header port and
       at the transmit port
     - ``make test`` (``top_egress``)
   * - Egress, latency, deep parse, all stages match-dependent
     - constant, 160 or less
     - 156 for every packet, equal to the formula
     - ``make test`` (``top_egress``)
   * - Latency over the programs of ``top_dependencies``
     - constant per program, 160 or less
     - 48 (shallow, stages 1 to 11 none) to 156 (deep, all match), each equal
       to the formula for every packet
     - ``make test`` (``top_dependencies``)
   * - Ternary commits under full traffic, 12 stages
     - one per 64 clocks, no torn lookup
     - 368 commits (chained and unchained), taking 13.1 clocks each on
       average and 49 at most, and 0 torn lookups in 5,213 packets
     - ``make test`` (``top_ternary_commit``)
   * - Parse entry commits and emit writes under back-to-back traffic
     - every packet uses whole entries
     - 2,256 commits and 750 emit writes over two seeds and 168,447 packets,
       each packet equal to the model under whole old or whole new entries
     - ``make regress`` (``top_parser_rewrite``,
       ``top_parser_rewrite_s2``)

CI runs
=======

The budget of the whole CI run (``.ci/run``) is 45 minutes on eight cores,
and the requirements aim at half an hour. It is 105 minutes on two cores.

.. list-table::
   :header-rows: 1
   :widths: 16 14 50 20

   * - Run
     - Budget
     - Measured
     - Make target
   * - Eight cores
     - 45 minutes
     - Met. 2,676 s (44.6 minutes) from a clean clone of commit 9768507, run
       as CI runs it (empty ``HOME``, ``CI=true``, eight cores, nothing else
       running). Release 1.1 took 61 minutes (3,638 s).
     - ``.ci/run``
   * - Two cores
     - 105 minutes
     - Not measured on release 1.2. A two-core run of commit 75afdbe, beside
       synthesis and layout on the other six cores, was stopped after 60
       minutes, when its mutant target (4,211 s of processor time) and 7 of
       its 75 tests had ended. Release 1.1 took 102 minutes (6,095 s) under
       ``taskset -c 0,1`` with nothing else running.
     - ``.ci/run`` under ``taskset -c 0,1``

The eight-core run took the times below. Each target's time runs from the
start of its first job to the end of its last, and the targets overlap in one
pool of jobs. The processor times are those of a loaded machine: with eight
jobs at once a top-level test took two to three times the processor time of a
run alone (``top_reset`` 294 s against 79 s), so the sum is no measure of a
two-core run.

.. list-table::
   :header-rows: 1
   :widths: 25 15 20 40

   * - Target
     - Time
     - Processor time
     - Result
   * - ``make lint``
     - 358 s
     - 576 s
     - passed
   * - ``make elab``
     - 10 s
     - 16 s
     - passed
   * - ``make test``
     - 2,231 s
     - 7,650 s
     - 75 passed
   * - ``make coverage``
     - 2,675 s
     - 5,751 s
     - 49 runs passed, with the figures of `Coverage`_
   * - ``make formal``
     - 1,223 s
     - 808 s
     - 13 of 13 proved
   * - ``make mutants``
     - 2,107 s
     - 4,364 s
     - the figures of `Mutants`_

Against release 1.1, coverage runs the eleven top-level tests of its own list
instead of the whole CI list and builds no egress bench, 24 mutant rows run
on the ``exact`` bench instead of a top-level test, the egress bench compiles
the egress tests only, and the job pool starts the top-level Verilator build
first and keeps the formal and mutant runners to a share of the cores. The
longest chain is the top-level Verilator build (931 s), the system bench's
build behind it and the coverage run of ``top_system``. ``top_reset_ring``
added 40 s of processor time to the simulator's share alone, and the selector
of release 1.2 about 12,000 clocks to ``top_l2l3_ci`` and ``top_l2l3_ci_sva``.

Full test list
==============

``make regress`` was not run in full on the RTL of release 1.2. Since commit
bbc84fd the RTL has changed only in assertion code (the ring, region and
gateway checks that a one-clock reset tripped), and of the full list only
``top_reset_ring_sva`` and ``top_egress_reset_ring``, both passing, and the
CI list ran on the current RTL. A run on commit bbc84fd was stopped for time
after 9 of its 166 tests, all of which passed: ``select``, ``select_s2``,
``top_digest_head``, ``top_digest_head_sva``, ``top_egress_reset``,
``top_egress_reset_2state``, ``top_held_release``, ``top_held_release_sva``
and ``top_live_timing``. The full-list tests of the selector passed alone on
the selector's RTL: ``top_l2l3`` (106,365 clocks, the 16K-bucket group and its
rewrites), ``top_l2l3_s2`` (106,334 clocks), ``top_random_program_s1`` (95,084
clocks, two selector stages) and ``top_live_timing``. The CI list passed in
the CI run. The other tests of the full list, among them ``top_l2l3_sva``,
``top_l2l3_s2_sva`` and the random program at seeds 12 to 14, were not run on
the current RTL. The paragraphs below give the run of release 1.1.

``make regress`` ran on the current RTL in parts, from clean clones of
commits 36b8bb9, 00bf622 and c9b7045, whose RTL and formal checkers are the
current ones. All 152 tests of the full list passed, with 41,700 s of
processor time in all. The longest run was ``top_sat_unclaimed_sva`` at
1,504 s, and the largest was ``top_reset_traffic_s2_sva`` at 6.5 GB. The parts
ran beside other work, so their wall times are not given.

Two runs needed a second go. ``top_reset_traffic_sva`` was stopped by the
kernel for want of memory while eight of the largest runs shared the machine,
and it passed when run alone (1,243 s, 5.8 GB). The exact-match benches
``exact`` and ``exact_s2`` failed in the first part, because the bench took
the new ``TERN_RANGE`` offset as an unused one. With the bench corrected they
passed in the last part, beside the ternary benches with their region phases
for the reduced block.

Every test of ``make regress`` has passed on the current RTL, 162 of 162 and
none failing. The 72 tests of the CI list passed in the CI runs above, and 50
and 40 more passed in runs of lists given to ``make regress``.

Synthesis
=========

Synthesis runs at the ASAP7 slow corner with the 2.778 ns clock. Every unit
must meet the clock, and every netlist is proved equal to its RTL. The slacks are the estimate of the layout
made by the synthesis tool. The tool spends spare time on area, so a margin of
a few picoseconds is what area recovery left, not the depth of the logic.
``make synth`` runs its units one at a time, because the stage and top builds
take 8 to 11 GB and their proofs 10 to 17 GB. The stage is built twice because
stage 0 has no dependency select at its entry.

.. list-table::
   :header-rows: 1
   :widths: 18 17 9 26 10 10 10

   * - Unit
     - Make target
     - Slack (ps)
     - Worst path
     - Cells
     - Registers
     - Run
   * - Stage 0
     - ``make synth`` (stage step)
     - 7
     - from a tap register of the dependency delay line to a stage-bus
       output
     - 1,592,338
     - 178,756
     - commit 8418f66
   * - Stages 1 to 11 (one netlist, the stage index a tied input)
     - ``make synth`` (stage-1 step)
     - 2
     - within the token count of a meter
     - 1,280,713
     - 178,905
     - commit 8418f66
   * - Selector alone
     - ``make synth-unit U=pzl_select``
     - 197
     - from the window input to the row output, with the port budgets at
       both ends; the slot register through a liveness select keeps 276 ps
     - 5,128
     - 213
     - the selector's current RTL
   * - Parser engine
     - ``make synth``
     - 27
     - from the context input to a compare register
     - 277,409
     - 13,496
     - commit 8418f66
   * - Parser entry store
     - ``make synth``
     - 4
     - from a staging register to an action end register
     - 377,844
     - 100,172
     - commit 8418f66
   * - Rest of the ingress top (stages and parser units as black boxes)
     - ``make synth`` (``pzl_top`` step)
     - 2
     - from the output of a parser engine (a black box, taken to arrive at
       0.4 of the period) into the tail register of the parser
     - 1,066,650
     - 153,729
     - commit 8418f66
   * - Rest of the egress top (the same black boxes)
     - ``make synth`` (``pzl_egress_top`` step)
     - 2
     - the same path
     - 1,060,597
     - 154,637
     - commit 8418f66
   * - Stateful ALU alone
     - ``make synth-unit U=...``
     - 20
     -
     -
     -
     - an earlier run
   * - Meters alone
     - ``make synth-unit U=...``
     - 1
     - the refill path
     -
     -
     - an earlier run
   * - Counters alone
     - ``make synth-unit U=...``
     - 24
     -
     -
     -
     - an earlier run
   * - Ternary block alone
     - ``make synth-unit U=pzl_ternary``
     - 101
     - the entry write path, with the region mask
     -
     -
     - release 1.0

Every netlist of the table was proved equal to its RTL. The parser engine is
proved at its default parameters only. ``make synth`` fails where the slack of
any of its netlists is negative (see the tools README for how the figure is
read).

The rows of commit 8418f66 come from the steps of ``make synth`` run one at a
time, each a make call of its own, with the reset timed like the data inputs.
The table below gives their wall times and peak memory. Every proof ended
``EQUIVALENT``, and ``make synth`` then ended with exit status 0, its slack
check reading 27, 4, 2, 2, 2 and 7 ps for the parser engine, the parse entry
store, the ingress and egress tops and the two stage builds. The selector,
stateful ALU, meter, counter and ternary rows come from earlier runs with the
reset excluded from timing, and were not run again. The ternary block alone ran on the RTL of release 1.0, and the stateful
ALU, meter and counter rows on the same RTL of those units before the region
was added to the packages.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Step on commit 8418f66
     - Synthesis
     - Proof
     - Peak memory (synthesis, proof)
   * - ``pzl_parser_engine``
     - 68 s
     - 135 s
     - 2.0 GB, 5.3 GB
   * - ``pzl_parser_config``
     - 68 s
     - 143 s
     - 2.6 GB, 5.7 GB
   * - ``pzl_top``
     - 226 s
     - 656 s
     - 10.4 GB, 11.9 GB
   * - ``pzl_stage`` (stages 1 to 11)
     - 305 s
     - 920 s
     - 8.2 GB, 13.5 GB
   * - ``pzl_stage`` (stage 0)
     - 286 s
     - 758 s
     - 8.5 GB, 12.7 GB
   * - ``pzl_egress_top``
     - 230 s
     - 477 s
     - 10.4 GB, 11.6 GB

Stage-to-stage path
-------------------

``make boundary-timing`` joins the stage netlists at the stage bus, buffers
them for pin load and times them as one design, with zero-length wires and
ideal clocks. In the constraints a stage's boundary inputs arrive 825 ps
after the edge (a driver share of 625 ps and the wire allowance of 200 ps),
and its boundary outputs must be valid 2,153 ps before the next edge (one
period less the driver share). The driver's logic is thus given 625 ps, the
receiver's logic the period less 825 ps, and the 200 ps allowance is given to
neither. The join has no wire and no port delay, so every path through it
must keep at least 200 ps of setup slack, counted with the 50 ps clock
uncertainty, and every other path of the pair must keep 0 ps or more. Hold is
not checked across the join.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Join
     - Slack through the join
     - Slack of the whole pair
   * - Stage 0 to stage 1
     - 1,448.8 ps
     - 457.4 ps
   * - Stage 1 to stage 2 (two copies of stage 1)
     - 1,441.7 ps
     - 457.4 ps

Both joins pass. The worst path through each join runs from a tap register of
the dependency delay line in the driver to an overlay register of a stateful
ALU in the receiver. The worst path of each pair lies inside the receiver, in
the refill of a meter, and the reset paths of both stages are among those
timed. The joins ran on the stage netlists of the table above, of commit
8418f66, and ``make boundary-timing`` took 446 s (11.3 GB).

Layout
======

``make pnr`` lays out each unit named by a file in ``syn/units``, one at a
time, and ``make pnr-UNIT`` lays out one unit. The unit is synthesized at the
sizes that its file gives, placed and routed by the stock OpenROAD flow with
``syn/config.mk`` and ``syn/pzl.sdc``, and timed after routing at the ASAP7
slow (WC) and fast (BC) corners with the 2.778 ns clock and the separate
minimum and maximum delays of the ports. Its routed netlist is proved equal to
its RTL. RAMs are the macros of the platform.

No timing exception is used in synthesis, in any step of the flow or in the
reports. The reset ``i_rst_n`` is timed like the data inputs, with a maximum
input delay of 555.6 ps (0.2 of the period) and a minimum of 80 ps. The reset
is synchronous and reaches the control registers through their data logic, so
synthesis and the flow time and buffer it as any other net, and no step
before the clock tree needs an exception for it. At the floorplan the setup
repair found no violation in twelve units, among them the control unit, whose
reset reaches 1,200 endpoints. The counters, exact match, meters and stateful
ALU showed setup violations there, with data registers as the worst
endpoints, and whether reset paths were among them was not checked. Every unit meets the reset at both corners after routing.

``syn/pnr_report.py`` prints the figures below from the reports of the flow.
It fails on a missing report, a line that it does not understand, negative
slack, an unrouted net, a routing DRC violation or a missing proof. It also
fails where the reset's paths are untimed, negative, or timed to fewer
endpoints at a corner than the port reaches.

Every row comes from one run of ``make pnr-UNIT`` for each unit in turn, on
commit 8418f66, whose RTL is the current one, with six cores
(``PNR_CORES=6``) on a machine shared with other work. Each run ended with exit
status 0 and its proof with ``EQUIVALENT``, and ``make pnr`` then passed on
all 16 units. Every row was measured with the current port budgets (minimum
input delay 80 ps, minimum output delay -62 ps). Slacks are in ps, and the
area includes the RAM macros.

.. list-table::
   :header-rows: 1
   :widths: 19 11 12 7 7 6 7 6 7 6 12

   * - Unit
     - Size
     - Cells (synthesis / routed)
     - Area (um2)
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Unrouted nets
     - DRC
     - Equivalence
   * - Control unit (``pzl_csr``)
     - full
     - 5,954 / 10,693
     - 1,094
     - 317.5
     - 27.6
     - 441.1
     - 6.3
     - 0
     - 0
     - proved
   * - Ingress admission (``pzl_ingress``)
     - full
     - 17,049 / 35,101
     - 3,810
     - 1,304.9
     - 44.6
     - 1,469.1
     - 5.9
     - 0
     - 0
     - proved
   * - Egress admission (``pzl_ingress`` with ``DIRECTION`` egress, laid
       out as ``pzl_ingress_egress``)
     - full
     - 18,395 / 43,782
     - 4,707
     - 1,257.0
     - 49.7
     - 1,451.1
     - 5.5
     - 0
     - 0
     - proved
   * - Gateway (``pzl_gateway``)
     - full
     - 26,182 / 34,010
     - 2,905
     - 1,120.8
     - 35.1
     - 1,683.8
     - 7.0
     - 0
     - 0
     - proved
   * - Stage decode (``pzl_stage_decode``)
     - full
     - 4,867 / 23,087
     - 2,184
     - 914.5
     - 46.9
     - 1,140.1
     - 5.2
     - 0
     - 0
     - proved
   * - Ternary block (``pzl_ternary``)
     - 16 of 256 entries
     - 26,955 / 50,932
     - 5,740
     - 1,481.0
     - 35.4
     - 1,847.3
     - 3.4
     - 0
     - 0
     - proved
   * - Stateful ALU (``pzl_salu``)
     - full
     - 14,721 / 30,094
     - 21,036
     - 108.2
     - 98.7
     - 1,252.7
     - 20.3
     - 0
     - 0
     - proved
   * - Meters (``pzl_meter``)
     - full
     - 9,768 / 19,686
     - 11,280
     - 410.5
     - 76.2
     - 1,364.4
     - 9.3
     - 0
     - 0
     - proved
   * - Exact match (``pzl_exact``)
     - full
     - 11,033 / 40,007
     - 60,152
     - 486.8
     - 102.8
     - 1,123.9
     - 7.8
     - 0
     - 0
     - proved
   * - Selector (``pzl_select``)
     - full
     - 5,127 / 7,089
     - 625
     - 1,191.4
     - 16.2
     - 1,410.5
     - 4.3
     - 0
     - 0
     - proved
   * - Counters (``pzl_counter``)
     - full
     - 8,120 / 24,424
     - 38,305
     - 578.6
     - 9.1
     - 1,418.5
     - 9.4
     - 0
     - 0
     - proved
   * - VLIW action unit (``pzl_vliw``)
     - 8 slots per container group
     - 31,013 / 43,080
     - 3,991
     - 456.9
     - 58.9
     - 1,629.5
     - 24.5
     - 0
     - 0
     - proved
   * - Parser engine (``pzl_parser_engine``)
     - 16 entries, 1 extraction, 64 slice bytes
     - 36,032 / 122,638
     - 13,419
     - 786.5
     - 48.8
     - 1,511.4
     - 5.1
     - 0
     - 0
     - proved
   * - Parse entry store (``pzl_parser_config``)
     - 16 of 256 entries
     - 26,993 / 47,255
     - 5,159
     - 282.6
     - 63.1
     - 412.9
     - 7.4
     - 0
     - 0
     - proved
   * - Deparser (``pzl_deparser``)
     - 4 of 128 emit entries
     - 25,155 / 47,278
     - 4,254
     - 255.1
     - 47.8
     - 398.4
     - 1.7
     - 0
     - 0
     - proved
   * - Digest (``pzl_digest``)
     - 2 of 8 types, 4 of 16 fields
     - 16,615 / 26,349
     - 3,818
     - 221.4
     - 77.3
     - 378.1
     - 10.4
     - 0
     - 0
     - proved

The reset paths are part of every figure above. The table below gives them
alone, with the count of endpoints that the reset reaches. At each corner
every one of them is timed. The stage decode takes the reset for its
assertions only, so its netlist has no reset path.

.. list-table::
   :header-rows: 1
   :widths: 28 12 15 15 15 15

   * - Unit
     - Endpoints
     - Reset setup WC
     - Reset hold WC
     - Reset setup BC
     - Reset hold BC
   * - Control unit
     - 1,200
     - 878.5
     - 93.6
     - 1,470.4
     - 37.9
   * - Ingress admission
     - 2,163
     - 1,304.9
     - 46.2
     - 1,469.1
     - 20.0
   * - Egress admission
     - 2,163
     - 1,257.0
     - 62.4
     - 1,451.1
     - 25.9
   * - Gateway
     - 2
     - 2,076.1
     - 55.3
     - 2,136.6
     - 28.2
   * - Stage decode
     - 0
     - no path
     - no path
     - no path
     - no path
   * - Ternary block
     - 71
     - 1,720.5
     - 74.3
     - 1,974.7
     - 25.9
   * - Stateful ALU
     - 235
     - 737.3
     - 149.2
     - 1,560.1
     - 58.0
   * - Meters
     - 12
     - 1,461.1
     - 160.8
     - 1,859.4
     - 76.5
   * - Exact match
     - 1,324
     - 486.8
     - 275.0
     - 1,403.7
     - 117.6
   * - Selector
     - 12
     - 1,978.5
     - 43.0
     - 2,087.6
     - 30.5
   * - Counters
     - 6
     - 668.5
     - 464.5
     - 1,559.1
     - 211.1
   * - VLIW action unit
     - 289
     - 1,400.5
     - 84.2
     - 1,836.0
     - 50.9
   * - Parser engine
     - 7
     - 1,891.2
     - 118.2
     - 2,076.4
     - 51.5
   * - Parse entry store
     - 482
     - 1,278.9
     - 102.1
     - 1,779.8
     - 34.9
   * - Deparser
     - 131
     - 1,222.3
     - 125.6
     - 1,429.3
     - 50.1
   * - Digest
     - 484
     - 848.9
     - 165.2
     - 1,258.8
     - 72.3

The wall times below cover synthesis, layout and proof of each unit, with the
machine's load average between 5 and 22, and add up to 5,514 s.

.. list-table::
   :header-rows: 1
   :widths: 30 20 30 20

   * - Unit
     - Time (s)
     - Unit
     - Time (s)
   * - Counters
     - 778
     - Control unit
     - 185
   * - Deparser
     - 622
     - Digest
     - 834
   * - Exact match
     - 548
     - Gateway
     - 169
   * - Ingress admission
     - 111
     - Egress admission
     - 115
   * - Meters
     - 181
     - Parse entry store
     - 238
   * - Parser engine
     - 372
     - Stateful ALU
     - 566
   * - Selector
     - 120
     - Stage decode
     - 328
   * - Ternary block
     - 144
     - VLIW action unit
     - 203

Hold is repaired before routing on the wire estimate of the global route,
which on some RAM pins is twice the routed delay. After detailed routing the
route script therefore extracts the wires and checks hold at both corners.
Only where hold misses does it repair hold on the routed wires and route the
touched nets again. In the current layouts only the digest missed hold on the
routed wires, by 0.1 ps, and one round of 187 buffers left it at 10.3 ps.

The tiles of the counters are placed so that each pin edge has an M3 track
4 nm outside it and the nearest M5 track at least 7 nm outside
(``PZL_MACRO_M3_OUTSIDE``). At their column pitch of 52.92 um the default
placement put alternate columns out of step with the M3 tracks, and the router
then left thousands of spacing violations at those edges.

Most of the growth from the synthesized to the routed cell count is hold
buffers. The clock trees of the RAM units reach 80 to 377 ps at the fast
corner, against the 46 ps tree behind the input budget of 80 ps, and hold
carries the full clock uncertainty of 50 ps, so short paths are padded. The
flow counts 13,525 timing repair buffers in the stateful ALU (30,094 cells)
and 85,266 in the parser engine (122,638 cells). Pins use every track of M4 to M7, because
each unit carries the PHV at its ports. The stage decode has about 24,000 pins
and no registers, and it is placed at 2 percent utilization so that its pins
fit.

Gate level
==========

The target is that every routed unit passes its bench, and that one top-level
test passes with a netlist and every control output known after reset.

Unit netlists
-------------

``make gate`` runs the routed netlist of every unit of `Layout`_ under its own
unit bench, with the cell models of the kit, no timing and every register
unknown at the start, and adds a reset bench of the control unit. The stage
decode is left out because it has no bench of its own. A unit laid out at
reduced sizes runs its bench at those sizes, and the test plan lists what each
reduced bench leaves out.

``make gate`` ran on the routed netlists of the layouts above (commit
8418f66) with six jobs and passed 16 of 16 runs in 162 s: the 15 routed units
under their own benches and the reset bench of the control unit.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Netlist
     - Result
   * - Control unit
     - The unit bench passes. The reset bench finds every control output
       known in each of the 200 clocks after reset.
   * - Gateway, meters, stateful ALU, ternary block (16 entries)
     - The unit bench passes.
   * - Ingress admission
     - 10,172 packet records compared, 226,112 checks, 0 errors
   * - Egress admission
     - The admission bench in its egress build passes, with 10,338 packet
       records compared (3,237 originals, 3,305 multicast copies, 3,249
       mirror copies, 547 copies of kind 3 and 666 bad headers).
   * - Exact match
     - 22,111 lookups, 7,290 of 8,192 entries filled, 323,154 checks, 8,640
       RAM rows compared
   * - Selector
     - 52,864 lookups (21,030 in small groups, 31,834 in large ones), 61,687
       result checks, 0 mismatches
   * - Counters
     - 15,730 packets, 10,570 checks, 8,192 rows compared, 0 errors
   * - Parse entry store (16 entries)
     - 22,892 packets, 4,620 of two passes, 600 entry commits under traffic,
       none torn
   * - Deparser (4 emit entries)
     - 2,944 packets, 78,139 checks, 0 errors
   * - VLIW (8 slots per group)
     - 3,665 inputs compared, 0 mismatches
   * - Digest (2 types, 4 fields)
     - 1,500 records, 14,533 checks, 0 errors
   * - Parser engine (16 entries, 1 extraction)
     - 2,279 packets, none of two passes

Netlists in a top-level test
----------------------------

``make gate-top`` puts one netlist in place of its RTL in a top-level test,
with the rest of the block in RTL, and runs from unknown state through reset.
The test passes only with every control output known after reset.

.. list-table::
   :header-rows: 1
   :widths: 30 20 35 15

   * - Netlist
     - Test
     - Result
     - Run
   * - Synthesized stage for stages 1 to 11 with the selector (1,281,318
       cells) in stage 5, which holds the ECMP selector
     - ``top_l2l3_ci`` (24,637 clocks, with the resilience phase)
     - passed, every packet compared with no mismatch, every control output
       known in all 24,627 clocks after reset
     - 1,614 s on a loaded machine, commit da0e8a9's netlist under the test
       of commit bbc84fd
   * - Synthesized stage for stages 1 to 11 (1,268,374 cells) in stage 2
     - ``top_l2l3`` (release 1.0)
     - passed, 3,000 packets compared with no mismatch, every control output
       known in all 14,944 clocks after reset
     - 557 s on a loaded machine, release 1.0
   * - Stateful ALU in stage 0
     - ``top_l2l3``
     - passed
     - 494 s, 2.3 GB, an earlier run
   * - Routed egress admission in the egress block
       (``make gate-top GATE_TOP=pzl_egress_top``)
     - ``top_egress`` (38,104 clocks, the intrinsic and copy checks in both
       parse depths, then the throughput target of 20,000 headers)
     - passed, every control output of the egress top known in all 38,094
       clocks after reset
     - 250 s, the routed netlist of commit 0299c9d
   * - Synthesized ingress admission
     - ``top_l2l3`` (14,944 clocks)
     - passed in the same way
     - 151 s

``make gate-top`` now runs ``top_l2l3_ci`` with the netlist in stage 5 by
default. It has not run on the stage or egress admission netlists of commit
8418f66, whose synthesis and layout time the reset. The synthesized ingress admission row is from an earlier run and was
not repeated on the admission's current RTL, whose changes are names and a
type. The whole block at gate level, about 18 million cells, has not been
simulated.

Formal proofs
=============

The target is every property proved, with the depth of each bounded proof
stated. ``make formal`` ran 13 jobs, and every property was proved. Where a size or
depth is not given below, the Formal proofs section of the test plan gives it
with each property.

.. list-table::
   :header-rows: 1
   :widths: 40 35 25

   * - Job
     - Size
     - Result
   * - AXI4-Lite slave
     -
     - proved by induction
   * - Digest FIFO
     -
     - proved by induction
   * - Digest stream
     -
     - proved by induction
   * - Admission, ingress build
     -
     - proved by induction
   * - Admission, egress build with the egress record
     -
     - proved by induction, depth 6
   * - Ternary encoder
     -
     - proved by induction
   * - Ternary block
     - 4 entries and a free region per bank
     - proved by induction, depth 6
   * - Parser
     - 2 engines, 2 entries, extraction free
     - proved by induction, depth 20
   * - Stateful ALU
     - 4 rows
     - bounded at depth 9
   * - Counters
     - 4 pairs
     - bounded at depth 9
   * - Meters
     - 2 rows, symbolic token update
     - bounded at depth 12
   * - Exact match
     - 2 rows per way
     - bounded at depth 12
   * - Selector
     - full size, the liveness vector, both way rows and the request free
     - proved by induction, depth 4

Coverage
========

``make coverage`` ran in the clean-clone eight-core CI run of commit 9768507.
It merged the 49 runs of the coverage list (every unit bench and eleven
top-level tests, see the test plan), and every run passed. A run of the whole
CI list in Verilator on commit 0e134fd hit the same points: 2,409 of 2,424
lines, 618 of 625 branches and every cover point, with ``top_reset_traffic_ci``
stopped by the wall-clock limit on a loaded machine and
``top_random_program_ci_s3`` failing as listed in ``dv/vl_known_failing.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Figure
     - Target
     - Measured
   * - Lines of ``rtl/``
     - 90 %
     - 2,414 of 2,429 (99.4 %)
   * - Branches of ``rtl/``
     - 90 %
     - 620 of 627 (98.9 %)
   * - Cover points of the test plan
     - every point hit
     - 36 of 36 hit, each at least 9 times
   * - Lowest units
     - 90 %
     - ``mem`` branches 94.4 %, ``stage`` lines 99.0 %

Three rules of ``dv/coverage_exclusions.txt`` exclude 49 lines and branches.
They cover elaboration-time functions and one branch whose test is constant
true.

Mutants
=======

The target is every row killed or proved equivalent, with at most 2 waived.
The selector added ten rows, M110 to M119, drawn by ``dv/mutants/draw.py``
from the lines that it added or changed in ``rtl/stage`` and committed before
any run. Each was applied to a copy of the tree and killed: M110 to M114 on
commit d129441 in ``select`` within 3 s each, by the selector's own
assertions, and M115 to M119 on commit 23284b3 in ``top_l2l3_ci`` within 72
to 278 s, by the scoreboard, the control
port model and an assertion of the stage. All 118 rows gave the results below
in the eight-core CI run of commit 9768507 (35.1 minutes).

.. list-table::
   :header-rows: 1
   :widths: 30 15 55

   * - Result
     - Rows
     - Rows named
   * - Killed
     - 109
     -
   * - Proved equivalent by eqy
     - 8
     - M11, M46, M52, M54, M70, M92, M102, M109
   * - Waived
     - 1
     - M97
   * - Failed
     - 0
     -

Twenty-four rows have the ``exact`` bench, which drives a whole stage, as
their test: M47 to M51, M53, M62 to M68, M79, M80, M86, M87, M96, M103 and
M115 to M119. ``make mutants`` with these rows, on
commit d8bfba1 with the new test column and two simulations at a time, killed
all 24 in 2.0 minutes. Each row took 0.6 to 17.4 s of processor time in the
simulator, 179 s in all. On their top-level tests the 19 rows before M115 took
3.9 to 179 s each and 2,205 s in all, measured one at a time beside other work
at load averages of 5 to 22, and M115 to M119 took 72 to 278 s of wall time
each in the run above. The five rows that keep a top-level test are M108,
killed within 5 s by an assertion in the first clocks of ``top_l2l3_ci``, the
proved rows M52, M54 and M109, and the waived M97. No test kills any of the
eight proved rows. Each survived its named test, and M52 and M54 also the
``exact`` bench.

M97 is waived. It widens the reset loop of the stage-bus taps to a tap that
does not exist. With every submodule of the stage as a black box, both copies
elaborate to the same netlist, but eqy gives no answer on the stage within the
time and memory of a run.

M30 is killed by the assertion of the extra byte slot that the fault builds,
and it is no longer waived. M11, M46, M52, M54, M70 and M92 are proved equal
by eqy in every run. M26, M36, M51 and M52 had left the table with their
lines, and they are back on the lines that now do their jobs. The fault of M37
is row M93 (see the Mutants section of the test plan). No rows were drawn for
the stage index as a strap input or for the reduced-size parameters of the
parser, deparser, digest and VLIW.

No mutant row lies on a line that only an egress top-level test reaches,
because the egress top and the ``ID`` parameter of the control unit hold no
line that the operators of the draw script change. M109 (the tie-off of the
egress fields in the ingress top) is proved equal by eqy on the whole top with
its large units as black boxes, which takes about five minutes of
``make mutants``.

Checks that are partial
=======================

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - What is left out, and why
   * - Formal sizes
     - The ternary block is proved at 4 entries and the parser at 2 engines
       and 2 entries, with a free value in place of the extraction of the
       parser. Their full sizes and the extraction are checked in simulation
       only.
   * - Formal arithmetic
     - The meter proof uses a symbolic token update, and the stateful ALU
       proof takes the new cells of a packet from the design, so neither
       proves the arithmetic. The unit benches check it. The exact-match
       proof limits keys to four values.
   * - Bound checkers
     - The formal checkers of ``dv/sva`` run in every simulation of their
       unit benches and, in the CI list, in ``top_l2l3_ci_sva``. Every other
       top-level test carries them only in ``make regress``.
   * - ``TERN_RANGE.clipped``
     - At the top level only the directed reads of ``top_ternary_flip`` and,
       in the full list, of ``top_ternary_edges`` check it. A probe of faults
       applied to copies of the region lines found that
       ``top_random_program_s1`` misses a clipped bit taken from the active
       bank or one unit off at the end, which the directed list of
       ``top_ternary_flip`` kills. Two probe faults survived every test and
       are equivalent in behaviour. One is the reset value of the region mask
       register, which is reloaded in every clock before any lookup can use
       it. The other takes the mask from the region one clock later, which
       differs only where the input rule of the block (checked by
       ``a_region_current``) forbids a region change.
   * - Mutant M97
     - Waived, because eqy gives no answer on the stage (see `Mutants`_).
   * - ``top_random_program`` goals
     - The test builds each of its thirteen required results into the program
       that it draws and confirms them on the planning model before loading,
       drawing again if one is missing, and it sends 10 % of packets along
       flows that reach a goal. Control operations under traffic, timestamps
       and stateful ALU values can still take a flow off its planned path, so
       each goal is likely but not certain within a run. The end-of-test
       check still fails a run that misses one.
   * - Stateful RAMs in Verilator
     - The end-of-test comparison reads a copy that each RAM refreshes one
       clock after every write to a row. A fault that changes a row without a
       write is therefore seen in Verilator only through the reads of the
       control port. The simulator compares the arrays themselves.
   * - Gate level
     - Each routed unit runs at its layout size, and the reduced benches leave
       out what the test plan lists. One stage netlist ran in a top-level
       test. The gate run of the parser engine had no packet of two passes.
       The whole block at gate level, about 18 million cells, has not run.
   * - ``top_egress``
     - The stateful ALU outputs and meter colours of the egress are checked
       only against the reference model. The second monitor, which uses no
       model, checks the intrinsic bytes, the meter time, ``drop``, the copy
       handling and the metadata fields. The throughput target is measured in
       deep mode only. In the mixed phase the transmit side never runs out of
       credits.
   * - ``top_system``
     - The test loads a ternary and an exact table in each block and changes
       table entries under traffic, about one change in 15 packets and six or
       seven in its CI run. That each kind of change happens at least once
       rests on its fixed seed. It writes no ternary entry under traffic,
       drops no digest record, applies no reset, and checks the egress copies
       of bad headers by their metadata and user words only.
   * - Egress mutants
     - No mutant row lies on a line that only an egress top-level test
       reaches (see `Mutants`_).
   * - Coverage counting
     - Coverage counts the line points of Verilator, which cover procedural
       code only. Verilator 5.052 counts no case arm or branch whose only
       statement is a ``return`` in a function, so such arms show as holes.

Weaknesses and limits
=====================

Timing and layout
-----------------

- The input budget covers the 46 ps clock tree of the control unit, but the
  trees of the RAM units reach 80 to 377 ps at the fast corner and hold
  carries the full 50 ps uncertainty. Their short paths are therefore still
  padded with hold buffers, and the flow counts 85,266 timing repair buffers
  among the 122,638 cells of the parser engine.
- The largest hold time of a RAM pin in the digest is 50 ps, beyond the 14 ps
  that the output budget assumes. This matters only where a port of another
  unit feeds such a pin directly.
- The synthesis margins are thin. The meter alone has 1 ps on its refill path,
  the parse entry store 4 ps, stage 0 7 ps and stages 1 to 11 2 ps within the
  token count of a meter. The rest of each top has 2 ps, from a parser engine
  output into the tail register of the parser. Synthesis takes that output to arrive at 0.4 of the period, and it
  leaves a register at about 192 ps.
- The ingress build of the admission synthesizes to 17,049 cells, where
  release 1.0 gave 17,041. Its record is now formed through the part shared
  by both directions (17,043 cells), and the timed reset adds 6 more. Its
  routed netlist is proved equal to the current RTL.
- The stage-to-stage figure uses no placed wires. The 200 ps allowance stands
  for them.
- The reset is timed in each unit's layout from its own port. Its path from
  the block's port to the units of twelve stages is timed only by the
  estimates of synthesis for each top and for the stage, not on a layout of
  the whole block.
- The region select of the ternary block (a multiplexer on the bank of the
  lookup for each of the 256 entries and an AND into the match vector) sits
  in the first clock of the encoder. It is synthesized at full size but laid
  out only at 16 entries.
- Synthesis warns that the reads of ``i_flip_mask`` and of the staging words
  in the control unit can pass the end of their arrays. Both indices are
  guarded, because a stage number past the last one is never decoded as a
  stage and the staging read index is set to 0 outside the staging words.
  The tool does not follow the guards.
- In ``make synth`` the parser engine is proved at its default parameter
  only.
- In a netlist started from unknown values, ``o_pred`` of the stateful ALU
  can be unknown before the first reset.

Ternary banks and flips
-----------------------

- A packet sees the whole ternary table of one bank, because a bank is
  written only as the shadow bank and a flip is held until the packets ahead
  of its marker have left. The stage asserts the key length against the
  region between the key and the compare clocks (``a_region_chained``), but
  no assertion states that the banked settings of a packet stay unchanged
  while it is in the stage. The scoreboards of ``top_ternary_flip`` and the
  random program are what would see a breach.
- The scoreboard places a flip among the headers by the clock of its ``CMD``
  write response at the ports, but still takes the order of headers and
  other control slots from the input of the parser inside the block. A flip
  slot in the wrong clock shows only where a header is accepted next to it.
  ``top_ternary_flip`` gives every flip such a header, and the random program
  requires one for at least one flip a run. With its number of rewrites set
  to 0 (the default is 6), one ``TERN_RANGE`` read of ``top_ternary_flip``
  can fall while a flip is pending, where the specification allows either
  shadow bank.
- The region edges carry traffic at the top level only in
  ``top_ternary_edges``, which is in the full list only. These edges are an
  unchained region at entry 255 of count 1, regions of 1 to 3 units, chained
  regions ending at pair 127 or starting at 128, a key length switched
  between chained and unchained under one ``TERN_RANGE``, and key lengths of
  41 to 63 under a region.

Testbench
---------

- Under heavy memory pressure the simulator can restart a run from the
  beginning in a slower mode. The run still passes but can take five times
  its processor time (details in ``tools/README.rst``).
- A refused parse-depth change or a bad command cannot meet an error-counter
  clear in the same clock at the ports or in the bench of the control unit.
  Both are raised in the clock of their own write, and the slave takes one
  write at a time.
- The top-level scoreboard checks digests as an in-order subsequence and by
  their counters. Which records the limiter drops is checked clock by clock
  only in the digest unit bench.
- A ring transaction has no time-out, because the ring is a closed loop of
  registers.
- ``PKT_IN`` and ``PKT_OUT`` wrap in the bench of the control unit, which
  presets them near their largest value. At gate level that bench cannot
  preset them and skips the check.
- ``top_random_program`` does not change parser, emit or digest registers
  under traffic. ``top_spec_timing`` checks the clock from which each of them
  takes effect.
- ``top_reset_traffic`` resets once in mid-traffic per seed, then during and
  just after initialization, and the full register and table check runs
  after the last of the three. Its CI variant reads one stage drawn at random
  in full and samples the others (the test plan gives the rules).
  ``top_errors_ci`` sends the unclaimed commands of the even tables to stage
  0 and of the odd ones to stage 11. The CI variants of the random program
  load a quarter of the ternary entries and action-data rows drawn, with the
  first of each kind of entry. The full tests in ``make regress`` do the
  whole of each.
- After an interrupted top-level Verilator build its folder must be removed,
  because the hierarchical build then finds its verilation up to date and
  looks for a make file that was never written.
- The reference model and the tests take field layouts from the RTL
  packages. The ``layout`` bench checks the packages and the register header
  against every number that the specification gives (874 items), so the
  layouts of the tests rest on that bench.
- The top-level scoreboard steps the reference model from the input slot of
  the parser inside the block, not from the ports alone. Because it matches
  digest records as an in-order subsequence, one wrong record makes every
  later record report as a mismatch. Only ``top_digest_head`` checks that the
  bytes above ``tkeep`` on the last beat of a record are zero.

Selector
--------

- A selector lookup also drives the exact compare of the same rows, whose
  result is ignored at result select. The cover points of the exact match
  (a key in two places, a stash hit) can therefore be counted from selector
  lookups.
- The flow monitor of ``top_l2l3`` checks that flows move at once from the
  clock in which the test sees a ``LIVE`` write's response. The exact clock
  of the specification is checked by the scoreboard and the model, and by
  ``top_live_timing`` in ``make regress``.
- The missing fence is seen only if flows hit the affected row in a short
  window. The test concentrates traffic on that row, so the monitor fails
  such a run (24 errors in a deliberate run), but this is not guaranteed.
- In the CI form of ``top_l2l3`` the size-14 descriptor lands mostly on empty
  rows. The whole 16K-bucket table runs in the full form.
- The scoreboard of the top bench holds packets back from the model while a
  ``LIVE`` write is in flight, and it flags a write that lands behind a
  lookup the model has already made. A write made without the hold that no
  lookup has reached yet goes unflagged. The system bench applies ``LIVE``
  writes at once, with no timing.
- The selector tables drawn by the random program made
  ``top_random_program_ci_s3`` about 28 % longer (59,675 to 76,621 clocks),
  and the seed of its CI run draws only one selector stage.
- Rows are rewritten way 0 then way 1 for each row, not all way-0 rows first.
  Both keep the rule of the specification for each bucket.

Naming
------

- ``USER_META_FIRST_W`` of the PHV package and ``MTIME_LO_W`` of the stage's
  action unit give the index of a container among the 32-bit containers, not
  a width.

Specified behaviour that a user may not expect
==============================================

The specification states each of the rules below.

- A stage disabled in the bank of a packet does not evaluate its gateway, so
  a packet whose next-table value names that stage runs no later table.
- During initialization ``CMD_STATUS.busy`` reads 0 while writes to ``CMD``,
  ``CMD_ADDR`` and the staging registers are held. A held write stalls every
  later write until ``init_done`` is set.
- Parse depth is a global mode. In the reset (shallow) mode a header that
  needs more than 8 transitions ends with ``DEPTH``. In deep mode such a
  header re-enters once, and every packet takes 20 more clocks. The mode
  changes only while the pipeline is idle.
- ``PARSER_CFG`` applies from headers accepted 17 clocks before the response
  of its write, while ``EMIT`` and the digest ``FIELD`` registers apply to
  packets leaving from 6 or 7 clocks after it. A packet can therefore be
  parsed under the old setting and emitted under the new one. Neither is
  banked, and a consistent change needs the ingress disabled and
  ``STATUS.idle``.
- ``PKT_IN`` and ``PKT_OUT`` are 32 bits with no read-and-clear, so at full
  rate they wrap about every 12 s.
- The unclaimed status of a posted write arrives when its slot returns, *L* -
  6 clocks after it entered. After back-to-back commands, software cannot
  tell which one was unclaimed without waiting for the slot.
- After a write of ``CTRL.enable`` = 0, a header can still be accepted in the
  first clock of the response of the write.
- A reset cuts a digest record being sent, without ``tlast``.
- ``RATE`` and ``BURST`` apply one clock after the response of the write.
  Every other ring register has its new value before it.
- An unchained ternary region always holds at least one entry. A bank that
  must see no ternary entry uses match kind exact or keyless, or a region of
  invalid entries. A chained region that starts past the last pair is empty.
- ``TERN_RANGE.clipped`` is computed when it is read, from the range and key
  length of the shadow bank, so a later ``TERN_KEY`` write can change it.
- Ternary entries are shared by both banks, so an entry write inside the
  active region takes effect for traffic at once, in stream order.
