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
  re-entry up to 16.
- Twelve stages with a 2-way cuckoo exact-match table (2 x 2K rows x 2
  entries, 4-entry stash per bank), keys of 16 to 128 bits, keyless tables,
  next-table control, and a 224-slot VLIW action unit fed by a 4K x 256-bit
  action-data RAM and 32 instructions.
- Double-banked stage configuration with flips that retarget a whole table.
- Deparser with a 128-entry emit program and the metadata word; digests of 8
  types with a token-bucket limiter and a 16-record FIFO.
- AXI4-Lite control port with indirect table access, posted writes, reads and
  read-and-clear in stream order, held writes, and a configuration ring.
- Initialization of every RAM row after reset.

The ternary block, gateway, stateful ALUs, counters, meters and the action and
none dependency settings are specified but not built (see Known issues).

## Running

```
make lint elab test mutants
```

This is the test command, and `.ci/run` calls it. `make lint` runs Verilator
(`-Wall`) and slang on the simulation build and on the synthesis build, in
which the RAM wrappers use the ASAP7 macros; the waivers and their reasons are
in `rtl/lint_waivers.vlt`. `make elab` checks that the design elaborates
without latches, combinational loops, or undriven or multiply driven nets.
`make test` runs every test in `dv/tests.mk` in the simulator, one process per
core, and ends with a line `N passed, M failed`. Tests listed in
`dv/known_failing.txt` run and are reported, but do not fail the target.
`make mutants` runs the mutant table. `make synth` synthesizes the stage, the
parser engine and entry store, and the rest of the top at the ASAP7 slow
corner and proves each netlist equal to its RTL. `make help` lists all
targets. The commands of the simulator, synthesis, router and equivalence
checker are in `tools/` (see `tools/README.rst`).

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Back-to-back headers, 12 stages executing | 20,000 with no bubble | 20,000 in 20,000 clocks, 0 stalls, 0 bubbles | `make test` (`top_throughput`) |
| Latency, deep parse, all stages match-dependent | constant, 160 or less | 156 for every packet | `make test` (`top_latency`) |
| Latency, shallow parse | constant | 136 for every packet | `make test` (`top_l2l3`) |
| Stage at 2.778 ns, slow corner | met | met with 60 ps by the layout estimate; 678,567 cells, 54,523 registers | `make synth` |
| Parser engine at 2.778 ns, slow corner | met | met with 8 ps by the layout estimate; 279,495 cells | `make synth` |
| Parser entry store | met | met with 2 ps by the layout estimate; 377,354 cells | `make synth` |
| Rest of the top (stages and parser units as black boxes) | met | met with 9 ps by the layout estimate; 1,060,132 cells | `make synth` |
| Netlists equal to RTL | all | all four proved equal | `make synth` |
| Mutants | 30 killed, at most 2 waived | 28 killed, 2 waived as equivalent | `make mutants` |

The synthesis margins are the synthesis tool's own estimate of the layout. The
latest paths are the VLIW subtract and add in the stage, the lookahead select
and compare in the parser engine, and the parser's last engine into its tail
register in the rest of the top. The
design has not been placed and routed, and no timing after layout exists.

## Known issues

- Not built: the ternary block with its priority encoder and chaining, the
  gateway, the stateful ALUs, counters and meters, and the action and none
  dependency settings. Ternary lookups miss, and the predicate bits of the
  gateway and SALUs read zero.
- Not measurable until those are built: the throughput target with every
  stateful ALU hitting one index every clock, and the target of one ternary
  entry committed per 64 clocks under full traffic.
- `make pnr` has not been run. `make coverage` and `make formal` are not in CI
  and have not been run: the Verilator build of the top-level testbench takes
  about 18 minutes, and `make coverage` builds each test apart; no formal
  properties are written yet.
- The top-level tests `l2l3`, `throughput`, `reset`, `flip`, `table_update`,
  `deep_parse`, `reads`, `latency` and `short` have each passed once in a
  Verilator build of the testbench (seed 1, built by hand with `-O0`); CI runs
  the top-level tests in the team's simulator only.
- In `make synth` the parser engine is synthesized and proved at its default
  parameter; engine 0, which applies no extractions, is proved only as part of
  the top at its pins.
- Timing margins before layout are thin in the VLIW adder paths and the parser
  engine, and the action-data RAM write data drives 30 macro pins from one
  cell until the router buffers it.
- The parser is large (about 2.5 million cells): every engine carries the
  slice and the PHV, and the one-pass delay line is flops.
- The top-level scoreboard checks digests as an in-order subsequence and by
  their counters; which records the limiter drops is checked clock by clock
  only in the digest unit bench.
- A ring transaction has no time-out; the ring is a closed loop of registers,
  so one cannot be lost short of a fault.
- Not exercised: the `REFUSED` counter at saturation, credit overflow at the
  top level, a refused `DEPENDENCY` write at the top level, and parser entry
  writes under traffic at the top level.
