# Pozzuoli-MAP

Pozzuoli-MAP is a programmable ingress match-action pipeline for a data-center
leaf switch. It takes one packet header per clock at 360 MHz, parses it into a
4,096-bit packet header vector, runs it through 12 match-action stages and
hands the edited header and a 512-bit metadata word to the traffic manager.
Software programs it through one AXI4-Lite slave, and digest records leave on
a 128-bit AXI4-Stream. The target is ASAP7.

```
 header slice ──> ingress ──> parser ──> stage 0 ──> ... ──> stage 11 ──> deparser ──> TM port
 (valid/ready)      ^  arbiter  8 engines  (match 6 clk, action 3 clk)        │  └──> digest ──> AXI4-Stream
                    │                                                          │
 AXI4-Lite ──> csr ─┴── control slots: table writes, reads, flips, init ──────┘ returns
                └──── config ring: parser, stages, deparser, digest registers
```

The specification is `doc/interface.rst`, the review record
`doc/design_review.rst`, the test plan `doc/test_plan.rst`, and the C register
header `sw/pzl_regs.h`.

## Features

- Header port with valid/ready and credit flow control towards the traffic
  manager; headers that break the interface rules are flagged and still leave.
- Parser of eight engines over a 256-entry parse TCAM, up to 16 extractions
  per transition, one packet per clock to 8 transitions and backpressure by
  re-entry up to 16. Entry commits are whole for every transition.
- Twelve stages, each with:
  - a 256 x 160-bit ternary block in flops with a two-clock priority encoder,
    keys of 40 to 320 bits by chaining, and entry commits in stream order;
  - a 2-way cuckoo exact-match table (2 x 2K rows x 2 entries, 4-entry stash
    per bank), keys of 16 to 128 bits, exact with ternary on miss, keyless
    tables;
  - a gateway of four comparisons and a 16-row truth table, and next-table
    control;
  - a 224-slot VLIW action unit fed by a 4K x 256-bit action-data RAM and 32
    instructions;
  - two stateful ALUs of 16K x 32 bits with cells of 8 to 64 bits, single or
    paired, 8K 64-bit counter pairs and 1K RFC 2698 meters, each doing one
    read-modify-write per clock at any index with forwarding and no stall.
- Match, action and none dependency between consecutive stages, with a
  latency fixed by the program. A change of dependency or parse depth is taken
  only with the pipeline idle, and the header port stays not ready until the
  change has reached every stage and the parser.
- Double-banked stage configuration with flips that retarget a whole table.
- Deparser with a 128-entry emit program and the metadata word; digests of 8
  types with a token-bucket limiter and a 16-record FIFO.
- AXI4-Lite control port with indirect table access, posted writes, reads and
  read-and-clear in stream order, held writes, and a configuration ring. A
  command costs one header clock (two behind a read-and-clear).
- Error status with a counter per source (refused, unclaimed, credit
  overflow, bad header, bad command, bad access), digest drop counters in the
  digest unit, and a level interrupt with an enable per source.
- Initialization of every RAM row after reset.

## Running

```
make lint elab test coverage mutants
```

This is the test command, and `.ci/run` calls it target by target and prints
the time of each. `make lint` runs Verilator
(`-Wall`) and slang on the simulation build and on the synthesis build, in
which the RAM wrappers use the ASAP7 macros; the waivers and their reasons are
in `rtl/lint_waivers.vlt`. `make elab` checks that the design elaborates
without latches, combinational loops, or undriven or multiply driven nets.
`make test` runs every test in `dv/tests.mk` in the simulator, one process per
core, and ends with a line `N passed, M failed`. Tests listed in
`dv/known_failing.txt` run and are reported, but do not fail the target.
`make mutants` runs the mutant table. `make synth` synthesizes the parser
engine and entry store, the rest of the top, and the stage as stage 0 and as
stage 1, at the ASAP7 slow corner, and proves each netlist equal to its RTL.
`make synth-unit U=module` does the same for one module alone.
`make boundary-timing` joins the netlists of stage 0 and stage 1, and of two
copies of stage 1, at the stage bus and times each pair as one design.
`make vl-test` runs the same tests in Verilator from one build per file list.
In the top-level build the ternary block, VLIW unit, exact table, action fetch,
gateway and parser engine are verilated once per parameter set as hierarchical
blocks, and the C++ is compiled in parallel. `make coverage` runs every test
in Verilator with line and branch coverage of `rtl/` (the RAM macro models
excluded) and the cover points of the test plan, merges the runs and fails
below 90 % of lines or branches, on a cover point never hit, or on a failed
test. The exclusions and their reasons are in `dv/coverage_exclusions.txt`,
and tests that fail in Verilator only are listed in `dv/vl_known_failing.txt`.
`make help` lists all targets. The commands of the simulator, synthesis, router and equivalence
stage 1, at the ASAP7 slow corner, and proves each netlist equal to its RTL;
its netlists are rebuilt when an RTL file or the constraints change.
`make synth-unit U=module` synthesizes one unit alone at full size.
`make pnr` lays out the units of `syn/units` one by one (see Layout below),
and `make gate` runs the control unit's routed netlist in the simulator.
`make vl-test` runs the tests in Verilator from one build per file list, and
`make coverage` does the same with line, branch and toggle coverage of
`rtl/`. `make help` lists all targets. The commands of the simulator, synthesis, router and equivalence
checker are in `tools/` (see `tools/README.rst`).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Back-to-back headers, 12 stages executing | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles | `make test` (`top_throughput`) |
| Back-to-back headers, 12 stages, all 24 SALUs on one index every clock | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles | `make test` (`top_salu_throughput`) |
| Latency, deep parse, all stages match-dependent | constant, 160 or less | 156 for every packet | `make test` (`top_latency`) |
| Latency over the programs of `top_dependencies` | constant per program, 160 or less | 48 (shallow, stages 1 to 11 none) to 156 (deep, all match), each equal to the formula for every packet | `make test` (`top_dependencies`) |
| Ternary commits under full traffic, 12 stages | one per 64 clocks, no torn lookup | 368 commits (chained and unchained) at 13.1 clocks each on average and at most 49, 0 torn lookups in 5,213 packets | `make test` (`top_ternary_commit`) |
| Parse entry commits and emit writes under back-to-back traffic | every packet uses whole entries | 2,259 commits and 750 emit writes over two seeds, 157,531 packets, each equal to the model under whole old or whole new entries | `make test` (`top_parser_rewrite`, `top_parser_rewrite_s2`) |
| Stage 0 at 2.778 ns, slow corner | met | met with 52 ps by the layout estimate; 1,480,760 cells, 151,945 registers; netlist proved equal to the RTL. Measured before the registered stage output and the stage-port budgets, and not run since | `make synth` (stage step) |
| Stages 1 to 11 (stage built with `STAGE_ID` 1) | met | met with 8 ps; 1,173,811 cells, 156,979 registers; netlist proved equal to the RTL. Measured before the registered stage output and the stage-port budgets, and not run since | `make synth` (stage-1 step) |
| Stage-to-stage path, two stage netlists joined at the bus | within one period with 200 ps of wire allowance | not measured: the stage netlists of the current RTL have not been built | `make boundary-timing` |
| Parser engine | met | met with 8 ps; 279,495 cells; proved equal | `make synth` |
| Parser entry store | met | met with 18 ps; 379,457 cells; proved equal | `make synth` |
| Rest of the top (stages and parser units as black boxes) | met | met with 9 ps; 1,066,520 cells, 153,728 registers; proved equal | `make synth` (top step) |
| SALU alone at 2.778 ns, slow corner | met | met with 20 ps; 983 ps to spare in a build for speed; 14,888 cells, 1,475 registers; netlist proved equal to the RTL | `make synth-unit U=pzl_salu` |
| Meters alone | met | met with 21 ps; 9,913 cells, 2,214 registers; proved equal | `make synth-unit U=pzl_meter` |
| Counters alone | met | met with 24 ps; 1,807 ps to spare in a build for speed; 8,046 cells, 724 registers; proved equal | `make synth-unit U=pzl_counter` |
| Coverage of `rtl/`, every test merged | 90 % of lines and of branches, every cover point hit | not measured: the top-level coverage build had not finished compiling; unit benches only so far (see Known issues) | `make coverage` |
| Top-level coverage build | whole CI run within 30 minutes | verilation 215 s of CPU, 202 MB of C++ in 588 files, largest file 26.5 MB (test module, compiled unoptimized); C++ compile not finished on a machine at load 40 to 75 | `make coverage` |
| Unit-bench coverage builds | | 3 to 150 s of CPU each | `make coverage` |
| Coverage run of every test in Verilator | within 30 minutes | not met: the 21 unit-bench builds took 14 minutes and their 33 tests pass with coverage; the top-level coverage build was stopped after 45 minutes of compiling (about 100 CPU-minutes in all); no coverage figure | `make coverage` |
| Verilation of the top-level testbench | | 353 s with optimization, one build for every top-level test | `make vl-test` |
| Mutants | every row killed or proved equivalent, at most 2 waived | not met. 80 rows in the run, 78 after M36 and M37 left (their lines are gone). The run ended with 60 killed, 1 proved equivalent, 1 waived and 18 failed, in 40 minutes at 8 jobs. Of the 61 rows run on unit benches, 60 were killed (M75 to M78 and M83 among them) and M70 was waived. M46 proved equivalent with eqy in 12 minutes. M54 undecided: its proof was stopped after 11 minutes still partitioning stage indices 0 and 1 of 12. M11 undecided: its proof reached the runner's 40-minute limit still partitioning. The 14 rows on top-level tests did not build in the run (the testbench's ternary cover binding named a removed signal, since repaired); M79 (now on `top_stateful_idle`) and M80 (now on `top_counters_meters`) then ran alone and were killed. Not rerun: M47 to M50, M53 and M62 to M68. The unit-bench rows took 10 minutes of the run | `make mutants` (its runner `dv/mutants/run.py`, given row ids) |

The synthesis margins are the synthesis tool's own estimate of the layout.
`make synth` runs its units one at a time, because the stage and the top each
take 11 to 14 GB in synthesis or in the equivalence check; each step took 1 to
6 minutes of synthesis and 1 to 18 minutes of proof on this machine. The
figures come from the steps' own make targets run one after another on the
current RTL, not from one call of `make synth`. The
stage is built twice because stage 0 has no dependency select at its entry;
stages 1 to 11 missed by 4.7 ns in the gateway's container-valid read until
it was rewritten as an indexed read. The ternary block alone met with 1 ps in
an earlier run, which was not repeated with `make synth-unit`. Synthesis trades spare time for area, so its margin
stays small whatever the depth of the logic. Where it reports the time that a
build for speed would have to spare, the table gives that figure too. The
design has not been placed and routed, and no timing after layout exists.
it was rewritten as an indexed read. The units were also synthesized alone:
SALU met with 16 ps (netlist proved equal to the RTL), ternary block with 74 ps
(`make synth-unit U=pzl_ternary`), counters with 24 ps and meters with 2 ps.
Synthesis gives spare time to area, so a margin of a few picoseconds is what
it left after area recovery, not the length of the path alone. By its own
guess a build for speed would leave about 1.1 ns in the parser engine and
1.5 ns in the ternary block.

## Layout

`make pnr` lays out each unit named by a file in `syn/units`, one at a time.
The unit is synthesized at the sizes its file gives, placed and routed by the
stock OpenROAD flow with `syn/config.mk` and `syn/pzl.sdc`, timed after
routing at the ASAP7 slow (WC) and fast (BC) corners with the 2.778 ns clock
and the ports' separate minimum and maximum delays, and its routed netlist is
proved equal to its RTL. `make pnr-UNIT` runs one unit, and
`syn/pnr_report.py` prints the figures below from the flow's reports; it fails
on a missing report, a line it does not understand, negative slack, an
unrouted net, a routing DRC violation or a missing proof. RAMs are the
platform's macros. No timing exception is used beyond the SDC's false path
from the reset port.

| Unit | Size | Cells (synthesis / routed) | Area (um2) | Setup WC (ps) | Hold WC (ps) | Setup BC (ps) | Hold BC (ps) | Unrouted nets | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Gateway (`pzl_gateway`) | full | 26,140 / 35,462 | 3,022 | 958 | 72 | 1612 | 8 | 0 | 0 | proved |
| Control unit (`pzl_csr`) | full | 5,895 / 14,501 | 1,378 | 847 | 64 | 1536 | 6 | 0 | 0 | proved |
| Ingress (`pzl_ingress`) | full | 17,042 / 41,327 | 4,610 | 1304 | 67 | 1470 | 5 | 0 | 0 | proved |
| Ternary block (`pzl_ternary`) | 16 of 256 entries | 26,693 / 53,069 | 5,986 | 978 | 66 | 1614 | 5 | 0 | 0 | proved |
| Stage output merge (`pzl_stage_out`) | full | 15,949 / 70,958 | 7,615 | 1007 | 61 | 1329 | 5 | 0 | 0 | proved |
| Stage decode (`pzl_stage_decode`) | full | 4,726 / 22,816 | 2,064 | 1013 | 52 | 1314 | 20 | 0 | 0 | proved |

Cells and area are those of the routed block without fill and tap cells. Most
of the growth over the synthesized count is hold buffers: the ports' minimum
delay of 20 ps meets registers whose clock arrives about 90 ps later, so every
short path from an input needs padding, and hold repair after the clock tree
may add up to 60 percent more buffers (`syn/pnr_hold.tcl`), or 100 percent in
the stage output merge, whose registers nearly all load from ports. Pins use
every track of M4 to M7 because each unit carries the PHV at its ports, and
the stage decode, which has about 24,000 pins and no registers, is placed at
2 percent utilization so that its pins fit.

The units below have not been laid out. Their cell counts come from
`make synth`, `make synth-unit` or the synthesis step of `make pnr`.

| Unit | Cells in synthesis | Reason |
| --- | --- | --- |
| Counters (`pzl_counter`) | 8,046 | Detailed routing around the counter macros had not converged after 25 minutes on two cores and was stopped. |
| Meters, stateful ALU, exact match | 9,321, 9,754, 11,029 | Not started for lack of time. Like the counters, each holds RAM macros. |
| VLIW action unit | not measured | Needs a parameter for a reduced slot set, which it does not have yet. |
| Parser engine | 279,495 | Needs a reduced-size parameter (entries or extractions), not added yet. |
| Parse entry store (`pzl_parser_config`) | 379,457 | Needs a parameter for fewer entries, not added yet. |
| Deparser | 603,331 | Needs a reduced-size parameter, not added yet. |
| Digest | 70,731 | Needs a reduced-size parameter (types or fields), not added yet. |

The whole block has not been simulated at gate level. Its synthesized
netlists add up to about 18 million cells (stage 0 and eleven stages of about
1.2 million each, eight parser engines and the entry store, and the rest of
the top at about 1.1 million), far beyond what the simulator runs here in the
time a test allows. `make gate` runs the largest part checked so far, the
routed netlist of the control unit, with the kit's cell models, no timing and
every register unknown at the start: its unit bench passes (2,276 checks, 0
errors), and a reset bench finds every control output known (AXI4-Lite
ready, valid and response handshakes, the interrupt, ring valid, enable,
init done and the control request valid) in each of the 200 clocks after
reset.


## Known issues

- `make mutants` does not pass yet, and its time does not fit the CI run.
  M54 is proved at each of the twelve stage indices, and after 11 minutes
  eqy was still partitioning the first two, so the proof alone would take
  well over an hour at two indices at a time.
  M11 reached the runner's 40-minute limit with eqy still partitioning the
  deparser, so it is undecided too.
- The rows of the top-level tests (M47 to M50, M53 and M62 to M68) have not
  been run again since the header hold was added. In the last `make mutants`
  run they did not build, because the ternary cover binding still named the
  match vector that the reworked ternary compare removed.
- M79 and M80 were judged outside `make mutants`, which ran them before the
  cover binding was repaired. Against `top_stateful_idle` and
  `top_counters_meters` both were killed, and the two tests pass on the
  unchanged design.
- Mutant M70 is waived, with its reason in `dv/mutants/waived.tsv`. It widens
  the range check of the staging read guard in the command block, which the
  control registers never exercise; eqy cuts the design at the guarded index
  and reports the guard alone as different.
- Mutant M30 is now killed, but only by the VLIW slot assertion
  `a_over_data_quiet` in the extra byte slot that the fault builds past the
  last container, whose laid-over inputs are read past their arrays. The
  `vliw` bench sees no data mismatch. Its waiver in `dv/mutants/waived.tsv`
  still stands for the case that the assertion changes.
- Rows M26, M36, M37, M51 and M52 left the mutant table because their lines
  are gone (the shared action-data write register, the ternary part compare
  and the stage's output merge module). The new output select of the VLIW
  slots and the reworked ternary compare have no mutant rows yet.
- The whole design is timed unit by unit, not at once: each unit is timed
  against the port budgets of `syn/pzl.sdc`, and the top sees the stages and
  parser units as black boxes. Every field of the stage bus leaves a flop,
  and the stage ports have budgets that add up to one period with a 200 ps
  wire allowance; `make boundary-timing` times two stage netlists joined at
  the bus. The ports of the other units keep 20 % of the period on each
  side, which is sound only where one side is a register.
- `top_salu_throughput` has not passed since the stage output became a
  register: its one run reached the 30-minute limit after the simulator
  restarted twice on internal faults, with no check failed. `top_reset_traffic`
  was stopped by the machine running out of memory after its mid-traffic
  reset, also with no check failed. Both need a run on a quiet machine.
- The synthesis rule's netlist does not depend on the RTL files, so after an
  RTL change `make synth` needs a new `BUILD` folder (or the old one removed).
- The stage and top figures of `make synth` predate the rework of the SALU
  and meter loops. Only the SALU, meters and counters alone were synthesized
  and proved after it (`make synth-unit`).
- `rtl/stage/pzl_stage.sv` is still the largest stage file, at about 540
  lines, because the four stateful units stay directly under the stage.
- `make pnr` and `make formal` have not been run; no formal properties are
  written yet.
- `make coverage` has not completed on the whole suite, so there is no merged
  coverage figure, the cover points have not been counted, and no top-level
  test has run in Verilator with the current build. Of the unit benches,
  `counter`, `csr`, `deparser` and `digest` (both seeds each) have run with
  coverage and pass; over those eight runs the csr, deparser and digest units
  and `pzl_counter.sv` reach every line and branch, with one excluded arm. In the top-level build six units are verilated once per
  parameter set, toggle coverage is off and the C++ is split and compiled in
  parallel, but the stage is still flattened twelve times, because its
  `STAGE_ID` parameter makes twelve different blocks and the tests read the
  stateful RAMs by hierarchical name. The test module is compiled without
  optimization, because the inline tasks of the error and reset tests form
  one C++ function of about 350,000 lines.
- After an interrupted top-level Verilator build its folder must be removed:
  on a second call the hierarchical build finds its verilation up to date and
  looks for a make file that was never written.
  parser units as black boxes. A stage's output leaves through unregistered
  merge logic and the next stage's entry decode is unregistered too, so the
  stage-to-stage path is checked only as the sum of two budgets. Several
  margins are 6 to 18 ps.
- The SALU's one-clock loop holds, besides one add or compare and the select,
  the cell extract shifter and the merge of the new cell into its row. It
  meets the clock in synthesis, with little margin.
- `rtl/stage/pzl_stage.sv` is still the largest stage file, at about 540
  lines, because the four stateful units stay directly under the stage.
- `make formal` has not been run; no formal properties are written yet.
- Not every unit is laid out (see Layout), and the whole block has not been
  simulated at gate level.
- The parser engine meets the clock in synthesis by 8 ps, on the sum of the
  transition start and an extraction offset ahead of the byte select. One
  attempt moved these sums into the previous engine's step clock: the latest
  path moved to the lookahead compare at 6 ps, with 253,861 cells instead of
  279,495, and the parser benches, `top_deep_parse` and `top_parse_errors`
  passed, but `top_parser_rewrite` ran out of its 30 minutes on a loaded
  machine after its first phase (27,656 packets over 451 parser commits, no
  error), so the change was taken back.
- The top-level tests run in CI in the team's simulator only. In Verilator
  the top-level testbench verilates in about 6 minutes, but one C++ file of
  the test module takes over 30 minutes to compile on one core, and the
  design alone is about 300 MB of C++ because all 12 stages are flattened.
  Only `top_short`, `top_l2l3`, `top_deep_parse` and `top_parse_errors` have
  run in Verilator (all pass); the others have not. The coverage run of the
  whole suite misses its 30 minutes after two attempts (unoptimized
  verilation first, then optimized verilation with test tasks out of line);
  toggle coverage triples the generated code.
- The tasks of `top_errors` and `top_reset_traffic` are not kept out of line
  for Verilator: with the out-of-line mark the team's simulator fell back to
  a much slower mode on `top_errors`, and Verilator refuses a `force` inside
  an out-of-line task.
- In `make synth` the parser engine is synthesized and proved at its default
  parameter; engine 0, which applies no extractions, is proved only as part of
  the top at its pins.
- Timing margins before layout are thin in the SALU's path from the RAM read
  through the cell arithmetic to its predicate, the ternary compare clock,
  the meter's refill product and the parser engine. The meter color now also
  ends in the stage's output register, one or-level after the meter's own
  color logic.
- The parser is large (about 2.5 million cells), and a stage is about 1.5
  million cells, a third of them in the ternary block and the VLIW operand
  selects.
- The top-level scoreboard checks digests as an in-order subsequence and by
  their counters; which records the limiter drops is checked clock by clock
  only in the digest unit bench.
- A ring transaction has no time-out; the ring is a closed loop of registers,
  so one cannot be lost short of a fault.
- A counter cleared in the clock of a `REFUSED` or `BAD_CMD` error is not
  reached at the top level. Both errors act in the same clock after their
  write is taken as a clear does after its own, and the slave takes one write
  at a time, so the two writes are always two or more clocks apart. The
  control-register unit bench clears in the clock of an error for the other
  four counters only. `top_err_clear_race` reaches the case for those four;
  it finds the meeting clock from `o_irq` and takes `ERR_CLEAR` to act in the
  same clock as a W1C of `ERR_STATUS`, because no port shows the counter
  clear.
- The saturation tests miss the 5-minute aim for a test, because 65,538
  errors on the write or read channel take two clocks each (three for the
  commands past the end of a table). On a loaded machine `top_sat_refused`
  and `top_sat_bad_cmd` ran 131,296 clocks in 9 and 10 minutes,
  `top_sat_unclaimed` 196,833 clocks in 14 minutes and `top_sat_ports`
  135,282 clocks in 19 minutes. `top_sat_ports` ran under `make run-one`; the
  other three ran the same simulator command on one thread.
- `top_reset_traffic` resets once in mid-traffic per seed, then during and
  just after initialization; the full register and table check runs after
  the last of the three. Its last program runs 600 packets.
- Mutant rows M22 and M48 are the same fault on the same line, named with two
  different tests.
- Under heavy load the simulator can restart a run from the beginning in a
  slower mode. With the load average at 40 to 60 and about 1 GB of memory
  free, 3 of 7 top-level runs with the usual settings restarted
  (`top_errors` once, `top_setting_change` and `top_sat_refused` twice
  each), and 2 of 6 runs on one simulation thread (`top_err_clear_race` and
  `top_sat_ports`), from 74 seconds to 12 minutes after their start and at
  simulated times from 0.9 to 66 us. The runs that restarted were stopped,
  because they then ran far slower (one had reached clock 193 of its third
  start 12 minutes into the run). The restart points follow the
  load, not a step of the test, and no testbench construct was found that
  causes them. The details are in `tools/README.rst`.
- `top_random_program` does not change parser, emit or digest registers
  under traffic, whose order the specification leaves free.
