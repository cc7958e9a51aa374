=========
Test plan
=========

Verification rests on one transaction-level reference model
(``dv/model/pzl_model_pkg.sv``), written from ``doc/interface.rst``, and a
module-based top-level testbench (``dv/tb``) that compares every output of the
block with it. The hardest units also have benches of their own, each with an
expected model written from the specification. Every test prints ``PASS`` only
when all of its planned checks ran and passed, stops on a cycle watchdog, and
runs with the RTL assertions on. ``make test`` runs the list in
``dv/tests.mk``.

Top-level testbench
===================

The header source, traffic manager, AXI4-Lite master and digest sink are bus
models with tasks. A monitor on the stream that enters the parser gives the
order in which control slots, flip markers and headers reach the pipeline, and
the model is stepped in that order. Header contents come from the header
source's own record. The scoreboard checks each packet's edited header, length
and metadata field by field, exactly once and in order, and measures its
latency. Digest records must form an in-order subsequence of the model's
records, and ``SENT``, ``DROP_TOKEN`` and ``DROP_FULL`` must add up to the
model's count. Programs are loaded through AXI4-Lite only.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``top_l2l3``
     - L2/L3 program with exact tables in several stages: MAC lookup, IPv4 and
       IPv6 host routes, TTL decrement, MAC rewrite from action data, drop;
       3,000 packets with digests under random ``tready``
   * - ``top_deep_parse``
     - deep mode with stacks that need the second pass, DEPTH errors,
       latency 156
   * - ``top_short``
     - packets shorter than an extracted field or an advance
   * - ``top_parse_errors``
     - TCAM miss, SHORT and DEPTH
   * - ``top_hdr_violation``
     - byte count 0, above 256 and above the length; error bit, interrupt,
       write one to clear
   * - ``top_tm_backpressure``
     - credits withheld and returned; no packet beyond the credits granted
   * - ``top_table_update``
     - entry writes, cuckoo moves and removals under traffic
   * - ``top_reads``
     - a read of every built table kind, read-and-clear, unclaimed commands,
       SLVERR cases, a refused depth change
   * - ``top_reset``, ``top_reset_2state``
     - reset in mid-traffic with the TM model left running, outputs low in
       reset, an access on each port in the first clock after reset
   * - ``top_flip``
     - flips under traffic followed at once by shadow writes; every packet
       all old or all new
   * - ``top_throughput``
     - 20,000 back-to-back headers through 12 executing stages; stalls and
       bubbles counted, both must be zero
   * - ``top_latency``
     - deep parse and all stages match-dependent; latency constant and at
       most 160
   * - ``top_cases``
     - the packet files in ``dv/tests/cases`` through the library program

Unit benches
============

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``ingress``
     - credits at zero and full, overflow, arbitration (claim, control,
       header), the idle clock behind a read-and-clear, ready registered,
       intrinsic metadata, meter time with timestamps out of order and
       wrapping, bad headers, reset
   * - ``csr``
     - every AXI4-Lite response, one write per two clocks, held commands and
       staging, held ring writes during a flip, refused changes, the
       initialization sequence, reset in mid-transaction
   * - ``parser``
     - the parse graph of Ethernet, VLANs, MPLS, IPv4 with options, IPv6,
       TCP, UDP and a loop; every error; deep and shallow packets at every
       spacing with exact latency and order
   * - ``exact``
     - cuckoo inserts to 89 % fill, lookups during moves, stash in both banks
       across flips, reads and read-and-clear under traffic, initialization
   * - ``vliw``
     - every operation, width, operand source and predicate
   * - ``deparser``
     - header combinations, added and removed headers, truncation, the
       metadata word, control slots returned
   * - ``digest``
     - all types, the token bucket clock by clock, FIFO full, random
       ``tready``
   * - ``mem_*``
     - the RAM wrappers in the flop and macro builds against an array model
   * - ``model``
     - the reference model against hand-computed values

Mutants
=======

``dv/mutants/mutants.tsv`` holds 30 deliberate test bugs, one-line faults drawn
with ``shuf`` across the units by ``dv/mutants/draw.py``. Each row names the
test that must catch it. ``make mutants`` applies each to a copy of the tree
and runs that test. A build error or a wall-clock time-out is not a kill.
Waived rows are in ``dv/mutants/waived.tsv`` with their reasons.

Planned tests for features not built
====================================

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - Planned test
   * - ternary match
     - one chained entry committed per 64 clocks under full traffic to entries
       that traffic hits, every packet old or new; a chained entry with one
       half matching; lowest valid index wins
   * - stateful ALUs
     - alternating index pairs at distances 1 to 3; every SALU on one index
       every clock in the throughput test; a control write to a cell under
       update; final cells equal to in-order updates
   * - meters
     - meter bench at every forwarding distance up to the read-to-write
       distance; profile writes at every distance; out-of-order timestamps;
       color seen first by the next stage
   * - counters
     - counter state after cuckoo moves follows the key
   * - action and none dependencies
     - latency per program and all-old-or-all-new checks under each setting
