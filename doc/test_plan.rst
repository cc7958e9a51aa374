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
   * - ``top_sat_refused``, ``top_sat_unclaimed``, ``top_sat_bad_cmd``,
       ``top_sat_ports``
     - each global error counter driven 65,538 times as fast as its port
       takes the errors (refused depth changes, commands past the end of the
       meter table and commands with a bad op, each on the write channel;
       credits one per clock at the maximum, then bad headers one per clock,
       with hole reads beside them); every counter reads 65,535, holds it
       after two more errors, reads 0 after ``ERR_CLEAR`` and 1 after one
       more error
   * - ``top_err_clear_race``
     - for every error source, one error and one W1C of ``ERR_STATUS`` or
       one ``ERR_CLEAR``, taken from two edges before to two edges after the
       clock in which they meet; the meeting clock is found from ``o_irq``,
       which rises after the error and falls after a W1C, and the counter
       clear is taken to act in the same clock as a W1C written alike; the
       bit must stay set and the counter must read 1 from the meeting clock
       on
   * - ``top_setting_change``
     - a ``DEPENDENCY`` write and a parse-depth change of ``CTRL``, each
       issued with headers offered on every clock while credits return from
       four edges before to four edges after the write; the write must be
       accepted exactly when no header is in flight and ``o_hdr_ready`` is
       low at the edge that takes it, and every header admitted after it
       must match the model and the latency of the new setting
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

Mutants
=======

``dv/mutants/mutants.tsv`` holds deliberate test bugs, one-line faults drawn
with ``shuf`` across the units by ``dv/mutants/draw.py``: the first 30 over
the units built first, and later draws added rows for each unit as it was
built. Each row names the
test that must catch it. ``make mutants`` applies each to a copy of the tree
and runs that test. A build error or a wall-clock time-out is not a kill.
Rows that cannot change the design are listed in
``dv/mutants/equivalent.tsv`` with the argument, and ``make mutants`` proves
each of them equal to the design with eqy instead of simulating it. Waived
rows, at most two, are in ``dv/mutants/waived.tsv`` with their reasons.
``make mutants`` reports killed, proved and waived rows apart and fails on a
survivor, a proof that fails or gives no answer, or a row it could not judge.
