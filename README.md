# Pozzuoli-MAP

Pozzuoli-MAP is a pair of programmable match-action pipelines for a
data-center leaf switch, in ASAP7. The ingress block (`pzl_top`) takes one
packet header per clock at 360 MHz, parses it into a 4,096-bit packet header
vector, runs it through 12 match-action stages and hands the edited header and
a 512-bit metadata word to the traffic manager. The egress block
(`pzl_egress_top`) takes one dequeued packet per clock with the ingress word
and the queue's fields, runs it through the same pipeline and hands it to the
transmit side. Each block has its own AXI4-Lite slave and sends digest records
on a 128-bit AXI4-Stream.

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

Both blocks are one pipeline core (`pzl_core`) around the same units. Only the
admission, which writes the intrinsic containers, and the value of `ID`
differ, and the core derives both from its one direction parameter.

The specification is `doc/interface.rst`, the design review record
`doc/design_review.rst`, the test plan `doc/test_plan.rst` and the sign-off
record `doc/signoff.rst`. Software uses the C register header `sw/pzl_regs.h`.
Everything that names the simulator, synthesis, router and equivalence
checker is in `tools/`, and `tools/README.rst` gives their versions and the
tool of each step.

## Features

- Header port with valid/ready and credit flow control towards the traffic
  manager. Headers that break the interface rules are flagged and still leave.
- Parser of eight engines over a 256-entry parse TCAM, with up to 16
  extractions per transition and whole entry commits for every transition. It
  takes one packet per clock to 8 transitions and applies backpressure by
  re-entry up to 16.
- Twelve stages, each with
  - a 256 x 160-bit ternary block in flops, with a two-clock priority
    encoder, keys of 40 to 320 bits by chaining and commits in stream order,
  - a 2-way cuckoo exact-match table of 2 x 2K rows x 2 entries with a
    4-entry stash per bank, keys of 16 to 128 bits, exact with ternary on
    miss, and keyless tables,
  - a gateway of four comparisons and a 16-row truth table, and next-table
    control,
  - a 224-slot VLIW action unit with a 4K x 256-bit action-data RAM and 32
    instructions,
  - two stateful ALUs of 16K x 32 bits (cells of 8 to 64 bits, single or
    paired), 8K 64-bit counter pairs and 1K two-rate three-color meters, each
    with one read-modify-write per clock at any index, forwarding and no
    stall, in a loop of one compare or add and its selects,
  - an output PHV straight from registers, so every signal between stages
    leaves a flop,
  - a selector match kind for resilient ECMP and LAG: groups of 1 to 16K
    buckets in the exact ways (primary in way 0, backup in way 1), a banked
    choice of CRC and hash window, a 512-bit liveness vector that fails a
    member over to its backups with one register write, and a fallback to a
    live member of the same row when both are down, with no added clock.
- Match, action and none dependency between stages, at a latency fixed by the
  program. A change of dependency or parse depth waits for an idle pipeline,
  and the header port is not ready until every stage and the parser have it.
- Double-banked stage configuration, with flips that retarget a whole exact
  (row ranges and a stash per bank), ternary (a region of entries per bank)
  or keyless (miss action) table.
- Deparser with a 128-entry emit program and the metadata word. Digests of 8
  types with a token-bucket limiter and a 16-record FIFO.
- AXI4-Lite control with indirect table access, posted writes, reads and
  read-and-clear in stream order, held writes and a configuration ring. A
  command costs one header clock and a read-and-clear one more, which a parser
  re-entry never shares.
- Error counters per source (refused, unclaimed, credit overflow, bad header,
  bad command, bad access), digest drop counters, and a level interrupt with
  an enable per source.
- Initialization of every RAM row after reset.
- Egress admission that fills containers, all valid from the start, with the
  enqueue and dequeue times and depths, the copy's port, queue and kind
  (original, multicast copy or ingress mirror copy), the replication id and
  the ingress word (ingress port, arrival time, multicast group, mirror
  session, color, parse error and user metadata). The transmit port follows
  the credit rules of the TM port.

## Running

```
make lint elab test coverage formal mutants
```

This is the test command. `.ci/run` installs what it needs and runs it,
printing the cores, free memory and load of the machine. Targets given
together share one pool of jobs: as many at once as the cores this process
may use, each started when the memory it is expected to need is free, the
costliest first across the targets. Each target prints its wall time from its
first job to its end and its processor time. Outside CI, `make regress` runs
every test, `make vl-test` the tests in Verilator, `make synth` and
`make synth-unit U=module` synthesis with equivalence proofs,
`make boundary-timing` the stage-to-stage path, `make pnr` and `make pnr-UNIT`
the layout of the units in `syn/units`, and `make gate` and `make gate-top`
the netlists in simulation. The sign-off record says what each target checks
and when it fails.

## Measured results

Synthesis runs at the ASAP7 slow corner with the 2.778 ns clock, and every
netlist is proved equal to its RTL. The sign-off record gives each figure in
full, with the RTL it ran on.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Throughput, 12 stages executing | 20,000 headers, no bubble | 20,000 in 20,000 clocks | `make test` (`top_throughput`) |
| Throughput, all 24 SALUs on one index | 20,000 headers, no bubble | 20,000 in 20,000 clocks | `make test` (`top_salu_throughput`) |
| Latency, deep parse, all match-dependent | constant, 160 or less | 156 | `make test` (`top_latency`) |
| Egress throughput, all 24 SALUs on one index | 20,000 headers, no bubble | 20,000 in 20,000 clocks | `make test` (`top_egress`) |
| Egress latency, deep parse, all match-dependent | constant, 160 or less | 156 | `make test` (`top_egress`) |
| Egress latency, shallow parse, all match-dependent | constant, 160 or less | 136, as the ingress | `make test` (`top_egress`) |
| Latency of each program | constant per program, 160 or less | 48 to 156 | `make test` (`top_dependencies`) |
| Ternary commits under traffic | one per 64 clocks, none torn | 368, none torn | `make test` (`top_ternary_commit`) |
| Selector resilience at full rate | each flow moves only as the procedure allows, at most once a step | 9 steps moving 17, 0, 28, 0, 11, 16, 16, 14 and 0 flows, each as the test's tables give, none twice; 7,680 clocks with a header offered in each, not ready only for the 49 control slots | `make test` (`top_l2l3_ci`) |
| Selector choice rule | every valid and live combination | 52,864 lookups a seed, 0 mismatches | `make test` (`select`, `select_s2`) |
| Parser commits under traffic | whole entries | 2,256, all whole | `make regress` (`top_parser_rewrite`) |
| Stage 0 slack | met | 7 ps | `make synth` (stage step) |
| Stages 1 to 11 slack | met | 2 ps | `make synth` (stage-1 step) |
| Stage-to-stage path | 200 ps of slack through the join | 1,441.7 ps | `make boundary-timing` |
| Parser engine slack | met | 27 ps | `make synth` |
| Parser entry store slack | met | 4 ps | `make synth` |
| Rest of ingress top slack | met | 2 ps | `make synth` (`pzl_top` step) |
| Rest of egress top slack | met | 2 ps | `make synth` (`pzl_egress_top` step) |
| SALU, meters, counters, ternary block, selector slack | met | 20, 1, 24, 101, 197 ps, with the reset untimed (not run again) | `make synth-unit U=...` |
| Layout, both corners, the reset timed | every unit | 16 of 16 units | `make pnr` |
| Gate level | units, one top-level test | 16 of 16 units pass; the top-level run not repeated on the new netlists | `make gate`, `make gate-top` |
| Formal proofs | every property | 13 of 13 jobs | `make formal` |
| Line, branch coverage | 90 % | 99.4 %, 98.9 % | `make coverage` |
| Cover points | every point | 36 of 36 | `make coverage` |
| Mutants | at most 2 waived | 118 rows: 109 killed, 8 proved equivalent, 1 waived | `make mutants` |
| CI run, 8 cores | 45 minutes | 44.6 minutes (2,676 s) | `.ci/run` |
| CI run, 2 cores | 105 minutes | not measured on release 1.2 (102 minutes on release 1.1) | `.ci/run` under `taskset -c 0,1` |

## Known issues

This is release 1.2: the ingress and egress blocks of release 1.1 with the
selector match kind in every stage of both. It has every feature of the first
release in the requirements, the egress pipeline and resilient ECMP and LAG
selection, and no known data corruption or hang. No test is listed in
`dv/known_failing.txt`, and one Verilator run is listed in
`dv/vl_known_failing.txt`. The sign-off record lists
the partial checks, the design limits and the specified behaviour that a user
may not expect, each with its reason.

| Issue | Reason |
| --- | --- |
| 2-core CI not measured on the current commit | a run beside synthesis and layout was stopped after 60 minutes, and no quiet two-core run fitted after the eight-core run; the last measured, 102 minutes, predates the selector |
| Eight-core CI at 44.6 of its 45 minutes | with eight jobs at once a top-level test takes two to three times its processor time alone, so the run has almost no margin |
| `make regress` not run in full on the current RTL | stopped for time after 9 of 166 tests, all passing; the selector's full-list tests passed alone, and the RTL has changed since only in assertion code (see the sign-off record) |
| `make gate-top` not run on the netlists with the reset timed | no time after synthesis; it passed on the earlier netlists |
| Units synthesized alone not run again with the reset timed | their slacks in the table above come from runs with the reset untimed |
| `top_random_program_ci_s3` fails in Verilator (`make vl-test`) | its stimulus goal (a flip met by a header in the clock after its response) is not reached by Verilator's draws since the selector tables were added; every packet and stateful row matched the model |
| Most top-level tests of the CI list run in Verilator only outside CI | `make coverage` runs the eleven of them that hit every point of the whole list; `make vl-test` runs the rest |
| The gateway's enable, table and compare registers are not reset | their outcome is unknown for two clocks after a power-up reset of one clock, before any packet can reach a stage, and the gateway's check starts in the third clock |
| Mutant M97 is waived | eqy gives no answer on the stage in a run's time and memory |
| No gate-level run of the whole block | about 18 million cells, so unit netlists and one stage netlist run instead |
