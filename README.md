# Pozzuoli-MAP

Pozzuoli-MAP is a pair of programmable match-action pipelines for a
data-center leaf switch. The ingress block, `pzl_top`, takes one packet header
per clock at 360 MHz, parses it into a 4,096-bit packet header vector, runs it
through 12 match-action stages and hands the edited header and a 512-bit
metadata word to the traffic manager. The egress block, `pzl_egress_top`,
takes one packet per clock from the traffic manager's dequeue side with the
ingress word and the queue's fields, runs it through the same pipeline and
hands it to the transmit side. Software programs each block through its own
AXI4-Lite slave, and digest records leave each on a 128-bit AXI4-Stream. The
target is ASAP7.

```
 header slice ──> ingress ──> parser ──> stage 0 ──> ... ──> stage 11 ──> deparser ──> TM port ──┐
 (valid/ready)    admission  8 engines  (match 6 clk, action 3 clk)      │  └──> digest ──> AXI4-Stream
                    ^                                                    │                         │
 AXI4-Lite ──> csr ─┴── control slots: table writes, reads, flips, init ─┘ returns                  │
                └──── config ring: parser, stages, deparser, digest registers                      │
                                                                                                   │
        ┌───────────── traffic manager, outside the blocks: queues, copies, payload ─────────<─────┘
        v
 dequeued header ──> egress ──> parser ──> stage 0 ──> ... ──> stage 11 ──> deparser ──> transmit port
 + ingress word      admission                                               └──> digest ──> AXI4-Stream
 + queue fields         ^
 AXI4-Lite ──> csr ─────┴── slots and config ring, as in the ingress
```

Both blocks are the one pipeline core, `pzl_core`, around the same units. Only
the admission, which writes the intrinsic containers, and the value of `ID`
differ between them.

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
    paired, 8K 64-bit counter pairs and 1K two-rate three-color meters, each doing one
    read-modify-write per clock at any index with forwarding and no stall,
    and a loop of one compare or add and its selects;
  - an output PHV taken straight from registers, so every signal between
    two stages leaves a flop.
- Match, action and none dependency between consecutive stages, with a
  latency fixed by the program. A change of dependency or parse depth is taken
  only with the pipeline idle, and the header port stays not ready until the
  change has reached every stage and the parser.
- Double-banked stage configuration with flips that retarget a whole table:
  exact tables by row ranges and a stash per bank, ternary tables by a
  region of entries per bank, keyless tables by their miss action.
- Deparser with a 128-entry emit program and the metadata word; digests of 8
  types with a token-bucket limiter and a 16-record FIFO.
- AXI4-Lite control port with indirect table access, posted writes, reads and
  read-and-clear in stream order, held writes, and a configuration ring. A
  command costs one header clock, and a read-and-clear one more, which a
  parser re-entry never shares.
- Error status with a counter per source (refused, unclaimed, credit
  overflow, bad header, bad command, bad access), digest drop counters in the
  digest unit, and a level interrupt with an enable per source.
- Initialization of every RAM row after reset.
- Egress block from the same units: admission of the dequeued header with
  the dequeue time, the copy's port and queue, the kind of copy (original,
  multicast copy or ingress mirror copy), the replication id, the enqueue
  and dequeue depths, the enqueue time and the ingress word (ingress port,
  arrival time, multicast group, mirror session, color, parse error and
  user metadata) in containers, every one valid from the start, and a
  transmit port with the credit rules of the TM port.

## Running

```
make lint elab test coverage formal mutants
```

This is the test command. `.ci/run` installs what it needs and runs it,
printing the machine's cores, free memory and load and the time of each
target. Targets given together share one pool of jobs: as many at once as
the cores this process may use, each started when the memory it is expected
to need is free, the costliest first across the targets. Each target prints
its wall time from its first job to its end and its processor time. The
tools it calls are described in `tools/README.rst`.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator (`-Wall`) and slang on the simulation build and on the synthesis build of each top, in which the RAM wrappers use the ASAP7 macros. Waivers and their reasons are in `rtl/lint_waivers.vlt`. |
| `make elab` | Elaboration of the synthesis build of each top, refusing latches, combinational loops, and undriven or multiply driven nets. |
| `make test` | The tests of `CI_TESTS` in `dv/tests.mk` in the simulator: every unit bench, the top-level tests of the CI list at one seed and a CI length, the target tests at their full figures, and one top-level test with the formal checkers bound (the test plan names the top-level tests kept to the full list and why). The tests are one-thread runs in the job pool, the longest first. Each result line gives the test's wall time, processor time, peak memory and clocks, and the target ends with a line `N passed, M failed`. Tests listed in `dv/known_failing.txt` run and are reported but do not fail the target. Every test stops on its own cycle watchdog; a wall-clock limit of 1,800 s is a backstop that fails the test. |
| `make regress` | Every test of `dv/tests.mk` the same way, outside CI: every seed, the full lengths, the error-counter saturation tests, and a copy of every full-length top-level test with the formal checkers bound (`*_sva`). The test plan lists what each list holds and why. |
| `make formal` | The SymbiYosys jobs of `formal/`, each under its own time limit and as many at once as the usable cores and free memory hold, with one line per property and one per job (proved by induction or bounded, the depth and the time). Each property is also bound into the simulations as a concurrent assertion (`dv/sva`). |
| `make mutants` | The mutant table `dv/mutants/mutants.tsv` (deliberate test bugs, each applied to a copy of the tree), each row against the shortest test seen to kill it at one simulator thread, ending at the first error, as many rows at once as the usable cores and free memory allow. Reports killed, proved equivalent (eqy) and waived rows apart, with counts and times. |
| `make coverage` | The tests of `CI_TESTS` but the checker-bound copy `top_l2l3_ci_sva` (whose checkers add no line of `rtl/`) in Verilator with line and branch coverage of `rtl/` and the cover points of the test plan, merged over the passing runs and reported per file and per unit, failing below 90 % of lines or branches, on a cover point never hit, or on a test failure not listed in `dv/known_failing.txt` or `dv/vl_known_failing.txt`. The stage and the parser and deparser units are each built once as blocks of their own. Exclusions and their reasons are in `dv/coverage_exclusions.txt`. |
| `make vl-test` | The same tests in Verilator without coverage (`VL_TESTS` selects others). |
| `make synth` | Synthesis at the ASAP7 slow corner of the parser engine, the parse entry store, the rest of each top, and the stage once for stages 1 to 11 and once as stage 0, each proved equal to its RTL. Netlists are rebuilt when an RTL file or the constraints change. |
| `make synth-unit U=module` | One module alone, with its equivalence check. |
| `make boundary-timing` | The netlists of stage 0 and stage 1, and of two copies of stage 1, joined at the stage bus, buffered for pin load and timed as one design. |
| `make pnr`, `make pnr-UNIT` | Layout of the units in `syn/units` (see Layout). |
| `make gate` | The routed netlist of every laid-out unit under its own unit bench, from unknown state, and a reset bench of the control unit. |
| `make gate-top` | One stage's synthesized netlist in place of that stage's RTL in a top-level test of the ingress; with `GATE_TOP=pzl_egress_top`, the egress admission's routed netlist in `top_egress`. |

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Back-to-back headers, 12 stages executing | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles | `make test` (`top_throughput`) |
| Back-to-back headers, 12 stages, all 24 SALUs on one index every clock | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles | `make test` (`top_salu_throughput`) |
| Latency, deep parse, all stages match-dependent | constant, 160 or less | 156 for every packet | `make test` (`top_latency`) |
| Egress: back-to-back headers, 12 stages, all 24 SALUs on one index every clock | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles at the header port and the transmit port | `make test` (`top_egress`) |
| Egress: latency, deep parse, all stages match-dependent | constant, 160 or less | 156 for every packet, equal to the formula | `make test` (`top_egress`) |
| Latency over the programs of `top_dependencies` | constant per program, 160 or less | 48 (shallow, stages 1 to 11 none) to 156 (deep, all match), each equal to the formula for every packet | `make test` (`top_dependencies`) |
| Ternary commits under full traffic, 12 stages | one per 64 clocks, no torn lookup | 368 commits (chained and unchained) at 13.1 clocks each on average and at most 49, 0 torn lookups in 5,213 packets | `make test` (`top_ternary_commit`) |
| Parse entry commits and emit writes under back-to-back traffic | every packet uses whole entries | 2,256 commits and 750 emit writes over two seeds, 168,447 packets, each equal to the model under whole old or whole new entries | `make regress` (`top_parser_rewrite`, `top_parser_rewrite_s2`) |
| Stage 0 at 2.778 ns, slow corner | met | met with 9.9 ps by the layout estimate, from a stateful ALU's RAM read-row register to its predicate register; the stage-bus outputs keep 12.8 ps; 1,586,448 cells, 177,699 registers; proved equal | `make synth` (stage step) |
| Stages 1 to 11 (one netlist, the stage index a tied input) | met | met with 9.2 ps, on a path inside a stateful ALU; the stage-bus outputs keep 18.6 ps; 1,268,374 cells, 177,724 registers; proved equal | `make synth` (stage-1 step) |
| Stage-to-stage path, stage netlists joined at the bus | one period, less a 200 ps wire allowance | 1,565.5 ps to spare (stage 0 to 1) and 1,565.9 ps (stage 1 to 2), on the configuration ring; the next worst endpoint keeps 1,570 ps. Joined netlists buffered for pin load, with zero-length wires and ideal clocks | `make boundary-timing` |
| Parser engine | met | met with 8 ps; 279,495 cells, 13,496 registers; proved equal at its default parameters | `make synth` |
| Parser entry store | met | met with 2.1 ps; 377,563 cells, 100,172 registers; proved equal | `make synth` |
| Rest of the ingress top (stages and parser units as black boxes) | met | met with 5.4 ps, from a parser engine's output (a black box, taken to arrive at 0.4 of the period) into the parser's tail register; 1,058,638 cells, 153,729 registers (the same counts as before the pipeline core was added); proved equal | `make synth` (`pzl_top` step) |
| Rest of the egress top (the same black boxes) | met | met with 0.6 ps on the same path; 1,064,008 cells, 154,637 registers; proved equal | `make synth` (`pzl_egress_top` step) |
| SALU, meters, counters, ternary block alone | met | met with 20, 1, 24 and 101 ps (the ternary block on its entry write path, with the region mask); each proved equal | `make synth-unit U=...` |
| Layout of every unit, both corners, routed netlist proved equal | every unit | 14 of 14 units meet every figure, from one clean-clone run (see Layout) | `make pnr` |
| Gate level | every routed unit passes its bench; one top-level test with a netlist, every control output known after reset | 13 routed units pass their benches and the control unit's reset bench; `top_l2l3` with the netlist of stages 1 to 11 in stage 2 passes with every control output known (see Layout) | `make gate`, `make gate-top` |
| Formal proofs | every property proved, bounded depth stated | 12 jobs: the AXI4-Lite slave, digest FIFO, digest stream, the admission in its ingress build and, with the egress record, in its egress build (depth 6), ternary encoder, ternary block (4 entries and a free region per bank, depth 6) and parser (2 engines, 2 entries, extraction free, depth 20) proved by induction; SALU (4 rows) and counters (4 pairs) bounded at depth 9, meters (2 rows, symbolic token update) and exact match (2 rows per way) at depth 12 | `make formal` |
| Coverage of `rtl/`, CI list merged | 90 % of lines and of branches, every cover point hit | 2,308 of 2,323 lines (99.4 %) and 598 of 605 branches (98.8 %) over the 71 runs of the CI list in Verilator (all but its checker-bound copy), the egress tests among them, all passing, and 29 of 29 cover points hit; lowest units `mem` branches 94.4 % and `stage` lines 98.9 %; 49 lines and branches excluded by 3 rules of `dv/coverage_exclusions.txt` (elaboration-time functions and one branch whose test is constant true). From the clean-clone two-core CI run of commit 11e1058 | `make coverage` |
| Mutants | every row killed or proved equivalent, at most 2 waived | 108 rows: 99 killed, 8 proved equivalent by eqy (M11, M46, M52, M54, M70, M92, M102, M109), 1 waived (M97, see Known issues), 0 failed, from the two-core CI run of commit 11e1058 | `make mutants` (in `.ci/run`) |
| Whole CI run (`.ci/run`), 8 cores | 45 minutes (the requirements aim at half an hour) | met: the CI run on eight cores at the landing of commit d8af527 passed in 32 minutes (1,896 s); its split by target is not on record. The CI variants have been shortened since (see the two-core row). Release 1.0 took 35 minutes (2,084 s) on eight cores | `.ci/run` |
| Whole CI run limited to 2 cores | 105 minutes | met: 102 minutes (6,095 s) from a clean clone of commit 11e1058 under `taskset -c 0,1` with an empty `HOME`, with nothing else running: lint 206 s, elab 7 s, test 1,404 s (72 passed), coverage 2,715 s (71 passed, the figures of the coverage row), formal 240 s (12 of 12 proved), mutants 1,523 s (the figures of the mutants row). An earlier run of commit 23037e6, beside other work and with longer CI variants, took 131 minutes. Release 1.0 took 96 minutes (5,771 s) | `.ci/run` under `taskset -c 0,1` |

The stage, parser engine and parse entry store rows come from one
`make synth` in a clean clone of commit 3481f4b (exit status 0, 3,470 s,
every step proved equal). The RTL of those units is unchanged since; the
packages have gained the egress types and constants, which they do not use.
The two rest-of-top rows come from the `pzl_top` and `pzl_egress_top` steps
of `make synth` run on commit eca6156, whose RTL differs from the current RTL
only in formatting and in assertions, which synthesis does not read
(`pzl_top` 195 s and its proof 379 s, `pzl_egress_top` 293 s and its proof
610 s, each at about 10.6 GB and its proof at 11.6 to 12.0 GB). The ternary
block alone ran with `make synth-unit U=pzl_ternary` on the RTL of release
1.0. The stateful ALU, meter and counter rows are from earlier runs of the
same RTL of those units, before the region was added to the packages.

Synthesis margins are the synthesis tool's own estimate of the layout. The
tool spends spare time on area, so a margin of a few picoseconds is what it
left after area recovery, not the depth of the logic. `make synth` runs its
units one at a time, because the stage and top builds take 8 to 11 GB and
their proofs 10 to 17 GB. The stage is built twice because stage 0 has no
dependency select at its entry.

`make regress` ran on the current RTL in parts, from clean clones of
commits 36b8bb9, 00bf622 and c9b7045, whose RTL and formal checkers are the
current ones: all 152 tests of the full list passed, with 41,700 s of
processor time in all (longest `top_sat_unclaimed_sva` at 1,504 s, largest
`top_reset_traffic_s2_sva` at 6.5 GB). Two runs needed a second go.
`top_reset_traffic_sva` was stopped by the kernel for want of memory while
eight of the largest runs shared the machine, and passed when run alone
(1,243 s, 5.8 GB). The exact-match benches `exact` and `exact_s2` failed in
the first part because the bench took the new `TERN_RANGE` offset as an
unused one; with the bench corrected they passed in the last part, beside
the ternary benches with their region phases for the reduced block. The
parts ran beside other work, so their wall times are not given.

On the current RTL, every test of `make regress` has passed: 162 of 162, in
parts (the 72 of the CI list in the CI runs above, then 50 and 40 more in
runs of lists given to `make regress`), with none failing.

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
from the reset port. Every row below was measured with the current port
budgets (minimum input delay 80 ps, minimum output delay -62 ps). The
rows of the control unit and both admission builds were laid out on the
current RTL (`make pnr-pzl_csr`, `make pnr-pzl_ingress` and
`make pnr-pzl_ingress_egress`, the last on commit eca6156, whose RTL differs
from the current RTL in formatting and assertions only); the control unit's
figures are those of the earlier run to the digit. Every other row comes from
one `make pnr` from a clean clone of commit 3481f4b (2,590 s on four cores,
exit status 0), and the RTL of those units is unchanged since. Slacks
are in ps, and the area includes the RAM macros.

| Unit | Size | Cells (synthesis / routed) | Area (um2) | Setup WC | Hold WC | Setup BC | Hold BC | Unrouted nets | DRC | Equivalence |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| Control unit (`pzl_csr`) | full | 5,981 / 10,533 | 1,088 | 312.5 | 25.7 | 439.2 | 6.6 | 0 | 0 | proved |
| Ingress admission (`pzl_ingress`) | full | 17,043 / 35,010 | 3,785 | 1,427.6 | 37.3 | 1,542.1 | 2.6 | 0 | 0 | proved |
| Egress admission (`pzl_ingress` with `DIRECTION` egress, laid out as `pzl_ingress_egress`) | full | 18,393 / 44,972 | 4,760 | 1,333.4 | 60.5 | 1,501.4 | 5.5 | 0 | 0 | proved |
| Gateway (`pzl_gateway`) | full | 26,140 / 34,172 | 2,927 | 1,190.3 | 27.1 | 1,706.8 | 8.1 | 0 | 0 | proved |
| Stage decode (`pzl_stage_decode`) | full | 4,833 / 23,245 | 2,190 | 844.5 | 47.0 | 1,116.3 | 5.1 | 0 | 0 | proved |
| Ternary block (`pzl_ternary`) | 16 of 256 entries | 26,953 / 54,053 | 6,129 | 1,458.3 | 55.4 | 1,835.4 | 5.7 | 0 | 0 | proved |
| Stateful ALU (`pzl_salu`) | full | 14,888 / 28,664 | 20,892 | 100.3 | 90.3 | 1,227.5 | 17.7 | 0 | 0 | proved |
| Meters (`pzl_meter`) | full | 9,794 / 19,863 | 11,271 | 367.6 | 75.6 | 1,391.0 | 10.6 | 0 | 0 | proved |
| Exact match (`pzl_exact`) | full | 11,029 / 40,555 | 60,266 | 499.4 | 100.4 | 1,086.5 | 16.0 | 0 | 0 | proved |
| Counters (`pzl_counter`) | full | 8,046 / 24,633 | 38,349 | 501.4 | 41.5 | 1,422.0 | 10.3 | 0 | 0 | proved |
| VLIW action unit (`pzl_vliw`) | 8 slots per container group | 31,173 / 42,514 | 3,926 | 471 | 50 | 1,632 | 14 | 0 | 0 | proved |
| Parser engine (`pzl_parser_engine`) | 16 entries, 1 extraction, 64 slice bytes | 36,431 / 126,572 | 13,831 | 616 | 66 | 1,449 | 4.6 | 0 | 0 | proved |
| Parse entry store (`pzl_parser_config`) | 16 of 256 entries | 27,005 / 47,223 | 5,152 | 270 | 43 | 412 | 6.5 | 0 | 0 | proved |
| Deparser (`pzl_deparser`) | 4 of 128 emit entries | 25,245 / 44,335 | 4,071 | 288 | 48 | 422 | 4.4 | 0 | 0 | proved |
| Digest (`pzl_digest`) | 2 of 8 types, 4 of 16 fields | 16,565 / 26,337 | 3,816 | 207 | 70 | 378 | 4.7 | 0 | 0 | proved |

Every unit meets every figure. Hold is repaired before routing on the
global route's wire estimate, which on some RAM pins is twice the routed
delay, so after detailed routing the route script extracts the wires, checks
hold at both corners and, only where it misses, repairs it on the routed
wires and routes the touched nets again (the exact match, 47 buffers on one
round). The counters' tiles are placed so that each pin edge has an M3 track
4 nm outside it and the nearest M5 track at least 7 nm outside
(`PZL_MACRO_M3_OUTSIDE`); at their 52.92 um column pitch the default placement
put alternate columns out of step with the M3 tracks, and the router then
left thousands of spacing violations at those edges. Most of the growth from the
synthesized to the routed cell count is hold buffers. The RAM units' clock
trees reach 83 to 258 ps at the fast corner, against the 46 ps tree behind
the 80 ps input budget, and hold carries the full 50 ps clock uncertainty, so
short paths are padded (hold buffers are 8,675 of the stateful ALU's 28,664
cells and 66,548 of the parser engine's 126,572). Pins use every track of M4
to M7 because each unit carries the PHV at its ports, and the stage decode,
which has about 24,000 pins and no registers, is placed at 2 percent
utilization so that its pins fit.

`make gate` runs the routed netlist of every unit above that routed, except
the stage decode, which has no bench of its own, under its own unit bench,
with the kit's cell models, no timing and every register unknown at the
start, plus a reset bench of the control unit. A unit laid out at reduced
sizes runs its bench at those sizes (the test plan lists what each reduced
bench leaves out). `make gate` ran on the netlists of the clean-clone
`make pnr` above (216 s). Twelve runs passed there; the exact match and
ternary benches failed because that clone's benches predate the region
register (the exact bench took offset 0x028 as unused, and the ternary
bench left the region ports open). With the current benches both netlists
pass under the same gate rule:

| Netlist | Result |
| --- | --- |
| Control unit | unit bench passes; the reset bench finds every control output known in each of the 200 clocks after reset |
| Ingress, gateway, meters, stateful ALU, exact match, ternary block (16 entries) | unit bench passes |
| Egress admission | the admission bench in its egress build passes: 10,338 packet records compared, 3,237 originals, 3,305 multicast copies, 3,249 mirror copies, 547 copies of kind 3, 666 bad headers (from a merge of the current benches with the egress netlist of eca6156) |
| Counters | 15,730 packets, 10,570 checks, 8,192 rows compared, 0 errors |
| Parse entry store (16 entries) | 22,892 packets, 4,620 of two passes, 600 entry commits under traffic, none torn |
| Deparser (4 emit entries) | 2,944 packets, 78,139 checks, 0 errors |
| VLIW (8 slots per group) | 3,665 inputs compared, 0 mismatches |
| Digest (2 types, 4 fields) | 1,500 records, 14,533 checks, 0 errors |
| Parser engine (16 entries, 1 extraction) | 2,279 packets, none of two passes |

`make gate-top` puts one stage's synthesized netlist in place of that stage's
RTL in a top-level test, with the rest of the block in RTL, from unknown state
through reset. With the netlist of stages 1 to 11 (1,268,374 cells) in
stage 2, which holds the IPv4 route table, `top_l2l3` passed: 3,000 packets
compared with no mismatch and every control output known in all 14,944 clocks
after reset (557 s on a loaded machine). An earlier run with the stateful
ALU's netlist in stage 0 passed as well (494 s, 2.3 GB). The whole block at
gate level, about 18 million cells, has not been simulated. That stage run was
on release 1.0; the rule now reaches the stages through the pipeline core and
has not been run again with a stage netlist, because the stage step of `make
synth` was not run again (the stage RTL is unchanged).

`make gate-top GATE_TOP=pzl_egress_top` puts the routed netlist of the
egress admission in place of that unit's RTL in the egress block and runs
`top_egress` (37,958 clocks: the intrinsic and copy checks, then the
20,000-header throughput target) from unknown state. It passed, with every
control output of the egress top known in all 37,958 clocks after reset
(116 s). The ingress admission's netlist in `top_l2l3` passed the same way
(its synthesized netlist, 14,944 clocks, 151 s).

## Known issues

This is release 1.1: the ingress block of release 1.0 and the egress block
built from the same units. Every feature of the requirements' first release
and the egress pipeline are in the RTL. On the current RTL every test of the
full `make regress` list has passed (162 of 162, in parts), `make lint elab
test coverage formal mutants` has passed from a clean clone on two cores
within its budget and on eight cores at the previous landing, and
`make synth`, `make pnr` and `make gate` have run on RTL that differs from
the current only where Measured results and Layout say; the stage netlist
in a top-level test ran on release 1.0 and not again.
No known data corruption or hang remains open, and no test is listed as
failing.

Targets not met: none of the figures in Measured results. The two-core CI
run meets 105 minutes with three minutes to spare, and the eight-core figure
was measured before the CI variants were shortened; the requirements aim the
run at half an hour, which the eight-core run of 32 minutes does not reach.

Checks that are partial:
- The ternary block is proved at 4 entries and the parser at 2 engines and
  2 entries, with a free value in place of the parser's extraction. Their
  full sizes, and the extraction, are checked in simulation only.
- The meter proof uses a symbolic token update, and the SALU proof takes a
  packet's new cells from the design, so neither proves the arithmetic; the
  unit benches check it. The exact-match proof limits keys to four values.
- The formal checkers of `dv/sva` run in every simulation of their unit
  benches and, in the CI list, in `top_l2l3_ci_sva`; every other top-level
  test carries them only in `make regress`.
- `TERN_RANGE.clipped` is checked at the top level only by the directed
  reads of `top_ternary_flip` and, in the full list, of `top_ternary_edges`.
  A probe of faults applied to copies of the region lines found that
  `top_random_program_s1` misses a clipped bit taken from the active bank or
  one unit off at the end, which the directed list of `top_ternary_flip`
  kills. Two probe faults survived every test and are equivalent in
  behaviour: the reset value of the region mask register, which is reloaded
  in every clock before any lookup can use it, and a mask taken from the
  region one clock later, which differs only where the block's own input
  rule (checked by `a_region_current`) forbids a region change.
- Mutant M97 is waived. It widens the reset loop of the stage-bus taps to a
  tap that does not exist. With every submodule of the stage as a black box,
  both copies elaborate to the same netlist, but eqy gives no answer on the
  stage within a run's time and memory. M30 is killed by the assertion of
  the extra byte slot that the fault builds and is no longer waived. M11,
  M46, M52, M54, M70 and M92 are proved equal by eqy in every run. M26, M36,
  M51 and M52, which had left the table with their lines, are back on the
  lines that now do their jobs, and M37's fault is row M93 (see the test
  plan's Mutants section). No rows were drawn for the stage index as a strap
  input or for the reduced-size parameters of the parser, deparser, digest
  and VLIW.
- `top_random_program` builds each of its thirteen required results into the
  program it draws and confirms them on the planning model before loading,
  drawing again if one is missing, and sends 10 % of packets along flows
  that reach a goal. Control operations under traffic, timestamps and SALU
  values can still take a flow off its planned path, so each goal is likely,
  not certain, within a run; the end-of-test check still fails a run that
  misses one.
- In Verilator the end-of-test comparison of the stateful RAMs reads a copy
  that each RAM refreshes one clock after every write to a row, so a fault
  that changes a row without a write is seen there only through the control
  port reads; the simulator compares the arrays themselves.
- Gate level covers each routed unit at its layout size, with the reduced
  benches leaving out what the test plan lists, and one stage netlist in a
  top-level test. The parser engine's gate run had no packet of two passes.
  The whole block at gate level, about 18 million cells, has not run.
- `top_egress` checks the stateful ALU outputs and meter colours of the
  egress only against the reference model (its second monitor, which uses no
  model, checks the intrinsic bytes, the meter time, `drop`, the copy
  handling and the metadata fields). Its targets are measured in deep mode,
  so the egress latency in shallow mode (136) is not measured, and in its
  mixed phase the transmit side never runs out of credits.
- `top_system` loads a ternary and an exact table in each block and changes
  table entries under traffic, about one change in 15 packets, six or seven
  in its CI run; that each kind of change happens at least once rests on its
  fixed seed. It writes no ternary entry under traffic, drops no digest
  record, applies no reset, and checks the egress copies of bad headers by
  their metadata and user words only.
- No mutant row lies on a line that only an egress top-level test reaches:
  the egress top and the control unit's `ID` parameter hold no line that the
  draw script's operators change. M109 (the ingress top's tie-off of the
  egress fields) is proved equal by eqy on the whole top with its large
  units as black boxes, which takes about five minutes of `make mutants`.
- Coverage counts Verilator's line points, which cover procedural code only,
  and Verilator 5.052 counts no case arm or branch whose only statement is a
  `return` in a function, so such arms show as holes.

Weaknesses and limits:
- The input budget covers the control unit's 46 ps clock tree, but the RAM
  units' trees reach 83 to 258 ps at the fast corner and hold carries the
  full 50 ps uncertainty, so their short paths are still padded with hold
  buffers (the parser engine meets hold with 66,548 of them, about half its
  cells). The digest's largest RAM pin hold time is 50 ps, beyond the 14 ps
  that the output budget assumes; this matters only where another unit's
  port feeds such a pin directly.
- Thin synthesis margins: the meter alone has 1 ps on its refill path, the
  parse entry store 2 ps, stages 1 to 11 9 ps inside a stateful ALU, and the
  rest of the ingress top 5.4 ps and of the egress top 0.6 ps, both from a
  parser engine output that synthesis takes to arrive at 0.4 of the period
  (it leaves a register at about 192 ps) into the parser's tail register.
- The ingress build of the admission synthesizes to 17,043 cells where
  release 1.0 gave 17,041, because its record is now formed through the
  shared part of both directions. Its routed netlist is proved equal to the
  current RTL, and the rest of the ingress top gives the same cell and
  register counts as before.
- The stage-to-stage figure uses no placed wires; the 200 ps allowance
  stands for them.
- A packet sees one bank's whole ternary table because a bank is written
  only as the shadow bank and a flip is held until packets ahead of its
  marker have left. The stage asserts the key length against the region
  between the key and the compare clocks (`a_region_chained`), but no
  assertion states that a packet's banked settings stay unchanged while it
  is in the stage; the scoreboards of `top_ternary_flip` and the random
  program are what would see a breach.
- The scoreboard places a flip among the headers by the clock of its `CMD`
  write response at the ports, but still takes the order of headers and
  other control slots from the parser's input inside the block. A flip slot
  in the wrong clock shows only where a header is accepted next to it, which
  `top_ternary_flip` gives every flip and the random program requires of at
  least one flip a run. With its number of rewrites set to 0 (the default is
  6), one `TERN_RANGE` read of `top_ternary_flip` can fall while a flip is
  pending, where the specification allows either shadow bank.
- The region edges (an unchained region at entry 255 of count 1, regions of
  1 to 3 units, chained regions ending at pair 127 or starting at 128, a key
  length switched between chained and unchained under one `TERN_RANGE`, key
  lengths of 41 to 63 under a region) carry traffic at the top level only in
  `top_ternary_edges`, which is in the full list only.
- The ternary block's region select (a multiplexer on the lookup's bank for
  each of the 256 entries and an AND into the match vector) sits in the
  encoder's first clock. It is synthesized at full size but laid out only at
  16 entries.
- Synthesis warns that the reads of `i_flip_mask` and of the staging words
  in the control unit can pass the end of their arrays. Both indices are
  guarded (a stage number past the last one is never decoded as a stage, and
  the staging read index is set to 0 outside the staging words), but the
  tool does not follow the guards.
- Under heavy memory pressure the simulator can restart a run from the
  beginning in a slower mode; the run still passes but can take five times
  its processor time (details in `tools/README.rst`).
- A refused parse-depth change or a bad command cannot meet an error-counter
  clear in the same clock at the ports or in the control unit's bench: both
  are raised in the clock of their own write, and the slave takes one write
  at a time.
- In `make synth` the parser engine is proved at its default parameter only.
- The top-level scoreboard checks digests as an in-order subsequence and by
  their counters; which records the limiter drops is checked clock by clock
  only in the digest unit bench.
- A ring transaction has no time-out; the ring is a closed loop of registers.
- `PKT_IN` and `PKT_OUT` wrap in the control unit's bench, which presets
  them near their largest value; at gate level that bench cannot preset them
  and skips the check.
- `top_random_program` does not change parser, emit or digest registers
  under traffic; `top_spec_timing` checks the clock from which each of them
  takes effect.
- `top_reset_traffic` resets once in mid-traffic per seed, then during and
  just after initialization; the full register and table check runs after
  the last of the three. Its CI variant reads one stage drawn at random in
  full and samples the others (the test plan gives the rules), and
  `top_errors_ci` sends the unclaimed commands of the even tables to stage 0
  and of the odd ones to stage 11; the CI variants of the random program
  load a quarter of the ternary entries and action-data rows drawn, with the
  first of each kind of entry; the full tests in `make regress` do the whole
  of each.
- In a netlist started from unknown values, the SALU's `o_pred` can be
  unknown before the first reset.
- After an interrupted top-level Verilator build its folder must be removed,
  because the hierarchical build then finds its verilation up to date and
  looks for a make file that was never written.
- The reference model and the tests take field layouts from the RTL
  packages. The `layout` bench checks the packages and the register header
  against every number the specification gives (874 items), so the tests'
  layouts rest on that bench.
- The top-level scoreboard steps the reference model from the parser's input
  slot inside the block, not from the ports alone. Because it matches digest
  records as an in-order subsequence, one wrong record makes every later
  record report as a mismatch. Only `top_digest_head` checks that the bytes
  above `tkeep` on a record's last beat are zero.
- The pipeline core takes the direction and the control unit's `ID` as two
  parameters that the two tops set in agreement; nothing checks that they
  agree. The TM's kind of copy travels as a bare two-bit field in
  `tm_deq_t` and at the egress header port rather than as the package's
  enumeration, and in the admission unit a few `_W` names (`TS_LO_W` and
  others) give a container's index among the 32-bit containers, not a width.

Behaviour that the specification states and a user may not expect:
- A stage disabled in a packet's bank does not evaluate its gateway, so a
  packet whose next-table value names that stage runs no later table.
- During initialization `CMD_STATUS.busy` reads 0 while writes to `CMD`,
  `CMD_ADDR` and the staging registers are held, and a held write stalls
  every later write until `init_done` is set.
- Parse depth is a global mode. In the reset (shallow) mode a header that
  needs more than 8 transitions ends with `DEPTH`; in deep mode such a
  header re-enters once and every packet takes 20 more clocks. The mode
  changes only while the pipeline is idle.
- `PARSER_CFG` applies from headers accepted 17 clocks before its write's
  response, while `EMIT` and the digest `FIELD` registers apply to packets
  leaving from 6 or 7 clocks after it, so a packet can be parsed under the
  old setting and emitted under the new one. Neither is banked; a
  consistent change needs the ingress disabled and `STATUS.idle`.
- `PKT_IN` and `PKT_OUT` are 32 bits with no read-and-clear, so at full rate
  they wrap about every 12 s.
- A posted write's unclaimed status arrives when its slot returns, *L* - 6
  clocks after it entered, so after back-to-back commands software cannot
  tell which was unclaimed without waiting for the slot.
- After a write of `CTRL.enable` = 0, a header can still be accepted in the
  first clock of the write's response.
- A reset cuts a digest record being sent, without `tlast`.
- `RATE` and `BURST` apply one clock after the write's response; every other
  ring register has its new value before it.
- An unchained ternary region always holds at least one entry, so a bank
  that must see no ternary entry uses match kind exact or keyless, or a
  region of invalid entries. A chained region that starts past the last
  pair is empty.
- `TERN_RANGE.clipped` is computed when it is read, from the shadow bank's
  range and key length, so a later `TERN_KEY` write can change it.
- Ternary entries are shared by both banks, so an entry write inside the
  active region takes effect for traffic at once, in stream order.
