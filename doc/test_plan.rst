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
   * - ``top_ternary``
     - ternary tables in eight stages with key lengths 0 to 40 bytes, chained
       and unchained, overlapping entries (lowest index wins), invalid
       entries, chained entries with one half matching, ``next_en``, kind 2,
       entry and pair reads
   * - ``top_ternary_commit``
     - at least 200 ternary commits under full traffic through 12 stages,
       chained and unchained, to entries that traffic hits; torn lookups and
       the commit rate counted, any torn lookup or a rate below one per 64
       clocks fails
   * - ``top_gateway``
     - every comparison kind with masks, constants, containers and valid
       bits, all four outcomes, skips that would have written containers and
       counters
   * - ``top_dependencies``
     - every pair of dependency settings, all-match, all-action, all-none,
       mixed and random programs with random enabled subsets and next-table
       paths; latency of every packet against the formula, the shortest and
       longest printed
   * - ``top_dep_refused``
     - ``DEPENDENCY`` writes under traffic refused, the old settings still in
       force, the same writes accepted at idle
   * - ``top_salu_throughput``
     - 20,000 back-to-back packets through 12 stages with all 24 SALUs on one
       index every clock; stalls and bubbles counted, both must be zero
   * - ``top_salu_distances``
     - alternating index pairs at distances 1 to 4, same-row cells of mixed
       widths, single and paired
   * - ``top_salu_ctrl_race``
     - control writes, reads and read-and-clears of a row that traffic
       updates every clock
   * - ``top_counters_meters``
     - counters and meters in several stages under full traffic, blind and
       aware, the color of every packet, counter read-and-clear with no count
       lost or doubled
   * - ``top_stateful_idle``
     - stages that do not run (disabled, skipped, jumped over) change no row
   * - ``top_random_program``
     - random programs with every feature active, control operations of
       every kind under traffic, TM and digest backpressure, four seeds
   * - ``top_errors``
     - every error source at the top level: addresses past the end of every
       table in three stages, bad ops, tables and stages, holes of every
       unit's register map, writes to every read-only register, partial
       strobes, credit overflow, bad headers; status bits, counters,
       ``ERR_CLEAR``, ``o_irq`` per source with its enable, an error in the
       clock of its clear, ``BAD_ACCESS`` saturation
   * - ``top_reset_traffic``
     - a random program with every feature on, reset in mid-traffic with
       commands, reads, a flip and a ternary commit in flight, again during
       initialization and after it; accesses and a header in the first clock
       after reset; every register in both banks and sampled rows of every
       table back at their reset values; a new program checked after it;
       two seeds
   * - ``top_parser_rewrite``
     - parse entries committed and ``EMIT`` entries written under back-to-back
       traffic in shallow and deep mode, over 1,100 commits a seed; every
       packet must equal the model with whole old or whole new entries, both
       versions must be seen, and the change must show within 20 clocks of
       the write's answer; two seeds

Every stateful top-level test ends by comparing all SALU, counter and meter
rows of every stage through the RAM models with the model, and by reading the
rows that the model marks as touched through AXI4-Lite.

Unit benches
============

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``ingress``
     - credits at zero and full, overflow, arbitration (claim, control,
       header), one header clock per control slot after initialization and
       back-to-back initialization slots, the idle clock behind a
       read-and-clear, ready registered,
       intrinsic metadata, meter time with timestamps out of order and
       wrapping, bad headers, reset
   * - ``csr``
     - every AXI4-Lite response, one write per two clocks, held commands and
       staging, held ring writes during a flip, refused changes, the
       initialization sequence, reset in mid-transaction, every error bit and
       counter with saturation, ``ERR_CLEAR`` and same-clock clears
   * - ``parser``
     - the parse graph of Ethernet, VLANs, MPLS, IPv4 with options, IPv6,
       TCP, UDP and a loop; every error; deep and shallow packets at every
       spacing with exact latency and order; an entry rewritten 300 times
       under back-to-back traffic, every packet checked against one whole
       version
   * - ``exact``
     - cuckoo inserts to 89 % fill, lookups during moves, stash in both banks
       across flips, reads and read-and-clear under traffic, initialization
   * - ``ternary``
     - all 256 indices, several matches (lowest valid wins), invalid entries,
       key lengths 5, 20, 21 and 40 bytes, chained entries with one half
       matching, entry and pair writes, reads and read-and-clears beside
       lookups every clock
   * - ``salu``
     - every cell width single and paired, every comparator, condition,
       update op and output, alternating rows at distances 1 to 5, the same
       row every clock, control accesses 1 to 4 clocks from packet updates,
       every row compared at the end
   * - ``meter``
     - RFC 2698 blind and aware at both bucket boundaries, the elapsed-time
       limit and wrap, the same meter every clock and alternating meters up
       to distance 7, profile writes, reads and read-and-clears 1 to 6 clocks
       from packets
   * - ``counter``
     - the same pair every clock, alternating pairs, read-and-clear under
       updates, 64-bit wrap
   * - ``gateway``
     - every comparison op, masks, constants and containers, selects above
       223, valid bits, all 16 rows and four outcomes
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

Coverage
========

``make coverage`` runs every test of ``dv/tests.mk`` in Verilator with line
and branch coverage of ``rtl/`` and the cover points below, merges the runs,
and prints line and branch coverage per file, per unit (folder of ``rtl/``)
and in total. It fails if either total is below 90 %, if a cover point of
this section is never hit or is missing from the data, or if a test fails
that is not listed in ``dv/known_failing.txt`` or
``dv/vl_known_failing.txt``. The simulation models of the RAM macros are left
out of the figures. Every exclusion is a line range, or one branch arm on it,
in ``dv/coverage_exclusions.txt`` with its reason, and only code that no legal
stimulus reaches is excluded. An excluded point that a test hits fails the
report. A line or branch point counts as hit when any
instance in any test hit it.

The cover points are concurrent ``cover property`` statements in
``dv/cover``, bound into the units of the top-level testbench, so their hits
come from the top-level tests only. Each is counted over all instances of
its unit.

.. list-table::
   :header-rows: 1
   :widths: 34 16 50

   * - Cover point
     - Unit
     - Event
   * - ``c_ingress_back_to_back_64``
     - ingress
     - 64 headers accepted in 64 consecutive clocks
   * - ``c_ingress_no_credit``
     - ingress
     - a header waits with no credit left
   * - ``c_ingress_header_and_command``
     - ingress
     - a header and a control request offered in the same clock
   * - ``c_parser_short``
     - parser
     - a packet shorter than an extracted field or advance (``SHORT``)
   * - ``c_parser_depth``
     - parser
     - a parse that runs out of transitions (``DEPTH``)
   * - ``c_parser_tcam_miss``
     - parser
     - a state and lookahead that no parse entry matches
   * - ``c_parser_second_pass``
     - parser
     - a deep packet re-entering the engines
   * - ``c_stage_flip_between_packets``
     - stage
     - a bank flip reaches a stage between two packets
   * - ``c_ternary_chained_half_match``
     - ternary
     - a chained lookup where only one half of an entry matches
   * - ``c_ternary_several_matches``
     - ternary
     - a lookup that matches more than one entry
   * - ``c_ternary_write_beside_lookup``
     - ternary
     - an entry write in the clock of a lookup
   * - ``c_exact_lookup_beside_write``
     - exact
     - a lookup in the clock of a way write or clear
   * - ``c_exact_key_in_two_places``
     - exact
     - a lookup that finds its key in two places, as during a cuckoo move
   * - ``c_exact_stash_hit``
     - exact
     - a lookup answered from the stash
   * - ``c_salu_same_index_d1``
     - SALU
     - packets on the same index 1 clock apart
   * - ``c_salu_same_index_d2``
     - SALU
     - packets on the same index 2 clocks apart, with no nearer one between
   * - ``c_salu_same_index_d3``
     - SALU
     - packets on the same index 3 clocks apart, with no nearer one between
   * - ``c_salu_alternating_pair``
     - SALU
     - two indices alternating every clock
   * - ``c_salu_ctrl_write_in_flight``
     - SALU
     - a control write to a row that an earlier request still has in the loop
   * - ``c_salu_ctrl_clear_in_flight``
     - SALU
     - a read-and-clear of a row that an earlier request still has in the loop
   * - ``c_counter_same_pair_d1``
     - counter
     - the same pair counted in two consecutive clocks
   * - ``c_counter_clear_after_update``
     - counter
     - a read-and-clear of the pair counted in the clock before
   * - ``c_meter_same_index_d1``
     - meter
     - the same meter in two consecutive clocks
   * - ``c_meter_green``
     - meter
     - a green packet leaving the meter
   * - ``c_meter_yellow``
     - meter
     - a yellow packet leaving the meter
   * - ``c_meter_red``
     - meter
     - a red packet leaving the meter
   * - ``c_digest_drop``
     - digest
     - a record dropped by the limiter or a full FIFO
   * - ``c_digest_stream_stall``
     - digest
     - a record held by ``tready`` low

Mutants
=======

``dv/mutants/mutants.tsv`` holds deliberate test bugs, one-line faults drawn
with ``shuf`` across the units by ``dv/mutants/draw.py``: the first 30 over
the units built first, and later draws added rows for each unit as it was
built. Each row names the
test that must catch it. ``make mutants`` applies each to a copy of the tree
and runs that test. A build error or a wall-clock time-out is not a kill.
Waived rows are in ``dv/mutants/waived.tsv`` with their reasons.
