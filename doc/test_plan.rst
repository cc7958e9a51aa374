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
order in which control slots and headers reach the pipeline, and the model is
stepped in that order. Header contents come from the header source's own
record. The scoreboard checks each packet's edited header, length and
metadata field by field, exactly once and in order, and measures its
latency. Digest records must form an in-order subsequence of the model's
records, and ``SENT``, ``DROP_TOKEN`` and ``DROP_FULL`` must add up to the
model's count. Programs are loaded through AXI4-Lite only.

Flips are placed from the ports alone. A monitor on the AXI4-Lite write
channels follows ``CMD_ADDR`` and every ``CMD`` write answered OKAY, and takes
a flip's mask and its clock *B*, the first clock of its response. By the
specification the flip slot enters in *B* + 1, or later behind re-entries,
and no header is accepted between *B* and that slot, so the flip goes into
the model after every header accepted up to clock *B* and before every header
accepted after it. Among control slots it keeps its place in the order of the
commands. A flip marker at the parser input only counts: it must belong to a
command that was a flip, no slot may belong to a command not yet answered,
and a header accepted in *B* + 1 fails the test. At the end every flip issued
must have reached the model, and their number must equal the flip markers
seen.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``top_l2l3``
     - L2/L3 program with exact tables in several stages: MAC lookup, IPv4 and
       IPv6 host routes, TTL decrement, MAC rewrite from action data, drop;
       an ECMP selector behind the IPv4 route table and a LAG selector behind
       it; 3,000 packets with digests under random ``tready``, then the
       resilience phase at full rate (see `Selector resilience`_)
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
   * - ``top_reset_ring``
     - a reset of one clock at power-up, then for each unit on the ring a
       write and a read each met by a reset of one clock in the clock in
       which the access is at that unit (and for some units the clock before
       or after); every ready and valid low in each reset clock, no stale
       response, the register at its reset value, then written and read back
       in the first clock after the reset with the ring's response clocks,
       and ``CREDITS`` equal to the credits granted after the reset;
       4,770 clocks with no wait for initialization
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
   * - ``top_ternary_flip``
     - one stage holds an unchained table in one bank and a chained table in
       the other, each in its own region with its own key, next table and
       miss action; copies of region entries with other actions below each
       region, match-all entries just below and just above it, and chained
       pairs with one half matching; a header offered every clock through
       48 flips with the shadow region rewritten between them, each table
       moved once to a region cut at the end; every packet checked against
       the model, and the header port not ready only in the clocks of
       control slots; ``TERN_RANGE`` and ``clipped`` read back after every
       write and flip; a count of 0 in each bank and a chained region that
       starts past the last pair at the end; the hit and miss counts that
       each table must reach scale with the number of flips
   * - ``top_ternary_edges``
     - the program of ``top_ternary_flip`` with a header offered every clock
       through 21 phases. Each phase sets up the shadow bank of the ternary
       stage and, unless an earlier phase left entries of the same chaining
       there, fills its region with entries built on flows of the pool and
       places match-all entries just outside it. A flip then makes the bank
       active. The regions are an unchained region at entry 255 of count 1,
       unchained and chained regions of 1, 2 and 3 units, chained regions
       of pair 127 alone and of pairs 125 to 127, chained regions that start
       at 128 (count 1 and 9), one ``TERN_RANGE`` (first 100, count 3) under
       key lengths 13, 36, 20, 21, 13 and 40 in turn, and key lengths 41, 52
       and 63 under regions. No match-all entry is written into a region in
       use.
       Half the packets are flows whose entries lie in the phase's region.
       Every packet is checked against the model. Each phase must see 150
       packets in the stage, a packet that the region decided, and no hit
       of the model outside the region as the test counts it. A region with
       units must give hits in the model and the region's action at the TM
       port, and an empty region neither. At the TM port no packet may carry
       an action other than the region's and the miss action. ``TERN_RANGE``
       is read back after each setup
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
     - random programs with every feature active, selector tables among
       them, control operations of every kind under traffic, TM and digest
       backpressure, four seeds
   * - ``top_live_timing``
     - ``LIVE`` writes that take the primary member of a selector in stage 0
       and in stage 11 down and back up under back-to-back traffic of one
       flow, all stages under match dependency; the primary, backup and miss
       actions write different user words, and the headers accepted in the
       clock before and in the clock of each boundary that the ring timing
       gives must be seen, with the old and the new choice
   * - ``top_errors``
     - every error source at the top level: addresses past the end of every
       table in three stages, bad ops, tables and stages, holes of every
       unit's register map, writes to every read-only register, partial
       strobes, credit overflow, bad headers; status bits, counters,
       ``ERR_CLEAR``, ``o_irq`` per source with its enable, an error in the
       clock of its clear, a bad read and a bad write answered in one clock
       (started apart by the difference of their answer times alone, and
       taken together after both ready signals were held low until both
       answers waited), ``BAD_ACCESS`` saturation; partial strobes on
       ``TERN_RANGE`` and writes to its read-only ``clipped`` bit ignored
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
       on, and the meeting clock itself must be lined up for the unclaimed,
       credit, header and access errors. A refused change and a bad command
       are raised in the clock of their own write, and the slave takes one
       write at a time, so neither can meet a clear and the test reports
       them as unreachable
   * - ``top_setting_change``
     - a ``DEPENDENCY`` write of stage 1 behind a ring read, and a
       parse-depth change of ``CTRL``, each issued with headers offered on
       every clock while credits return from four edges before to 32 edges
       after the write (a clock from the check clock to the response without
       a header offered fails the trial); the write must be accepted exactly
       when no header is
       in flight and ``o_hdr_ready`` is low in its check clock, an accepted
       write must keep ``o_hdr_ready`` low up to the first clock of its
       response, and every header admitted after it must match the model and
       the latency of the new setting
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
   * - ``top_held_release``
     - a flip of one stage followed in the next clock by a ring write of
       ``TERN_RANGE``, ``NEXT_TABLE`` or the last SALU operand register,
       which the flip holds, and one ring read of the same register per flip
       with its address handshake at one clock from *R* - 4 to *R* + 3,
       where *R* is *S* + *L* - 6 (24 flips); a read before *R* returns one
       of the two shadow banks and never the held value, a read at *R* the
       shadow after the flip and a read after *R* the held value, all three
       from the model; every ring response 17 clocks after its send clock, a
       read at or before *R* sent ahead of the held write; ``STATUS`` busy
       and flip pending polled from *R* - 6 to *R* + 1
   * - ``top_table_bounds``
     - one stage without traffic: the last row of every table written and
       read back, a write and a read at the first address past the end
       (unclaimed, zero data, no row changed), and reads and writes at both
       ends of every banked register range and at the unused word of each
       gateway compare, with ``ERR_STATUS`` and the error counters against
       the model; ``TERN_RANGE`` and the word after it, and ``clipped`` read
       back across two flips with chaining that differs between the banks
   * - ``top_write_order``
     - writes that meet on one container: the VLIW slot, both SALU outputs
       and the meter color in one stage, a VLIW slot under one SALU output, a
       container invalidated by the VLIW and written by a SALU, SALU outputs
       with no output selected or a select past the last container, outputs
       cut to 8 bits and a 16-bit cell in a 32-bit container, and SALU and
       meter writes of stage *k* - 1 written again by stage *k* under the
       none and action settings; the colors are copied into emitted
       containers in the next stage, and every packet and stateful row is
       compared with the model
   * - ``top_control_status``
     - writes, reads, read-and-clears and flips issued while a header is
       offered on every clock; ``o_hdr_ready`` must be low in exactly one
       clock per control slot or flip and one more behind each
       read-and-clear; ``STATUS`` busy and flip-pending bits and
       ``CMD_STATUS.busy`` while a read and a flip are outstanding and after
       they return; staging writes and a second command issued behind an
       outstanding read, which must be answered only once the read is back
       and must leave the staging as software wrote it; ``IN_FLIGHT`` read
       while 20 headers, and 20 headers and one read, are inside the
       pipeline, and zero after the drain
   * - ``top_ring_free_order``
     - ``PARSER_CFG``, ``CTRL.first_table`` and a digest field written under
       back-to-back traffic, each changed and changed back; every packet
       from 170 clocks before the write to 20 clocks after its answer must
       equal the model under the old or the new value, both must be seen,
       and every later packet must see the new value (the specification
       sets no bound after the answer, and the test takes the 20 clocks of
       ``top_parser_rewrite``); the digest rate changed under traffic, with
       the record counts against the model
   * - ``top_digest_drops``
     - the limiter with no refill after the bucket filled to its cap of 16
       records, and with the largest rate while ``tready`` is held low:
       ``SENT``, ``DROP_TOKEN`` and ``DROP_FULL`` each exact (16 records
       passed, then 16 held in the FIFO, every other record dropped),
       ``ERR_STATUS.digest_drop`` set by each kind of drop, no record leaving
       while ``tready`` is low, and the 16 held records leaving afterwards
   * - ``top_digest_head``
     - 2,000 packets with gaps, whose H93 gets its upper bits from a parser
       extraction of the UDP source port, from an OR in stage 5 of source MAC
       bits masked in stage 0, from both or from neither (at least 100 digest
       packets in each group), and whose digest type is the TTL's low two
       bits. Two field lists also carry H93 and the third is the head alone.
       The largest rate keeps every record, so each must match the
       model's record with none skipped, the matched records with H93 bits
       15:9 set must number exactly the packets built to set them, and the
       bytes of a last beat above ``tkeep`` must be zero
   * - ``top_reentry``
     - deep mode with headers offered on every clock, 5,000 with up to 13
       VLAN tags and 300 untagged behind them, and writes, reads,
       read-and-clears and flips issued among them; a second pass is
       predicted for each header from the model's parse (more than eight
       transitions), and ``o_hdr_ready`` must be low in exactly one clock
       per second pass, control slot and flip and one more behind each
       read-and-clear
   * - ``top_reentry_clear``
     - 60 read-and-clears of an action-data row that 80 % of the traffic
       reads, each followed by a write that restores it, beside deep
       traffic in which over half the headers take a second pass; every
       packet against the model, which clears the row at the slot's place
       in the stream; the idle slots at the parser input give the number of
       clears whose idle clock met a claimed clock
   * - ``top_clear_lost``
     - Deep mode with a header offered on every clock and credits never
       short. After one tagged header among 60 untagged ones, which gives the
       re-entry offset, every header has 6 to 12 VLAN tags and so takes a
       second pass. Pairs of read-and-clears of stage 1 action-data rows 101
       and 102 are followed by pairs of two rows of one stage 1 exact way
       that hold keys the traffic sends to, 12 to 32 pairs of each kind. The
       second command of a pair is issued while the first is busy. In every
       other pair each command write waits until its slot would take the last
       free clock before one that a second pass claims, and in the others the
       start and the command write are offset by a few clocks. Control reads
       of both rows and every packet are checked against the model, which
       gives zero for the cleared rows until a write restores them. No slot
       may enter the parser in a clock that a second pass is due to take.
       Each clear's idle clock is reported as claimed or free, and at least
       two pairs of each kind must have both idle clocks claimed.
   * - ``top_table_meet``
     - the program of ``top_ternary_commit`` with an exact table on the
       source address in stage 1, two rows a way, and a header offered on
       every clock; 32 ternary commits to the entries that the traffic hits,
       each followed by an exact insert, cuckoo move, removal or
       read-and-clear of a row that holds a looked-up key; every packet
       against the model, the tags of the ternary stages against both entry
       versions, and every entry read back at the end; written for the cover
       points ``c_ternary_write_beside_lookup`` and
       ``c_exact_lookup_beside_write``, and reaches
       ``c_exact_key_in_two_places``
   * - ``top_spec_timing``
     - the exact clock rules of the specification, checked at the ports and
       registers only. ``IN_FLIGHT``, ``PKT_IN`` and ``PKT_OUT`` are read with
       the address handshake aimed at a lone header's accept clock, the clock
       after it, its ``o_tm_valid`` clock and the clock after that, at the
       clock after and the *L*-th clock after posted-write slots, and at
       random clocks under gapped traffic, each against the count that the
       rule gives from the accept, ``o_tm_valid`` and control-slot clocks
       seen at the ports (a control slot is a clock with ``o_hdr_ready`` low,
       and their number must equal the commands sent). ``STATUS`` busy and
       flip-pending bits are read at *a* + *L* - 7 and *a* + *L* - 6 of two
       read commands and two flips, with ``IN_FLIGHT`` at *a* + *L* and
       *a* + *L* + 1. ``PARSER_CFG``, ``EMIT[0]``, ``FIELD[0][0]`` and
       ``CTRL.first_table`` are each written and restored with 24 headers on
       consecutive clocks around the boundary, and every packet must equal the
       model under the value that its accept or ``o_tm_valid`` clock selects,
       with packets on both sides of the boundary clock. The write response
       must come 17 clocks after the check clock (one for ``CTRL``). Records
       are checked by their timestamp against the field list selected and
       against a token bucket and FIFO count run from the record edges and
       last beats seen at the stream port, through ``RATE`` 0 and back and
       ``BURST`` 0 and back, with ``SENT``, ``DROP_TOKEN`` and ``DROP_FULL``
       exact. Two flips of stages 2 to 6 under traffic on every clock, with
       first table 1, give a stage not named, a gateway skip, a keyless
       table, a disabled stage and stages named by no next-table value. The
       ``bank`` field of every packet of the test must equal the banks left
       by the flips whose slot clock came before its accept clock
   * - ``top_spec_rules``
     - the clock rules of the header port, the commands, the errors and
       reset, checked at the ports and registers only. A port model written
       from the rules follows every clock from reset: the credits held, the
       ingress enable, the slot of each command (*B* + 1, or the first clock
       that no second pass claims), the idle clock behind a read-and-clear,
       a second pass at *a* + 20 for every deep header that the model's parse
       takes past eight transitions, and the clocks from the check clock to
       the response of a change of parse depth. ``o_hdr_ready`` must equal
       the model in every clock, and ``o_irq`` must equal
       ``ERR_STATUS & IRQ_EN`` of the model's error bits, which rise in the
       clocks of the error table. Every read of a global register is compared
       with the value that the rules give in its address clock (``STATUS``
       without ``idle``, ``ERR_STATUS`` without ``digest_drop``, the error
       counters, ``CREDITS``, ``CMD``, ``CMD_ADDR`` and ``CMD_STATUS``), and
       every global write response with its predicted clock, held writes
       included. Accesses aimed at single clocks read ``CMD_STATUS.busy`` at
       *B*, *S* and *S* + 1 of writes and at *S* + *L* - 8 to *S* + *L* - 6
       of reads, with the ingress enabled, disabled and without credits, the
       staging registers at *S* + *L* - 7 and *S* + *L* - 6 and behind a
       held staging write, each error bit in its raise clock and the clock
       before, a clear in a raise clock, two ``bad_access`` answers in one
       clock, reads in the check clock of a write, and the reset values of
       the global registers and of a sample of ring registers during
       initialization, with a staging write held through it and
       ``init_done`` read at *R* + 8,192 and *R* + 8,194. A second reset at
       the end reads ``init_done`` at *R* + 8,191 and *R* + 8,193, and a
       ``CMD`` write held through its initialization must enter in
       *R* + 8,195. The first packets
       after reset carry timestamps that wrap, fall back, or lead by exactly
       2\ :sup:`47` and by one less, with a bad header among them, and two
       emit entries put W62 and H94 behind every header, which must hold the
       meter time of the rule. Eight bad commands must leave ``CMD`` and
       ``CMD_STATUS.unclaimed`` unchanged, two flips with the table, stage and
       ``CMD_ADDR[15:12]`` fields all ones must flip stage 11 alone, and two
       credits returned at 4,095 in the clock of an accept must leave the
       count at 4,095 and raise nothing, while the credit that each packet's
       return brings next is dropped. The test fails when a case is not
       reached (each cause of ``o_hdr_ready`` low, slots and idle clocks moved
       by a second pass, held writes, dropped credits, bad headers in deep
       mode)

Every stateful top-level test ends by comparing all SALU, counter and meter
rows of every stage through the RAM models with the model, and by reading the
rows that the model marks as touched through AXI4-Lite.

Random program
==============

``top_random_program`` draws a parse graph of four to seven header types, 24
flows along it and a program for all 12 stages. It loads the program through
AXI4-Lite and sends two phases of traffic with control operations of every
kind, flips and backpressure. Every packet is checked against the model. At
the end the test requires that the model gave each result of the table below
at least once, counted over the stages that ran.

The program is planned on a second model that holds the program alone. The
table at ``CTRL.first_table`` and the five after it hold what the goals need.
A miss, a gateway skip and a hit in these six tables go to the next table.
Only a hit in the last of them may jump one table, and a ternary entry may
name its own next table, so most flows reach all six. Their order is drawn at
random, with the gateway table always first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Table
     - What the planner builds into it
   * - gateway (the first table)
     - comparison 0 is an equality on a parsed container, chosen so that the
       flows differ in it where they can; every row in which it holds skips
       the table, and the row of one flow in which it fails runs the table
       with predicate bit ``gateway`` 1
   * - exact
     - every action uses a meter; the meter of the stage's first resource
       index has no peak burst and is always red, and that of the second has
       full buckets at the highest rates and is always green
   * - ternary, 1 to 20 key bytes
     - an entry that matches the whole key of one flow that reaches it; in
       every program one of the two ternary goal tables gets a region with
       room below it and a matching entry below the region
   * - ternary, 21 to 40 key bytes (chained)
     - a chained pair that matches the whole key of one flow that reaches it
   * - exact with ternary on miss
     - exact entries for about half of the flows that reach it, and a ternary
       entry that matches the key of a flow without an exact entry
   * - sixth
     - a second gateway on a table of random kind

These tables stay enabled with the same kind, ternary key length and region
in the other bank, and the gateway table keeps its gateway there. Only parsed
values reach the first table, so a flow selects the same gateway row under
traffic, apart from comparisons 1 to 3, which may read values that change
from packet to packet.

Every program also holds one to three selector tables, in the sixth table of
60 % of the programs and in tables after the six, with a third one in the
full form only. A selector reads its descriptor either from W46 or W47, which
no other slot writes, or from a parsed container. W46 and W47 are written by
the actions of an earlier enabled stage from one field of every action-data
row of that stage, by action 0 and by three quarters of the other
actions, so some packets miss without a descriptor, and the selector's stage
then stays under match dependency in both phases. A parsed descriptor takes
its group size from bits 19:16 as the flows carry them. Groups hold
2\ :sup:`0` to 2\ :sup:`6` buckets in the CI form and up to 2\ :sup:`15`
(taken as 2\ :sup:`14`) in the full form, at random bases, with bits outside
the two descriptor fields set in 20 % of them. The CRC and the window, a
quarter of the windows above 18, are drawn. A selector whose key hashes the
flows to fewer than three values takes the parsed bytes that differ most
between the flows.

The planner writes way-0 and way-1 rows for the rows that the flows reach, at
most 10 in the CI form and 40 in the full form, with random buckets (85 %
valid, 90 % of them on one of three to six members' liveness indices) and
random LIVE words in which each member is up or down. It draws them up to
eight times until the flows take every choice, and sets up a choice still
missing on a row of its own, a fallback or a miss in a group of one, two or
four buckets with usable primaries in the rest of its row where there is such
a group. The first selector with its descriptor from an
earlier stage, and 40 % of the others, have an exact table in the other bank,
in rows below 1024 while the groups lie above, so flips switch the stage
between an exact and a selector table. Under traffic, 10 % of the control
operations take a member down or up through ``LIVE``, rewrite a row pair way
0 first, or read a bucket row or a ``LIVE`` word back. For a ``LIVE`` write
the scoreboard holds the packets back from the model for a latency before the
write, and gives them to it once the write's response has set the clock from
which each stage holds the new word. The selector lookups of each stage are
printed by choice.

After planning, each of the 24 flows is run through the planning model and its
results are named as the end-of-test check names them. A program in which no
flow reaches one of the goals is drawn again, up to 16 times, and a program
still short of a goal fails the test, naming the goal. The log line
``program drawn N times`` gives the count and the number of flows that reach
each goal. In traffic, 10 % of the packets are flows that reach a goal in the
planning model, the goal drawn at random, sent unchanged. The other packets
are the flows as drawn (62 %), flows with one byte or the length changed
(15 %) and new walks of the parse graph (23 %).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Goal
     - Result of the model for one packet in one stage
   * - exact hit, kind 2 exact hit
     - an exact hit in an exact table, or in an exact-with-ternary table
   * - ternary hit, chained ternary hit, kind 2 ternary hit
     - a ternary hit in an unchained or a chained ternary table, or in an
       exact-with-ternary table
   * - miss
     - no hit in a table that has a key
   * - gateway skip, gateway run 1
     - a skip, or a run with predicate bit ``gateway`` 1
   * - salu run, counter
     - an action that uses a SALU, or the counter
   * - meter green, meter red
     - a meter color
   * - ternary region skip
     - a ternary lookup in which an entry outside the region of the
       packet's bank would have won over the whole table
   * - select primary, select backup, select fallback, select miss
     - a selector lookup that takes its primary, its backup or a usable
       primary of its group in the way-0 row, or no bucket although its
       descriptor is valid
   * - select past a usable bucket outside the group
     - a fallback, or a miss with a valid descriptor, in a group of one, two
       or four buckets whose way-0 row holds a usable primary outside the
       group

About half of the ternary tables get a region: the whole table, a part of
it, a region cut at the end or, for a chained table that holds no goal, a
region wholly past the last pair. 55 % of the entries are placed inside the
region. The other bank of a flipping stage gets a region of its own, often
the part just past the first one, flips sometimes rewrite the shadow region,
and entry writes under traffic aim at either bank's region. Outside the goal
tables, every other bank and 20 % of the shadow rewrites of a flip draw
another ternary key length, unchained against chained, or 41 to 63 bytes in
15 % of the draws. Such a bank gets 4 to 10 entries of its own
length in its region, which the planning model also holds, and entry writes
under traffic take the length of the bank whose region they aim at. Entries
are built from keys of all 40 bytes, cut to the length of their bank. The
stage results line counts the ternary hits and misses of a bank whose key
length the other bank does not share, and no minimum is set for them.

A flip is issued with the header source's gaps turned off for its command,
so that headers wait in the clock after its response. The run fails when no
flip met a header offered in that clock, because a flip slot entering in the
wrong clock is seen only through such a header.

The planning model runs the settings of the first phase (first table, parse
depth and dependencies), and the second phase draws new ones. It sees neither
the control operations under traffic nor the packets' timestamps and SALU
values. A ternary commit or read-and-clear, a
meter row rewritten, a flip to the other bank's next-table values or a
changed PHV value can take a flow off its planned path, so the planner makes
each goal likely within the CI length rather than certain. The check at the end
is unchanged, and a run that misses a goal fails.

Egress tests
============

The egress tests run ``pzl_egress_top`` in a bench of its own with the same
bus models and scoreboard as the ingress bench. Its test module,
``pzl_egress_test``, holds only the egress tests and shares the common part of
``pzl_test`` (start, drain, the final checks and the program modules) through
an include file. The header source also drives the TM's fields, and the model
runs its egress admission.

With the pipeline core and the egress in the RTL, every test of the full list
has passed, in parts: the CI list in the CI runs, 50 more in three lists given
to ``make regress``, and the last 40 ingress tests and checker-bound copies in
one more list (4,740 s of processor time, the longest ``top_sat_ports`` at
211 s, the largest ``top_random_program_ci`` at 2.96 GB).

The CI variants of the reset-traffic, error, parser-rewrite and random-program
tests were then shortened. The five variants pass in the simulator and in
Verilator. The full tests whose sequences they share
(``top_reset_traffic``, ``_s2``, ``top_errors``, ``top_parser_rewrite``,
``_s2`` and ``top_random_program_s1`` to ``_s4``) passed after the change with
``make regress`` given that list, and ``top_random_program_s1``,
``top_errors`` and ``top_reset_traffic_s2`` ran the same number of clocks
before and after it (83,986, 165,152 and 223,934), so the full sequences
are unchanged. Their checker-bound copies were not run again.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``top_egress``
     - one program over all 12 stages, every stage match-dependent, run
       first in shallow and then in deep mode. Every egress intrinsic container and both parser
       containers are emitted behind each header. Gateway ``VALID``
       comparisons over all of them let each stage run only when its four
       containers are valid, and each stage that runs writes a flag into the
       header (stage 10 runs only when B60, made invalid by stage 9, reads not
       valid). Stage 1 matches the kind of copy: a mirror copy gets a 12-byte
       encapsulation holding its session, a multicast copy its replication id,
       and kind 3 takes the miss action. A gateway on the dequeue depth sets
       ``drop``. Meters in stage 2 (color-blind) and stage 6 (color-aware)
       run on the meter time, and one dequeue time in ten steps back. First
       800 headers with source gaps, of which 5 % are bad headers and 10 % carry
       1 to 10 VLAN tags, the first 400 in shallow mode (where a parse of more
       than 8 transitions ends with ``DEPTH``) and the rest in deep mode, then
       20,000 back-to-back headers in deep mode with both SALUs of every stage
       on one index. The mode changes with the block disabled and idle. Besides the model, every transmitted packet
       is checked against its own stimulus: each intrinsic byte, the meter
       time as the running maximum, ``drop``, the copy's treatment and the
       metadata fields. Zero stalls and bubbles, a latency on every packet
       equal to the model's formula for the mode (136 clocks in shallow and
       156 in deep mode, limit 160), each printed as its lowest and highest
       value, ``ID`` and the
       stateful rows against the model at the end. ``+egr_selftest`` corrupts
       one expectation, and the run must then fail
   * - ``top_egress_reset``, ``top_egress_reset_2state``
     - the egress block reset in mid-traffic with the L2/L3 program and random
       TM fields on every header (ingress word, queue, kind of copy,
       replication id, depths, enqueue time); outputs low in every clock of
       the reset, a header, a credit, a write and an ``ID`` read presented in
       clock *R* with the ready signals high and the other outputs low in it,
       ``ID`` reading ``0x505A4C02``, ``CREDITS`` after initialization, then
       the program again with bad headers among the packets, ``bad_hdr`` and
       ``o_irq``, and all stateful rows against the model; the two-state
       copy starts from a random two-state value in every register

One ``top_egress`` run cost:

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 14 14 24

   * - Simulator
     - Clocks
     - Wall time
     - Processor time
     - Peak memory
     - Make target
   * - the simulator
     - 38,104
     - 167 s
     - 168 s
     - 1.15 GB
     - ``make run-one T=top_egress``
   * - Verilator
     - 38,124
     - 194 s
     - 194 s
     - 0.06 GB
     - ``make vl-test VL_TESTS=top_egress``

The simulator's figures include its compilation of the bench, and Verilator's
are the run alone. Verilator's build of the egress bench, with every block
from ccache, took 289 s of processor time and peaked at 0.79 GB. About 11,870
of the clocks pass before the first header, in the initialization and the
loading of the program.

System test
===========

``top_system`` joins ``pzl_top``, a TM model and ``pzl_egress_top`` in one
bench (``dv/tb/system``). Each block has its own AXI4-Lite master, digest sink,
scoreboard and model, the egress one built for the egress direction. Each
scoreboard steps its model in the order of the stream that enters its parser,
as in the top-level testbench, and takes the header of each packet from the
handshake at its block's header port, TM fields included.

Both programs start in stage 0, where every packet misses an empty exact table
and runs the miss action, which also counts and meters the packet on one
resource. The ingress action pushes a VLAN tag, so every packet grows by 4
bytes, and takes the TM's decisions from header fields: the egress port from
the UDP source port, the queue from the TOS byte, the multicast group from the
UDP destination port, the mirror session from the IPv4 identification and the
drop bit from the TTL. It also fills four user words. The egress action copies
the replication id, both queue depths, the enqueue and arrival times, the
ingress port, the queued length, the kind of copy, the queue and the ingress
parse error into header fields and user words, and drops a packet by a second
TTL bit.

Two more tables follow in each block, loaded through AXI4-Lite as software
would load them and flipped in with stage 0:

.. list-table::
   :header-rows: 1
   :widths: 14 10 22 54

   * - Block
     - Stage
     - Table and key
     - Entries and actions
   * - ingress
     - 3
     - ternary, UDP destination port
     - high byte 0xD0 drops, 0xD2 and 0xD3 set multicast group 2, the rest of
       0xD0 to 0xDF set mirror session 2 (first entry wins)
   * - ingress
     - 6
     - exact, IPv4 destination
     - 12 routes whose action data gives the egress port and queue, and
       digest type 1 (destination, port, queue)
   * - egress
     - 2
     - ternary, replication id
     - id 0x0201 drops, digest type 2 (replication id, port)
   * - egress
     - 7
     - exact, IPv4 destination
     - 4 addresses dropped, digest type 3 (destination, dequeue depth, kind
       of copy)

A third of the packets go to the routes or the dropped addresses, and 12 % carry
a destination port of 0xD0 to 0xDF. Route ports avoid the ports of the mirror
sessions.

While traffic runs, one change is made after every 15 packets, each command
waited for before the next is staged: a route of indices 8 to 15 is inserted
(with its cuckoo moves), deleted or given new action data, or a fifth dropped
address is inserted into or deleted from the egress exact table. A packet to
a changed route is given a route port in its UDP source port, so that no
mirror copy shares its original's port whichever entry it meets. Each
scoreboard applies a change at its control slot in the parser's stream, where
the specification makes it take effect, and compares every write slot with the
command that software issued (stage, table, address and the entry's bits of
the staging words), so that the models never take a write from the design
alone.

5 % of the headers break the interface rules, in equal parts a byte count of
0, a byte count of 257 to 511, and a byte count above the packet length (64 to
200 bytes) and up to 256. The TM model queues them like any other packet.

The TM model pairs each packet from the ingress with its original by order. It
frees a packet with ``drop`` set, and it drops a packet whose queued length
(``emitted_len + pkt_len - payload_off``) is above 16,383 bytes and counts it.
Otherwise it keeps the packet as queued, the edited header followed by the
original from ``payload_off``, and makes its copies:

* a packet with a multicast group known to the test goes to every member of
  the group (port, queue and replication id) as a multicast copy, and any
  other packet goes to its egress port and queue as the original
* a known mirror session adds a mirror copy to the session's port and queue.
  Session 1 sends to port 3, and 80 % of the unicast packets mirrored to it
  are sent to port 3 too, so both copies leave on one port with one word.

There are 8 ports with 4 queues each, and depths count 64-byte cells, the copy
itself included, at enqueue and at dequeue. Times count clocks from a base.
The dequeue side offers the head of a random non-empty queue, with gaps, and
slows down to 15 % of the clocks for a sixth of the traffic so that queues
fill. A packet holds one of 256 places until its last copy is sent or
dropped, and the ingress gets a credit for every free place. The transmit side
grants the egress credits for 48 places of its own.

Every packet leaving the ingress is compared with the ingress model, and
every packet leaving the egress with the egress model (edited header, length,
metadata and latency). The whole packet on the wire, ``o_tx_hdr_len`` bytes of
``o_tx_hdr`` followed by the queued packet from ``payload_off`` of
``o_tx_meta``, must equal the one built from the model's output. At the end
every packet must have drained, every queued copy must have been sent or
dropped, and the oversize drops and the mirror copies on the original's port
must number what the stimulus planned. ``PKT_IN``, ``PKT_OUT``, ``CREDITS``,
``ERR_STATUS``, ``BAD_HDR`` and ``ID`` of both blocks are read (``bad_hdr`` set
in the ingress only, and only if a bad header was sent), the digest records of
each block are compared byte for byte and in order with those of its model,
every SALU, counter and meter row of both blocks is compared with its model, and the rows that the
models mark as touched are read through AXI4-Lite. ``+sys_selftest`` corrupts
one expected metadata word, one expected wire byte, the first expected digest
record of each block and the address of the first table write issued, and the
run then fails.

Every packet is also checked against its stimulus, the tables as the test
wrote them and the TM's record of its copy, without either model. At the
ingress these checks cover the pushed tag, the moved header bytes and each TM
decision and user word against the header field and table entry that it came
from. At the egress they cover each intrinsic value in the header field or
user word that it was copied to (port, kind of copy, queued length, ingress
port, queue, both depths, replication id, and the enqueue, arrival and dequeue
times), the drop bit and the metadata fields. The port and queue of a packet
to a changed route are left to the model, and so is the egress drop bit of a
packet to the changed egress address. A bad header is checked at the ingress
for parse error 4, payload offset 0, ingress port, length, time stamp and the
user words that do not come from the header. Its copies are checked at the
egress for their metadata and user words only, because the egress parses
whatever bytes the ingress queued for it.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``top_system``
     - 300 packets of 64 to 16,383 bytes, in the CI list
   * - ``top_system_long``
     - 4,000 packets at another seed, time stamps that wrap past 2^48 during
       the run, in the full list only

A CI run must see every ternary entry, a route, a dropped address, each kind
of change under traffic, each kind of bad header and digest records from both
blocks. The bench covers no reset, which the ingress and egress benches test.
One ``top_system`` run at 300 packets cost:

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 14 14 24

   * - Simulator
     - Clocks
     - Wall time
     - Processor time
     - Peak memory
     - Make target
   * - the simulator
     - 12,619
     - 232 s
     - 232 s
     - 1.98 GB
     - ``make run-one T=top_system``
   * - Verilator
     - 12,563
     - 62 s
     - 62 s
     - 0.08 GB
     - ``make vl-test VL_TESTS=top_system``

The simulator's figures include its compilation of the bench, on the
simulation thread alone. Beside other work the run took 232 s to 260 s of
processor time and peaked at 1.98 to 2.09 GB, against 287 s to 350 s and 3.07
to 3.62 GB with the simulator's second thread. The bench before the tables in
several stages, the table changes, the bad headers and the digests took
11,204 clocks and 168 s of processor time in a run on the same machine.
Verilator's figures are the run alone. Its first build of the bench took 923 s
of wall time, 524 s of processor time and 1.54 GB with one job on a machine
loaded by other work, and a first build of the widened bench took 164 s of
wall time, 300 s of processor time and 1.58 GB at two jobs.
The clock counts differ because the two simulators draw different random
numbers from the same seed. About 10,150 of the clocks are the initialization
of both blocks, during which both programs are loaded. ``top_system_long``
took 35,791 clocks, 345 s to 407 s of processor time and 5.33 to 6.43 GB in
two runs in the simulator (``make run-one T=top_system_long``), with 184 table
changes under traffic, 208 bad headers and 1,470 digest records.

Selector resilience
===================

``top_l2l3`` loads the L2/L3 program with two selector tables in place of
the keyless stages 5 and 8. The IPv4 route table of stage 1 writes a group
descriptor from field 4 of its action data into W20, and every route of one
group carries the same descriptor word. The ECMP table in stage 5 hashes a
13-byte flow key (source and destination address, source and destination
port, protocol) with the CRC of way 0 and window 0, and its bucket action
writes a next-hop tag into W53, a MAC rewrite into H1 and H2 and the
descriptor of the next hop's LAG group into W21. The LAG table in stage 8
hashes the same key with the CRC of way 1 and window 18 (31 in the full
form, which counts as 18), and writes the egress port into H88 and a port
tag into W52. A backup bucket runs an action of its own that writes another
tag, so that failed-over packets can be counted. Each miss action writes a
miss tag and sets the drop flag. The ECMP buckets are counted by bucket index
and its misses in the miss resource. Every other test that loads the L2/L3
program loads it without the selectors and with its earlier stages 5 and 8.

.. list-table::
   :header-rows: 1
   :widths: 14 22 16 48

   * - ECMP group
     - Buckets
     - Next hops
     - Used for
   * - main
     - 64 (CI form), 512 (full form) at an aligned base, with noise in the
       descriptor's base bits under the mask and outside both fields
     - 0 to 5, and 14 added
     - single and double failure, both rewrites, an index reused, an
       addition, a row written under its flows
   * - spread
     - 16, bucket *b* on next hop 6 + *b* mod 4
     - 6 to 9
     - spread over the LAG ports
   * - pair
     - 2, slots 2 and 3 of row 0
     - 11 and 12
     - every member down, then back
   * - slot
     - 2, slots 0 and 1 of row 0
     - 13
     - a usable primary outside the pair's own slots
   * - single
     - 1 (size 0), slot 5 of row 0
     - 10
     - size 0
   * - whole
     - size 14, and routes with size 15
     - those of the rows they reach
     - the size decode; in the CI form most of its rows hold no bucket

Each next hop has a LAG group of 16 buckets on its four ports, port
*b* mod 4 for bucket *b* and the next port as backup. With equal hashes in
the two stages the spread group's next hop and port would be tied, so every
flow of one next hop would leave on one port. A bucket of row 0 has a live
member and no valid bit, and slot 6 holds a backup without a primary. Flows
to addresses outside the route table carry no valid descriptor and miss both
tables.

After the mixed traffic of the test (3,000 packets, 1,500 in the CI form) the
resilience phase offers a header every clock from a pool of flows: 253 in the
CI form and 479 in the full form, with enough flows on each next hop of the
spread group to reach all its ports. The TM grants 512 places, so the phase
passes only if the header port is not ready in exactly the clocks of the
control slots and a header waits in every clock. The test keeps its own
bucket tables, liveness words, descriptors and hash, and computes from them
the member (next hop and port) of every flow. A step is a list of writes.
Before the first write the test gives the monitor each flow's member after
the step. It then writes in order, checks its own table state after every
write (each flow only on its member before or after the step, and never back
to the old one), and once the last write has taken effect waits until every
flow has been seen again.

The flow monitor (``dv/tb/pzl_tb_flow_mon.sv``) shares no code with the
reference model. It reads each packet's flow from the emitted
header and its member from the two tags in the metadata user words. Between
steps a flow must stay on its member. During a step a flow may only go from
its member before the step to its member after it, and the monitor fails a
flow that moves anywhere else or changes a second time. A packet accepted
after the last write of a step must show the member after it, which for a
LIVE write checks that flows move to their backups at once. At the end of a
step every flow must have been seen after the step, and the number of flows
that moved must equal the number whose member the test's tables changed.
Every packet is also compared with the reference model by the scoreboard.

A packet reads ``LIVE`` long after it has reached the parser (up to 123
clocks after its acceptance, in stage 11), so the scoreboard keeps the model
deferred through the phase: each slot waits in
stream order, and a packet reaches the model once every LIVE write that it can
read has answered, 127 clocks after its acceptance with the program's
latency of 136. The model places each LIVE write by the clock of its response
and each packet by its accept clock, so LIVE writes go at any time under
traffic. No flip is issued meanwhile.

.. list-table::
   :header-rows: 1
   :widths: 46 13 13 14 14

   * - Step
     - Writes, CI
     - Flows moved, CI
     - Writes, full
     - Flows moved, full
   * - the pool's first round, all flows on their members
     - 0
     - 0
     - 0
     - 0
   * - next hop 1 fails (its LIVE bit cleared)
     - 1
     - 17
     - 1
     - 35
   * - rows holding next hop 1 rewritten, way 0 before way 1 of each row
     - 16
     - 0
     - 128
     - 0
   * - next hops 2 and 3 fail together (one LIVE word)
     - 1
     - 28
     - 1
     - 77
   * - rows holding 2 or 3 rewritten, a bucket with both down taking its
       row fallback as primary, then a fence and the bit of next hop 2 set
       again for next hop 14
     - 18
     - 0
     - 130
     - 0
   * - next hop 14 added, a fair share of buckets moved to it
     - 6
     - 11
     - 40
     - 47
   * - both members of the pair group fail (miss action)
     - 1
     - 16
     - 1
     - 16
   * - both return behind a fence
     - 2
     - 16
     - 2
     - 16
   * - LAG port 1 of next hop 6 fails
     - 1
     - 14
     - 1
     - 8
   * - that LAG group's rows rewritten
     - 4
     - 0
     - 4
     - 0
   * - full form: the whole ECMP table written as one group of 16,384
       buckets, equal rows in blocks of 256
     -
     -
     - 4,096
     - 400
   * - full form: next hop 4 of the whole table fails
     -
     -
     - 1
     - 92
   * - full form: every row holding it rewritten
     -
     -
     - 4,096
     - 0
   * - full form: next hop 15 (``live_idx`` 511) added behind a fence
     -
     -
     - 4,045
     - 55

The counts are those of the simulator. Verilator draws other flows and moves
17, 0, 31, 0, 15, 16, 16, 17 and 0 flows in the CI form. A fence is a read
command followed by a wait for ``CMD_STATUS.busy`` to clear. The index reuse comes right behind the last row write that removed
the old member, and the feeder offers the flows of that row around it, so a
bit set without the fence would send them to the dead member. In the
addition step the feeder offers only the flows of one row while its way-0
and way-1 rows are written, and the test counts, from the stream at the
parser input and the monitor's flow of each output, the packets on that row
at distances 0 to 3 ahead of and behind each of the two writes. Each of the
eight counts must be at least 1 (2 each in the CI form, 2 to 4 in the full
form). In the first round the packets of each member are counted from the
outputs and from the model's choice in both tables over one window of accept
clocks, the two counts must agree for every member, and each of the four
ports of every next hop of the spread group must carry packets. At the end
the test reads back two ECMP rows and one LAG row, a bucket counter and the
miss counter (each against the model) and every ``LIVE`` word of both stages
(against its own words).

The CI form (``+sel_ci`` in ``top_l2l3_ci`` and ``top_l2l3_ci_sva``) keeps
every step and check with the main group at 64 buckets and the size-14
descriptor on mostly empty rows. The full form (``top_l2l3`` and
``top_l2l3_s2`` in ``make regress``) has a main group of 512 buckets and adds
the whole-table group of 16,384 buckets with its three long rewrites.
``+sel_no_fence`` drops the fences and ``+sel_way1_first`` writes each row's
way-1 row before its way-0 row; both break the procedure on purpose, to show
that the monitor fails such a run.

The selectors and the resilience phase add 11,816 clocks to ``top_l2l3_ci``
(7,680 of them in the phase). The table gives runs of ``make run-one`` and of
``make vl-test VL_TESTS=top_l2l3_ci`` on the eight-core machine while it was
shared with other work (load 7 to 23), each pair a run before the change (at
the commit it started from) and one after it, back to back unless noted. The
same build took from 116 s to 194 s of processor time under different loads,
so only the pairs compare. The change added 76 s and 84 s of processor time
to a run in the simulator, and 46 s and 140 s in Verilator, the second
Verilator pair at the highest load. The peak memory
reached 3.21 GB in one earlier run under memory pressure.

.. list-table::
   :header-rows: 1
   :widths: 30 14 14 14 14 14

   * - Run
     - Clocks before
     - Clocks after
     - Processor time before
     - Processor time after
     - Peak memory after
   * - ``top_l2l3_ci``, the simulator, first pair
     - 12,821
     - 24,637
     - 116 s
     - 192 s
     - 1.71 GB
   * - ``top_l2l3_ci``, the simulator, second pair
     - 12,821
     - 24,637
     - 194 s
     - 278 s
     - 1.64 GB
   * - ``top_l2l3_ci``, Verilator, run only, first pair (runs two hours
       apart)
     - 12,769
     - 24,616
     - 119 s
     - 165 s
     - 0.05 GB
   * - ``top_l2l3_ci``, Verilator, run only, second pair
     - 12,769
     - 24,616
     - 138 s
     - 278 s
     - 0.05 GB

``top_l2l3_ci_sva`` ran 24,637 clocks in 298 s of processor time and 2.49 GB.
The full form ran 106,365 clocks (``top_l2l3``, 591 s, 4.33 GB) and 106,334
clocks (``top_l2l3_s2``, 547 s, 2.11 GB), of which 84,475 are the resilience
phase with 12,544 control slots. Its checker-bound copies ``top_l2l3_sva`` and
``top_l2l3_s2_sva`` were not run after the change.

Test lists
==========

``dv/tests.mk`` holds two lists. ``make test``, the CI run, takes ``CI_TESTS``:
every unit bench (twelve of them at two seeds, the admission bench also
with the egress build at two seeds, the reference model at one and the RAM
wrappers at eight sizes), the target tests at their full figures
(``top_throughput`` and ``top_salu_throughput`` at 20,000 headers,
``top_latency``, ``top_dependencies``, ``top_ternary_commit``), every other
top-level test at one seed and a CI length, and ``top_l2l3_ci_sva`` with the
formal checkers of ``dv/sva`` bound into the whole top. ``make regress`` runs
every test of the file: the CI list, the full lengths, every further seed, the
error-counter saturation tests, and a copy of every full-length top-level test
with the checkers bound (``*_sva``). It runs before a release and after any
change to the RTL of a stage or the parser.

``top_write_order``, ``top_control_status``, ``top_ring_free_order``,
``top_digest_drops``, ``top_digest_head``, ``top_reentry``,
``top_reentry_clear``, ``top_clear_lost``, ``top_spec_timing``,
``top_spec_rules``, ``top_held_release`` and ``top_ternary_edges`` are in the
full list only, and so are ``top_reset_ring_sva`` and the same sequence on the
egress bench, ``top_egress_reset_ring``. Each takes 55 to 151 s of processor time, of which the
initialization alone is about 55 s, so they are kept out of the CI list.

A CI-length variant is the same test and seed with less traffic or fewer
repetitions of a check, and it keeps every kind of check of the full test. The
tests below leave the CI list only as the variant, the second seed or the
checker-bound copy named beside them. Clock counts are those printed at the end
of ``make run-one``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Full list only
     - In the CI list instead
     - Reason
   * - ``top_l2l3`` (3,000 packets, main selector group of 512 buckets,
       the whole-table group), ``top_l2l3_s2``
     - ``top_l2l3_ci`` (1,500 packets, main group of 64 buckets),
       ``top_l2l3_ci_sva``
     - the same phases, the slow digest sink and every resilience step
       included, at half the mixed traffic and without the 16,384-bucket
       group and its three rewrites of 4,096 rows each
   * - ``top_deep_parse`` (2,000 packets)
     - ``top_deep_parse_ci`` (1,200 packets)
     - the same packet mix at 60 % of the traffic
   * - ``top_errors`` (with ``BAD_ACCESS`` saturation)
     - ``top_errors_ci`` (no saturation, the commands past the end of each
       table in one stage)
     - 65,538 errors take about 131,000 clocks, and the ``csr`` bench keeps
       saturation of every counter in CI. Commands past the end go to stage
       0 for the even tables and to stage 11 for the odd ones, where the
       full test sends those of every table to stages 0, 5 and 11. The range
       check of a table is the same logic in every stage, and the stage
       number only decides which stage takes the command. Each table gets a
       write, a read and a read-and-clear at the first address past its
       end, and a write and a read at an address that aliases a row of its
       upper half and at ``0xFFFF``. The rows that these addresses would
       reach if cut are written before and read back after. The instruction
       table also gets chunks 14 and 15 of one unused action, where the full
       test takes two actions. The full test takes a read-and-clear at the
       first two addresses. The variant ran 66,239 clocks with every table
       in both stages and runs 56,341, where the full test reaches its
       saturation phase after 99,477.
   * - ``top_sat_refused``, ``top_sat_unclaimed``, ``top_sat_bad_cmd``,
       ``top_sat_ports``
     - ``csr``, ``top_errors_ci``, ``top_err_clear_race``
     - 131,000 to 197,000 clocks each
   * - ``top_random_program_s1`` to ``_s4`` (800 packets a phase)
     - ``top_random_program_ci_s3`` (seed 13, 250 packets a phase, a quarter
       of the ternary entries and action-data rows)
     - the same main-bank stage configurations and kinds of control operations
       over less traffic and a smaller fill. With ``+rp_fill=25``, every
       fourth ternary entry drawn and two of the eight action-data rows of
       each stage are loaded. The first entry drawn in the program of each
       case is loaded too (a single entry, a chained pair or a pair written by
       halves, inside or outside the region, valid or not, with or without a
       next table, with or without a zero mask). The sure entries of the
       planner are always kept, so the goals are planned on the program as
       loaded. The variant banks are drawn after planning, so they differ from
       those of the full test at the same seed. The load takes 39,207 clocks
       instead of 44,090, and the variant runs 59,675 clocks instead of
       67,406. ``top_random_program_ci`` runs seed 11 at the same length in
       the full list, in 61,156 clocks instead of 67,171. With the selector
       tables the variant's load takes 40,833 clocks and the variant runs
       76,621 (59,675 before them). The two traffic phases take most of the
       difference, 16,038 clocks instead of 4,682, because the gaps between
       headers are drawn afresh every 64 headers and the draws that the
       selectors add change which gaps come up. ``top_random_program_s1``
       runs 95,084 clocks with them. ``top_random_program_ci`` and the full
       test at seeds 12 to 14 were not run again.
   * - ``top_reset_traffic`` (600 packets), ``top_reset_traffic_s2``
     - ``top_reset_traffic_ci`` (200 packets, fewer registers and rows read
       back)
     - the same three resets and every kind of register and table read
       back after them. One stage drawn at random is read in full: every
       banked register in both banks and a row of each table. Every other
       stage gives its status register in both banks, its dependency
       register once, one banked register drawn at random in each bank and
       a row of one table, chosen among those written before the reset
       where there are any. The rows written during and right after
       initialization are always read. Every global register and parser
       staging word is read, with four of the program's parser entries and
       four others, one emit entry in each group of eight and one field of
       each digest type. The readback after the third reset, initialization
       included, takes 18,364 clocks, against 85,540 in the full test and
       46,336 when three stages were read in full with the whole table
       sweep. After the last program one touched row per stage and stateful
       table is read instead of every one. The variant runs 121,791 clocks
       instead of 212,102 (149,763 before this cut). The two program loads,
       77,669 clocks, are most of what is left.
   * - ``top_parser_rewrite`` (at least 1,125 commits and 375 emit
       writes), ``top_parser_rewrite_s2``
     - ``top_parser_rewrite_ci`` (at least 150 commits and 45 emit writes)
     - the same checks over fewer rewrites. Each phase starts with a
       rewrite of every kind (a staged one, one from a template and a valid
       flip of either kind), and the first emit write of a phase is read
       back, because a few dozen random picks can miss the staged rewrite.
       A packet that meets a commit between two of its transitions is rare
       (about seven in 100 commits in deep mode), and 60 commits a phase keep
       a few of them in each deep phase, where 40 left none in the
       simulator. The variant ran 39,869 clocks at 120 commits and 70 emit
       writes a phase and runs 28,613 at 60 and 30.
   * - ``top_ternary_flip`` (48 flips, 300 packets in each last phase)
     - ``top_ternary_flip_ci`` (8 flips, 100 packets in each last phase)
     - every kind of check of the full test over a sixth of the flips. Each
       table still moves to its clipped region and back once, and flips
       without a move still rewrite six units of the shadow region. The
       initialization and the program load are the same in both. The
       variant runs 23,223 clocks instead of 41,279
   * - ``top_salu_distances_s2``, ``top_reset_2state``
     - ``top_salu_distances``, ``top_reset``
     - second seed; the two-state copy of ``top_reset`` starts from a
       random two-state value in every register
   * - every ``*_sva`` copy
     - ``top_l2l3_ci_sva``
     - the bound checkers raise a run's memory and time by about 70 %
       (``top_l2l3``: 3.9 GB and 98 s against 6.6 GB and 174 s)

CI run time
===========

``.ci/run`` runs the test command once, and its six targets share one pool of
jobs (``dv/pool.py``). Make runs as many jobs at once as the cores the process
may use. A job starts only when the memory it is expected to need fits beside
that of the running jobs and of every job that waits ahead of it, within the
memory free when make started, less 1 GB, so that smaller jobs never keep a
large one such as the top-level Verilator build waiting. A test in the simulator is expected to need its peak in
``dv/test_cost.txt``, a run in Verilator its peak in ``dv/vl_test_cost.txt``
and a fifth more, a top-level Verilator build 2.4 GB,
a unit build 1.2 GB, a lint job 2.5 GB, a formal job its own figure and a
mutant row 1.5 GB (top level), 1 GB (unit bench) or 4 GB (proof). The jobs of
all six targets start in one order, the costliest first by the processor time
of their last run. A Verilator build counts as its estimate plus the longest
run that waits on it, so the top-level build starts first. The formal and
mutant runners are one job each, and each job that they start takes a further
slot from make, up to a quarter of the cores for the formal jobs and half of
them for the mutant rows (at least one each), so that make's own jobs always
find slots. The targets therefore overlap, and no target ends with a few
long jobs on an otherwise idle machine. Each target's summary follows the last
job of the pool and gives the target's wall time, from the start of its first
job to the end of its last plus the summary itself, and the processor time of
its jobs. ``.ci/run`` repeats these lines.

Where the time goes
-------------------

The eight-core run of commit 9768507 and the two-core run of release 1.1
(commit 11e1058) took these times. On two cores every target kept both cores
busy, so its processor time was about twice its wall time. On eight cores a
top-level test took two to three times the processor time of a run alone.

.. list-table::
   :header-rows: 1
   :widths: 16 16 14 54

   * - Target
     - Eight cores (processor time)
     - Two cores, release 1.1
     - Largest parts
   * - lint
     - 358 s (576 s)
     - 206 s
     - four Verilator runs with ``-Wall`` of about 2 minutes each
   * - elab
     - 10 s (16 s)
     - 7 s
     -
   * - test
     - 2,231 s (7,650 s)
     - 1,404 s
     - 38 top-level tests, each at least the 8,263 clocks of initialization
       but ``top_reset_ring``; ``top_reset_traffic_ci`` took 613 s
   * - coverage
     - 2,675 s (5,751 s)
     - 2,715 s
     - the top-level build (931 s, 1,029 s of processor time), the system
       bench's build behind it, 22 unit builds and 11 top-level runs
   * - formal
     - 1,223 s (808 s)
     - 240 s
     - the meter, parser and exact-match jobs, at most a quarter of the cores
   * - mutants
     - 2,107 s (4,364 s)
     - 1,523 s
     - the 8 proofs, 2 top-level rows, at most half of the cores

The whole eight-core run took 2,676 s. Its longest chain is the coverage
target's: the top-level build, the system bench's build behind it, and the
coverage run of ``top_system``.

The parts below were measured one run at a time or in pairs, on the shared
eight-core machine at load averages of 7 to 19 unless a figure says
otherwise. Processor time is user and system time.

.. list-table::
   :header-rows: 1
   :widths: 52 18 30

   * - Part
     - Processor time
     - Note
   * - Simulator, top-level test, reading to the start of the run
     - 2.5 s
     - 0.35 GB; ``top_short`` at a load of 0.2
   * - Simulator, the thread that compiles the design again at higher levels
       during the run
     - 34 s of 81 s (``top_short``, load 0.2), 45 s of 114 s, 54 s of 187 s
       (``top_throughput``)
     - the run's peak memory is 1.74 GB with the thread and 0.91 GB without
   * - Simulator, ``top_short`` with the simulator's cache filled by an
       earlier run
     - 107 s against 113 s
     - the reading took 0.16 s instead of 2.5 s; the compile thread took
       44 s against 45 s, so the cache keeps only the reading
   * - Verilator top-level build, empty ccache, two jobs
     - 988 s
     - 1.39 GB
   * - Verilator egress bench build, every block from ccache
     - 289 s
     - 10.9 MB of C++, peak 0.79 GB; its test module holds the egress
       tests only
   * - Verilator runtime, compiled by a unit build without ccache
     - 24 s
     - the same in every unit build; a top-level build compiles its own
   * - Unit build of ``csr`` (runtime compiled), of ``digest`` (runtime from
       ccache)
     - 70 s, 29 s
     - 0.35 GB
   * - Verilator run of ``top_short`` with coverage
     - 102 s
     - stage blocks 62 %, of which assertion sampling 20 %; the calls
       between blocks 12 %; parser engines 16 % (sampled profile)
   * - Formal jobs, three at once
     - 863 s in all
     - meter 209 s, parser 181 s, exact match 164 s, SALU 106 s, counter and
       egress admission 44 s each, ternary 27 s, ingress admission 19 s, the
       others 2 s each; the longest time limits go first and match this order
   * - The eight mutant proofs, two at once on four cores
     - 4,031 s in all; wall times: M54 1,133 s, M92 862 s, M102 776 s, M11
       651 s, M109 445 s, M46 353 s, M70 180 s, M52 99 s
     - each proof's processor time was 0.8 to 1.4 times its wall time; M54
       spent 204 s cutting partitions and 808 s in k-induction on one
       partition; three of M11's five partitions ran Yosys's SAT step to its
       limit, about 50 s each, before k-induction proved them

A run takes more processor time beside other work. The same tests took
these times in the cost lists, measured on a quieter machine, and at load
averages of 10 to 16. In the eight-core CI run the top-level tests took about
three times their cost-list time in wall time, which is this effect together
with the simulator's second thread, which then has no idle core. Four copies
of ``top_short`` (one thread each, pinned to four cores) took 120 to 136 s of
processor time each, and one copy alone on one of those cores 112 s, both at
a load average of about 20.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - Cost list
     - Loaded machine
     - Ratio
   * - ``top_table_bounds``
     - 66 s
     - 200 s
     - 3.0
   * - ``top_reset_traffic_ci``
     - 237 s
     - 745 s
     - 3.1
   * - ``top_throughput``
     - 80 s
     - 189 s
     - 2.4
   * - ``top_short`` in Verilator
     - 45 s
     - 102 s
     - 2.3

Changes and their savings
-------------------------

Each pair below ran side by side, so both runs saw the same load. Every run
of a pair passed, or was killed by the same error, in the same number of
clocks.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Change
     - Before
     - After
   * - Mutant runs build the simulator's code on the simulation thread
       alone (Tools, section Simulation)
     - M64 (``top_table_bounds``): 163 s, 1.90 GB; M87: 5.5 s
     - 126 s, 0.91 GB; 4.7 s
   * - The same for tests of at most 17,000 clocks and 90 s in
       ``dv/test_cost.txt`` (15 tests of the CI list)
     - ``top_short`` 113 s (not side by side), ``top_l2l3_ci`` 134 s,
       ``top_ternary_commit`` 161 s
     - 84 s, 112 s, 127 s
   * - Not taken: the same for longer tests
     - ``top_table_bounds`` 200 s, ``top_throughput`` 189 s,
       ``top_reset_traffic_ci`` 745 s
     - 193 s, 318 s, 959 s
   * - Verilator's evaluation code of the top level at ``-O2`` instead of
       ``-O1`` (``VL_OPT``)
     - build 988 s; ``top_short`` 102 s, ``top_l2l3_ci`` 120 s
     - build 1,028 s; 92 s, 105 s, with coverage data equal byte for byte
   * - Unit builds wait for one unit build, which puts the runtime in ccache
     - 24 s for every unit build that started beside the first
     - once
   * - A mutant proof holds one core instead of two
     - on two cores a proof left the second core idle (its processor time
       was 0.8 to 1.4 times its wall time)
     - a row runs beside it
   * - One pool for all targets, the costliest jobs first
     - each target ends on its longest jobs
     - the targets overlap

Simulator settings that did not pay: its checks off (133 s against 137 s
for ``top_short``), its cache (above), and its batch mode, whose rows share
only the reading of the sources. No CI length was shortened, so every test of
the CI list runs as before.

Estimate
--------

The whole CI has not been run with these changes. The estimate below takes
the last runs and removes the measured savings, scaled to the processor time
of the parts they touch. On two cores a target's wall time is half its
processor time. The eight proofs of the mutant table took most of the last
two-core mutant run, one at a time on both cores with the second core idle,
and now run one core each beside the other rows.

.. list-table::
   :header-rows: 1
   :widths: 14 14 48 24

   * - Target
     - Last two-core run
     - Change
     - Estimate, two cores
   * - lint, elab
     - 213 s
     -
     - 213 s
   * - test
     - 1,404 s
     - 15 short tests, a fifth of their 977 s of processor time
     - 1,306 s
   * - coverage
     - 2,715 s
     - runs 11.5 % of about 2,900 s, builds 4 % of about 1,100 s more,
       the runtime compiled once
     - 2,560 s
   * - formal
     - 240 s
     -
     - 240 s
   * - mutants
     - 1,523 s
     - proofs one core each beside the rows, top-level rows 23 % of about
       1,000 s
     - 800 to 1,000 s
   * - all
     - 6,095 s
     - targets overlap, no idle core at each target's end
     - 5,050 to 5,350 s (84 to 89 minutes)

On eight cores the targets of the last run (3,638 s) each took 1.9 to 2.9
times the processor time of the same target on two cores, shared among
eight cores. Every run takes more processor time beside seven others, and
part of the rest is each target's end, where fewer jobs than cores were left,
such as the mutant run, whose proofs each held two cores for one core's work.
The pool removes those ends, and the changes remove about 740 s of two-core
processor time. The estimate for eight cores
is 2,600 to 3,300 s (43 to 55 minutes): the low figure if the whole work runs
at 2.0 times its two-core processor time, the high one at 2.5. The critical
path of the pool, the top-level Verilator build and then the Verilator run of
``top_reset_traffic_ci``, is about 1,300 s, so the eight-core time is set by
the total work and its slowdown beside other runs, not by one long job. The
largest parts left are the Verilator runs of the top-level tests, the
top-level tests in the simulator, the proofs of M54 (over 800 s of
k-induction on one partition), M92 and M102 (258 and 1,427 partitions, one
per register bit, each started apart), and the initialization at the start of
every top-level test, 8,263 clocks, which is most of a short test in either
simulator.

Cost of a top-level test
========================

A top-level test runs on one simulator thread and compiles in a few seconds,
so its cost is the clocks it simulates. A test that loads the L2/L3 program
spends a fixed part before its first header: the initialization after reset
(8,263 clocks, one slot per RAM row) and the program load, which overlaps it.
Commands are held until initialization is done, so only register writes can
go ahead of it. The load writes its registers first (parser entries, the
registers of all twelve stages, deparser and digest), all within the
initialization, and then its table commands (instructions, action data, the
flip and the exact entries). These and the enable take the 2,177 clocks from
``init_done`` to the first header, which enters at clock 10,440. When the
instructions of each stage were written right behind its registers, the load
stopped at the first instruction command from clock 1,163 to 8,239, with the
registers of stages 1 to 11 still to write, and the first header entered at
clock 12,895.

The phases of ``top_flip`` run at very different speeds. The table gives
the processor time of each phase in one run with the earlier load order, on a
lightly loaded machine, with a progress message every 500 clocks added for
the measurement. Compilation took 2.1 s.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Phase of ``top_flip``
     - Clocks
     - Processor time
     - Clocks per second
   * - Initialization (reset to ``init_done``)
     - 8,263
     - 54.4 s
     - 152
   * - Rest of the program load, no traffic
     - 4,629
     - 15.6 s
     - 297
   * - Traffic (3,000 packets) and drain
     - 3,357
     - 10.0 s
     - 336

The initialization is two thirds of the run, and the block itself costs most
of it. The block alone, with its inputs idle and no testbench, ran its
initialization at 200 clocks per second and idle clocks after it at 1,150.
With the cover points of ``dv/cover`` bound in, the same run took 54 s of
processor time instead of 47 s. The testbench works only on transfers and
slots. Its monitor of the parser input copies the 6,436-bit slot when it
changes, which happened 11,739 times in the 16,249 clocks of ``top_flip``
(8,192 initialization slots, 3,000 packets, 203 control slots and the flips),
and the header source copies a 2,048-bit header once per transfer. Leaving
the reference model's packet step out changed the traffic phase by less than
the spread between runs (8.3 s without it against 7.2 s with it for clocks
13,000 to 16,000), so the model has no measurable share. The simulator's
value profile gave these change counts. It lists width, values and changes
per signal and no time, so the time split was measured by running with parts
left out, one run each.

Peak memory of a top-level run is 1.4 to 1.6 GB (2.1 to 3.1 GB with the formal
checkers bound), and the block alone reached 1.49 GB, so the memory is the
simulator's store for the design. It grows during initialization and then
varies between about 1.0 and 1.5 GB. The testbench's queues hold the packets
in flight and the headers waiting to be sent (at most 20,000 headers of 268
bytes, in ``top_throughput``).

Shortening the load saves 2,454 clocks in every test that loads the L2/L3
program, but these are idle clocks, the cheapest of a run. The pairs below
ran side by side on the same machine, each test from before the change
beside the same test after it. Processor time is user and system time of the
simulator, and clocks per second are clocks over processor time. The
machine was shared with other work, and the processor time of the same
``top_flip`` run ranged from 82 s to 139 s with the load on the machine. The
system time alone ranged from under 10 s to 45 s. The saving is therefore
given by the clock counts, which do not vary, and the processor times show
only that it is small.

.. list-table::
   :header-rows: 1
   :widths: 22 12 12 12 12 12 12 12

   * - Test
     - Load
     - Clocks
     - First header
     - Wall time
     - Processor time
     - Peak memory
     - Clocks per second
   * - ``top_flip``
     - before
     - 16,249
     - 12,895
     - 316 s
     - 139 s
     - 1.64 GB
     - 117
   * - ``top_flip``
     - after
     - 13,795
     - 10,441
     - 310 s
     - 132 s
     - 1.55 GB
     - 104
   * - ``top_throughput``
     - before
     - 33,104
     - 12,893
     - 195 s
     - 148 s
     - 1.45 GB
     - 224
   * - ``top_throughput``
     - after
     - 30,650
     - 10,439
     - 199 s
     - 135 s
     - 1.48 GB
     - 226
   * - ``top_l2l3_ci``
     - before
     - 15,275
     - 12,894
     - 78 s
     - 87 s
     - 1.39 GB
     - 175
   * - ``top_l2l3_ci``
     - after
     - 12,821
     - 10,440
     - 77 s
     - 85 s
     - 1.43 GB
     - 151

Each figure is from ``make run-one T=<test>``. The ``top_flip`` pair ran
while the machine was loaded, the other two while it was nearly idle, when a
run used more processor time than wall time because the simulator works on
helper threads beside its one simulation thread. Under heavy memory pressure
from other work the simulator three times left its fast mode and started a
run over from clock 0 in a slower one (``top_reads`` then took 656 s of processor
time and 0.74 GB instead of about 100 s and 1.5 GB). Such a run still
passes, but its time says nothing about the test.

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
       read-and-clear and its move past clocks that a re-entry claims, ready
       registered, intrinsic metadata, meter time with timestamps out of
       order and wrapping, bad headers, reset
   * - ``ingress_egress``
     - the ``ingress`` checks on the egress build, and every container and
       valid bit of every packet against the table of the egress admission:
       the copy's port, the TM fields and the ingress word of original,
       multicast and mirror copies and of copy kind 3, bad headers
       included, with the meter time taken from dequeue times
   * - ``csr``
     - every AXI4-Lite response, one write per two clocks, held commands and
       staging, held ring writes during a flip, refused changes, the
       initialization sequence, reset in mid-transaction, every error bit and
       counter with saturation, ``ERR_CLEAR`` and same-clock clears,
       ``PKT_IN`` and ``PKT_OUT`` started by a force a few counts short of
       0xFFFFFFFF and read at their largest value, at 0 after the wrap and
       beyond it, with writes refused and repeated reads unchanged
   * - ``parser``
     - the parse graph of Ethernet, VLANs, MPLS, IPv4 with options, IPv6,
       TCP, UDP and a loop; every error; deep and shallow packets at every
       spacing with exact latency and order; an entry rewritten 300 times
       under back-to-back traffic, every packet checked against one whole
       version
   * - ``exact``
     - cuckoo inserts to 89 % fill, lookups during moves, stash in both banks
       across flips, reads and read-and-clear under traffic, initialization,
       and for the rest of the stage the free offsets beside the gateway,
       SALU and ``LIVE`` registers, ``LIVE`` from reset, ``TERN_RANGE.clipped``
       at the ends of unchained and chained regions, accesses one past the
       end of each table, a selector table with every liveness bit 0, and a
       keyless table whose action runs both SALUs and the meter, with meter
       writes between its packets
   * - ``ternary``
     - all 256 indices, several matches (lowest valid wins), invalid entries,
       key lengths 5, 20, 21 and 40 bytes, chained entries with one half
       matching, entry and pair writes, reads and read-and-clears beside
       lookups every clock; regions per bank at the edges (first entry 0,
       the last entry or pair alone, count 1, count 0 with ``first``
       ignored, regions cut at the end, a chained region past the last
       pair), matches just below and just past a region never returned, the
       lowest index inside the region winning over a lower one outside,
       lookups alternating bank every clock with different regions, and
       random regions per bank in the random part
   * - ``salu``
     - every cell width single and paired, every comparator, condition,
       update op and output, alternating rows at distances 1 to 5, the same
       row every clock, control accesses 1 to 4 clocks from packet updates,
       every row compared at the end
   * - ``meter``
     - color-blind and color-aware marking at both bucket boundaries, the
       elapsed-time limit and wrap, the same meter every clock and alternating
       meters up to distance 7, profile writes, reads and read-and-clears 1 to
       6 clocks from packets
   * - ``counter``
     - the same pair every clock, alternating pairs, read-and-clear under
       updates, 64-bit wrap
   * - ``gateway``
     - every comparison op, masks, constants and containers, selects above
       223, valid bits, all 16 rows and four outcomes
   * - ``select``
     - the selector choice rule over all 16 valid and live combinations of
       primary and backup crossed with the way-0 row (no usable slot, one at
       each slot, several, usable slots outside a small group only or below
       it), group sizes 0 to 2 and 3 to 15, unaligned bases, windows 0, 18
       and above 18, both CRCs, ``o_row`` in the hash clock, liveness taken
       from the compare clock while it changes every clock, one index with
       new rows every clock, descriptor not valid, ``i_look`` low, reset in
       mid-traffic, and random lookups with shared liveness indices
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
     - the reference model against hand-computed values, the ternary region
       among them (its edges, count 0, regions cut at 256 entries and 128
       pairs, a region wholly past the last pair, the region and chaining of
       each bank across flips, and ``clipped`` from the shadow bank), and the
       selector (each choice, group sizes 0, 1, 2, 3, 14 and 15, an
       unaligned base, windows 0, 9, 18 and 25, the way-1 CRC and seed, a
       bucket index above the counter array, descriptors not valid and
       8 bits wide, kinds 5 to 7, the ``LIVE`` registers, and the clock from
       which a packet sees a ``LIVE`` write)
   * - ``layout``
     - every offset, field, code and size of the register header against
       the packages and against the numbers that the interface specification
       gives, with field positions found by packing one field as ones; the
       header may define no name that the bench leaves uncompared. All 244
       names of the header are compared in 874 items. Where the packages hold
       no field for a register (the parser entry word numbers, ``IN_FLIGHT``,
       ``STAGE_STATUS``, the width and reset value of the digest ``RATE`` and
       ``BURST``), the header is compared with the specification alone

The admission bench takes the build from its parameter ``DIRECTION`` (0 for
the ingress, 1 for the egress), which ``ingress_egress`` and
``ingress_egress_s2`` set with ``-GDIRECTION=1``. It instantiates the ingress
build without a parameter and reads the unit only at its ports, so a netlist
of either build can stand in for the RTL. The expected record of each packet
is built container by container in the package's byte numbering, and a
mismatch prints every container that differs. In the egress build every
field of the ingress word is drawn at random, and the run must see more
than 100 copies of each kind, more than 10 of kind 3 and more than 50 bad
headers.

Formal proofs
=============

``make formal`` runs the SymbiYosys jobs in ``formal/`` and prints one line
per property and one per job, giving how the job was decided (proved by
induction with its depth, or bounded with its depth) and its time against its
limit. Every job carries its own time limit as the ``timeout`` of its options,
and the runner refuses a job without one. The runner starts jobs while the
processor cores it may use and the memory free at its start hold them, the
jobs with the longest limits first. A job counts the memory named by a ``#
memory_mb`` line in its file (the parser names 3,500 MB, having peaked at 3.2
GB), or 1 GB, and an induction job on the SMT engine counts two cores, because
its base case and its step run at the same time. A property passes only when
its job ends in PASS and the property's own status is PASS. A failure, an
undecided induction, a missing status or a job over its limit fails the
target.

Each job is a small harness that drives the unit's inputs freely, assumes only
the rules that its neighbours keep (listed below), and asserts reset in the
first clock. The properties themselves are the concurrent assertions of the
checker modules in ``dv/sva/``, each a clocked assertion of one expression, so
the proof and the simulations read the same text. The checkers are bound to
their units and listed in the unit benches' file lists and in
``dv/tb/top_sva_tb.f``, which the top-level tests named ``*_sva`` use. These
are a copy of every full-length top-level test in the full list and
``top_l2l3_ci_sva`` in the CI list. The other top-level tests run without the
checkers, because they add about 70 % to a run's time and memory (see `Test
lists`_).

A proof by induction holds for every reachable state. A bounded proof of depth
*N* holds for every input sequence of *N* clocks that starts in reset. The
proof tool evaluates a concurrent assertion on the values sampled at the
previous edge, so the assertions are checked on the first *N* - 1 clocks. The
depths below cover the unit's pipeline and every forwarding distance: in the
counter (depth 9) checked accesses reach clock 5, one distance past the three
forwarding slots, and in the meter (depth 12) a row written in clock 1 is
followed by checked slots up to clock 6, one distance past the four forwarding
slots. The SALU depth is explained below. The depth given for a proof by
induction is the length of its induction step. The ingress is proved at full
size. The other units are proved at the sizes given below through their
parameters, and the key, value, mask and action widths of the ternary block
stay at full size.

Where a checker follows one entry (digest FIFO, ternary block), the solver
chooses the entry, so the proof holds for every entry. In simulation the
FIFO checker follows the next entry pushed after the followed one leaves, and
the ternary checker follows one entry drawn at every reset.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 16 36

   * - Unit and sizes
     - Assertion
     - Result
     - Assumed inputs
     - Property
   * - ``pzl_csr_axil``
     - ``a_axil_quiet_in_reset``
     - induction, depth 8
     - master holds each offer until it is taken
     - No channel is ready or valid in reset.
   * -
     - ``a_axil_one_write``, ``a_axil_one_read``
     - induction, depth 8
     -
     - A second write or read is never accepted before the first is
       answered.
   * -
     - ``a_axil_write_request``, ``a_axil_write_fields``
     - induction, depth 8
     -
     - The write request is raised exactly while both halves are held, from
       the clock the second arrives until the register block answers, with
       the accepted address, data and strobes.
   * -
     - ``a_axil_b_once``, ``a_axil_b_resp``
     - induction, depth 8
     -
     - Exactly one write response per completed write, in the clock after
       the register block answers, held with its answer until taken.
   * -
     - ``a_axil_read_request``, ``a_axil_r_once``, ``a_axil_r_data``
     - induction, depth 8
     -
     - The same for reads, with the read data held until taken.
   * -
     - ``a_axil_write_state``, ``a_axil_read_state``
     - induction, depth 8
     -
     - Channel registers agree with the one-deep model (strengthening).
   * - ``pzl_fifo``, depth 3 and 4, 2-bit entries
     - ``a_fifo_count``, ``a_fifo_valid_held``
     - induction (PDR)
     - no push when full, no pop when empty
     - Count and full flag follow pushes and pops. The head is valid only
       with entries stored.
   * -
     - ``a_fifo_head_latency``
     - induction (PDR)
     -
     - An entry stored before an edge and not popped at it is at the head
       after that edge.
   * -
     - ``a_fifo_followed_inside``, ``a_fifo_order``
     - induction (PDR)
     -
     - A followed entry stays inside until popped, and leaves at exactly the
       pop its place in order gives, with its data. Nothing is lost,
       duplicated or reordered.
   * - ``pzl_digest_stream``, 40-byte records (three beats)
     - ``a_axis_quiet_in_reset``, ``a_axis_hold``
     - induction, depth 6
     - FIFO head held until popped
     - ``tvalid`` is low in reset. A beat offered with ``tready`` low stays,
       unchanged, until taken.
   * -
     - ``a_axis_beat``, ``a_stream_pop_once``, ``a_stream_done``,
       ``a_stream_state``
     - induction, depth 6
     -
     - Every record leaves as its beats in order with the right bytes,
       ``tkeep`` and ``tlast``; it is popped once, after its last beat is
       loaded, and its end is reported once.
   * - ``pzl_ingress``, full size
     - ``a_ingress_quiet_in_reset``, ``a_ingress_ready_rules``
     - induction, depth 4
     - control request held until taken
     - No header or control request is taken in reset. The header port is
       ready only after a clock out of reset with initialization done, the
       ingress enabled and a credit held.
   * -
     - ``a_ingress_slot_order``, ``a_ingress_hdr_fields``,
       ``a_ingress_ctrl_fields``, ``a_ingress_one_slot``
     - induction, depth 4
     -
     - Every accepted header and control request leaves exactly once, in
       order, two clocks later, with its fields; no other slot leaves.
   * -
     - ``a_ingress_claim_first``, ``a_ingress_clear_gap``
     - induction, depth 4
     -
     - A clock claimed by a parser re-entry and the clock behind a
       read-and-clear take no slot.
   * -
     - ``a_ingress_gap_unclaimed``, ``a_ingress_gap_owed``
     - induction, depth 4
     -
     - After a read-and-clear no slot is taken until a clock that no
       re-entry claims has passed idle, so a claimed clock never stands in
       for the idle clock. The design's owed flag agrees (strengthening).
   * -
     - ``a_ingress_credits``, ``a_ingress_credit_overflow``
     - induction, depth 4
     -
     - Credits follow grants and accepted headers, never exceed 4,095, are
       never below one when a header is taken, and a grant at 4,095 raises
       the overflow flag.
   * -
     - ``a_ingress_ctrl_bound``, ``a_ingress_ctrl_state``
     - induction, depth 4
     -
     - Under any header traffic a waiting control request is taken by its
       second clock, plus one clock for each clock meanwhile that a re-entry
       claims or that is owed to a read-and-clear.
   * -
     - ``a_ingress_record_valid``, ``a_ingress_record_data``
     - induction, depth 4
     -
     - A packet slot, a bad header included, leaves with exactly the
       intrinsic containers of the ingress table valid, holding the fields
       sampled with its header, and every other container zero and invalid.
   * -
     - ``a_ingress_meter_time``
     - induction, depth 4
     -
     - The meter time is the wrap-safe running maximum of the accepted
       timestamps (strengthening).
   * - ``pzl_ingress``, egress build, full size
     - every assertion of the ingress build
     - induction, depth 6
     - control request held until taken
     - As above, with the record of the egress admission table: the copy's
       port, the TM fields and the ingress word sampled with the header,
       the drop and digest containers zero, and every egress intrinsic
       container valid on every packet slot.
   * - ``pzl_tcam_encoder``, 256 entries in groups of 16
     - ``a_enc_hit``, ``a_enc_lowest``
     - induction, depth 3
     - none
     - The result hits exactly when an entry matches, and its index is the
       lowest matching one.
   * - ``pzl_ternary``, 4 entries (two pairs), full key, entry and action
       widths
     - ``a_tern_idle``, ``a_tern_lowest``, ``a_tern_winner``,
       ``a_tern_region_hit``, ``a_tern_region_miss``
     - induction, depth 6
     - one access per clock, one operation per control slot, indices in
       range, a lookup chained as its bank's region, and a bank's region
       unchanged in the clock after a lookup of that bank (the stage
       changes a bank's settings only while it is the shadow bank)
     - For any entry, chained or unchained, and any region of either bank:
       if it matches a lookup inside the region of the lookup's bank, the
       result hits at it or at a lower index; no result hits outside that
       region, and a miss means no valid entry inside it matches; if it
       wins, it matched, and the action fields are those it held when the
       lookup compared, never a mix of an old and a new entry. No result
       hits without a lookup.
   * -
     - ``a_tern_bank_shadow``, ``a_tern_fields_shadow``
     - induction, depth 6
     -
     - The value, mask and valid bit of both entries of the followed pair
       equal their shadow, and the action fields that the followed entry
       will read once the writes in flight have landed equal its shadow
       (strengthening).
   * - ``pzl_salu``, 4 rows
     - ``a_salu_row_order``, ``a_salu_cells``, ``a_salu_unit_only``,
       ``a_salu_replace``, ``a_salu_ctrl_read``
     - bounded, depth 9
     - one request per clock, clear only with read
     - Every packet's cells, the row its new cells are merged into and every
       control read equal the row as left by every earlier request of that
       row in slot order, at distances 1, 2 and 3 or more, for every cell
       width single and paired. A packet changes no bit outside its cells,
       and control writes and clears replace the whole row.
   * - ``pzl_counter``, 4 pairs
     - ``a_counter_order``
     - bounded, depth 9
     - one request per clock, clear only with read
     - Every packet update and control read takes the pair equal to the
       updates (one packet, its bytes), writes and clears before it applied
       one at a time in slot order, at distances 1 to 4.
   * - ``pzl_meter``, 2 rows, symbolic token update
     - ``a_meter_read_order``, ``a_meter_color_order``
     - bounded, depth 12
     - one request per clock, clear only with read
     - Every control read of a written row returns, and every packet colors
       from, the row equal to the writes, clears and packet updates before
       it applied one at a time in slot order, at distances 1 to 5.
   * - ``pzl_exact``, 2 rows per way, 4 stash entries per bank, keys of
       four values
     - ``a_exact_resident_hit``
     - bounded, depth 12
     - one slot per clock, rows in range, clear only with a way read and an
       idle clock behind it, no stash command in a lookup's compare clock
     - A lookup whose two rows have been written or cleared, and whose key is
       in a valid entry of those rows or of the stash as the writes of the
       slots ahead of it left them, hits with the action fields of the first
       such entry (ways before stash). This covers a cuckoo move: the key is
       found in every clock before, between and after its copy and the
       overwrite of its old place.
   * - ``pzl_select``, full size
     - ``a_sel_row``, ``a_sel_hit``, ``a_sel_choice``, ``a_sel_fields``,
       ``a_sel_res_idx``
     - induction, depth 4
     - none
     - With the CRCs, window, descriptor, both way rows and the 512-bit
       liveness vector free in every clock, the row of every lookup is
       bits 13:3 of the bucket index, and three clocks later the hit, the
       choice (primary, backup, row fallback or miss), the action fields and
       the resource index are those of the choice rule. The checker writes
       the mask as 2\ :sup:`size` - 1 and the window as a part select, where
       the unit uses a thermometer mask and a shifter.
   * - ``pzl_parser``, 2 engines, 2 entries, extraction free
     - ``a_parser_order``, ``a_parser_result``
     - induction, depth 20
     - a claimed slot is left empty, parse depth chosen in reset and held
     - In shallow and deep mode, with packets that finish in the first
       pass, re-enter or run out of depth, and with input slots claimed by
       re-entries, every slot leaves exactly once, in arrival order, with
       its tag, exactly 6 (shallow) or 14 (deep) clocks after it arrived, so
       a deep parse ends within 14 clocks. Every packet leaves with its parse
       result. At full size the same checker binds with 18 and 38 clocks.
   * -
     - ``a_parser_claim``
     - induction, depth 20
     -
     - Every claimed input slot is taken by a re-entry exactly 4 clocks
       later, and no re-entry takes a slot that was not claimed.

The admission checker builds the expected intrinsic record of each packet
from the fields it samples with the header, container by container from the
table of its direction, and keeps its own meter time. The job
``pzl_ingress_egress`` proves the egress build through the harness's
``DIRECTION`` parameter. Its depth of 6 lets the base case carry a packet from
reset to the output (a credit, the registered ready, the header taken and two
clocks in the unit), so a wrong record ends in a counterexample from reset.
At depth 4 the same fault leaves only the induction step failing, which the
runner also reports as a failure. The egress build's own assertions in
``pzl_ingress`` compare the containers with the fields two clocks back and
run in simulation only.

The ternary proof runs at four entries, two pairs that can each be chained,
with the key, value, mask and action fields at full width. The checker follows
one entry and keeps a shadow of both entries of its pair in slot order. Two
strengthening assertions tie the block to that shadow: the banks hold the
shadow's value, mask and valid bit for the pair, and the action row that the
pair's map gives the followed entry, or a write to it still in flight at
positions 3 and 4, holds the shadow's action fields. With them the induction
step needs 6 clocks, about the length of one lookup. The bounded proof at 256
entries that this replaces had not decided depth 8 in 8 minutes. The encoder
is proved for all 256 entries on its own, and the ternary assertions run at
full size in the ternary benches and the ``*_sva`` top-level tests. The
strengthening assertions read the action RAM's flop array, so the checker
binds only to the flop build of the RAM wrapper, which every simulation uses.

The SALU and counter checkers learn a row from its first access, because the
arrays have no reset. The SALU checker compares a slot one clock after the
loop, when the slot ahead has reached its in-order model. It takes a packet's
new cells from the row written to the array, so the cell arithmetic is
checked by the ``salu`` bench and not by the proof. Depth 9 covers requests
entering in the first six clocks after reset, enough for a row written and
then read at each distance. The counter checker computes the sums itself.

The meter checker follows a row from its first control write, applies each
slot's write, clear or packet update in turn, and compares the control reads
and the packet colors with the result. With the exact refill product the
solver had not finished the first clock with a checked slot after three
minutes, and with the elapsed time kept in a symbolic refill it was still in
clock 10 of 12 after two minutes, each clock taking several times the one
before. The meter job therefore reads formal stand-ins for
``pzl_meter_refill`` and ``pzl_meter_bucket``, whose token update is a
symbolic function of the old tokens, the rate mantissa, the burst size and the
packet length, and the checker takes the same function under
``PZL_METER_SYMBOLIC``. The proof covers which header and tokens every slot is
given, the color selection and the write-back, but not the refill, the cap or
the elapsed time, which the ``meter`` bench checks against the exact update.
The job reads the design with ``SYNTHESIS`` defined, because the meter's own
assertions on the refill terms and the capped buckets do not hold for the
stand-ins.

The exact-match checker keeps a shadow of the ways and the stash. A way write
enters the shadow two clocks late, in the compare clock of a lookup issued
with it, and a stash write in its own compare clock, so each lookup is
compared with exactly the writes ahead of it in the stream. A row counts only
once it has been written, cleared or initialized, because the ways have no
reset. The proof is bounded at depth 12, in which a row can be initialized,
the key written, copied and overwritten, with a lookup in the clock before,
between and after the two writes, and the last of these still checked. Keys
are limited to four values in the proof because with free 128-bit keys the
last clock alone ran for minutes. The action fields and valid bits stay
free. The ``exact`` bench makes about 1,800 moves per run with the checker
bound.

The parser proof runs at two engines and two entries through the parser's
parameters. A re-entry takes the engine input 4 clocks after its claim and
meets fresh slots on either side, and the second engine applies the
extractions of the first. A slot is reduced to its kind, its next-table field
as the tag and the first eight bytes of its header, with the rest of the slice
and the PHV zero. The ring may commit any entry, so the solver chooses which
packets finish, re-enter, miss or run short, in either engine and either pass.

The job reads a formal stand-in for the extraction, whose PHV is a free value
in every clock. The extraction writes only PHV data, which decides no slot's
path, and the tail sets the parse-result containers after it, so the proof
holds for any extracted data. The real extraction took about three minutes to
read and prepare and made each clock of the proof several times slower. The
extraction datapath and its reach are checked by the ``parser`` benches. The
claim assertion ties the claims to the re-entry registers, and with it the
induction step needs 20 clocks, six more than a deep parse. Without it the
step had not closed at 11 clocks when the run was stopped after four and a
half minutes. The checker runs in every parser and ``*_sva`` top-level
simulation.

Coverage
========

``make coverage`` runs the coverage list (``COV_TESTS`` in ``dv/tests.mk``)
in Verilator, with line and branch coverage of ``rtl/`` and the cover points
below. The list holds every unit bench and eleven top-level tests of the CI
list: ``top_l2l3_ci``, ``top_stateful_idle``, ``top_table_meet``,
``top_deep_parse_ci``, ``top_salu_ctrl_race``, ``top_flip``,
``top_tm_backpressure``, ``top_table_update``, ``top_counters_meters``,
``top_ternary_flip_ci`` and ``top_system``, which also builds the egress top.
It merges the runs and prints line and branch coverage per file, per unit
(folder of ``rtl/``) and in total, then every cover point with its hit count.
It fails if either total is below 90 %, if a cover point is never hit or is
missing from the data, or if a test fails that is not listed in
``dv/known_failing.txt`` or ``dv/vl_known_failing.txt``. The simulation models
of the RAM macros are left out of the figures. A line or branch point counts
as hit when any instance in any test hit it.

The eleven tests were chosen from a coverage run of the whole CI list (all but
its checker-bound copy) on commit 0e134fd: they hit every line, branch and
cover point that the 71 runs of that list hit together (2,409 of 2,424 lines
and 618 of 625 branches after the exclusions, and all 36 cover points, each
at least nine times), so the other top-level runs added no point. Their runs
take about a quarter of the processor time of the whole list in Verilator,
and the egress bench is not built. ``top_reset_traffic_ci`` alone took 1,075 s
of processor time in that run, on a loaded machine, and was stopped by the
wall-clock limit of 1,800 s. The rest of the CI list runs in Verilator in
``make vl-test`` (``VL_TESTS``, which ``make vl-test VL_TESTS="..."`` narrows),
outside CI. When the RTL or a test of the list changes, a run of ``make
coverage COV_TESTS="$(VL_TESTS)"``, merged per test, shows again whether the
list still hits every point of the whole list.

Every exclusion is a line range, or one branch arm on it, in
``dv/coverage_exclusions.txt`` with its reason. Only code that no legal
stimulus reaches is excluded, and an excluded point that a test hits fails
the report.

The top-level tests run from one build, in which the stage, the parser
engine, the parse entry store and the deparser are verilated once per
parameter set and linked in as blocks of their own. A unit inside one of
these blocks is built with it.
The testbench cannot name signals inside such a block, so in this build each
SALU, counter and meter RAM keeps a copy of its rows on the C side through
DPI (``dv/tests/pzl_test_peek.sv``, listed in ``dv/tb/verilator.f``, which
only the Verilator build reads). The copy is taken in full at time 0 and
then one row after each write, read back from the array itself. It trails
the RAM by one clock, so the end-of-test comparison waits two clocks before
it reads the copy. The simulator does not compile the copy and reads the rows
by name, and the rows are checked against the model in the same way in both.
The top-level build keeps the testbench's functions and tasks as
calls rather than inlining them, and has its own main
(``dv/tb/verilator_main.cpp``), which writes the coverage data before the final
blocks run, because the final block of each separately built block deletes
that block's model and its counters.

Builds and runs share the job pool (see CI run time). The top-level builds
start first, and the egress and system builds follow the plain one, so that
they can take its blocks from ccache (the egress build took 182 of its 194
compiles from it). When both are asked for, the checker-bound top level is
built after the plain one and takes from ccache the blocks that carry no
checker. The unit builds follow one unit build, which puts the Verilator
runtime in ccache. The evaluation code of the top level is compiled at
``-O2``. A unit bench runs for seconds, so its evaluation code is compiled
without optimization, except in the parser and exact-match benches
(``VL_OPT_TESTS``, at ``-O1``), whose runs would then take several times as
long. The C++ files are cut at 50,000 statements (``VL_SPLIT``),
because every file costs the compiler about half a second before its first
line. The test sequences of the top level (the files of ``pzl_test`` other
than its classes) run once and are compiled without optimization
(``VL_TEST_OPT``, set in ``dv/vl_test_opt.mk``). Neither setting changes the
model that Verilator writes, its coverage points or its assertions. Verilator
inlines the egress bench's smaller test module, so its sequences are compiled
with the rest. ``make vl-test-cost`` writes the processor time and peak memory
of each test of the last coverage run to ``dv/vl_test_cost.txt``, and the
runs are handed to make longest first by it.

One ``make coverage`` from a clean clone with an empty ccache, at three jobs
on a shared eight-core machine at a load of 12 to 27, took 4,515 s of wall
time and 6,723 s of processor time, and no process passed 1.8 GB. The
builds and runs took the processor time below, and the merge, the report
and make itself the rest. The CI list then held 31 top-level tests,
``top_l2l3_ci_sva`` among them and ``top_table_meet`` not yet, so that run
made the checker-bound build, which the coverage run now leaves out.

.. list-table::
   :header-rows: 1
   :widths: 60 20

   * - Part
     - Processor time
   * - Top-level build
     - 939 s
   * - Checker-bound top-level build, shared blocks from ccache
     - 510 s
   * - 21 unit-bench builds
     - 1,349 s
   * - 31 top-level runs
     - 3,252 s
   * - 33 unit-bench runs
     - 190 s

Verilator does not count a case arm or branch whose only statement is a
``return`` inside a function, even where the arm runs. Such points show as
holes (the compare and replicate functions of the SALU, for example) and are
not excluded.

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
     - an entry write with lookups in the clocks before and after it
   * - ``c_ternary_lowest_match_outside_region``
     - ternary
     - a lookup whose lowest matching entry lies outside the region of its
       bank
   * - ``c_exact_lookup_beside_write``
     - exact
     - a way write or clear with lookups in the clocks before and after it
   * - ``c_exact_key_in_two_places``
     - exact
     - a lookup that finds its key in two places, as during a cuckoo move
   * - ``c_exact_stash_hit``
     - exact
     - a lookup answered from the stash
   * - ``c_select_primary``
     - selector
     - a lookup that takes its primary bucket
   * - ``c_select_backup``
     - selector
     - a lookup that takes its backup bucket
   * - ``c_select_fallback``
     - selector
     - a lookup that takes a primary of its group from the same way-0 row
   * - ``c_select_miss_valid_desc``
     - selector
     - a lookup with a valid descriptor and no usable bucket
   * - ``c_select_miss_invalid_desc``
     - selector
     - a lookup whose descriptor container is not valid
   * - ``c_select_size_0``
     - selector
     - a lookup with a valid descriptor of size 0 (one bucket)
   * - ``c_select_size_14``
     - selector
     - a lookup with a valid descriptor of size 14, or a larger size taken
       as 14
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

``top_table_meet`` is written for the two write-beside-lookup points: it
rewrites ternary entries and exact rows that the traffic looks up while a
header is offered on every clock.

The two write-beside-lookup points are written as a write between two
lookups in consecutive clocks. A lookup and an entry write in the same clock,
the form of the ternary unit bench, cannot occur in the block: one slot, a
packet or a control slot, enters a unit per clock, and the exact ways take a
lookup and a way write as requests of the same clock. The zero of a
read-and-clear is written in the idle clock that the ingress leaves behind
the slot, so it has no lookup beside it. ``top_table_meet`` writes both kinds
of entry with a header offered on every clock and reaches both points (32 and
48 times in ``make coverage``), and ``top_ternary_commit`` and
``top_table_update`` reach one each.

Mutants
=======

``dv/mutants/mutants.tsv`` holds deliberate test bugs, one-line faults drawn
with ``shuf`` across the units by ``dv/mutants/draw.py``. The first 30 were
drawn over the units built first, and later draws added rows for each unit as
it was built and for the lines that a rework changed (``--since``). A row
gives the file, the line, the old and the new text, and the test that catches
it. That test is the shortest one seen to kill the row, a unit bench where
one does and otherwise a top-level test. The stage has no bench of its own,
but the ``exact`` bench drives a whole stage, so it is the test of the rows in
the stage's decode, register, state and result logic and of M103 in the
package. Five rows keep a top-level test. M108 lies in ``pzl_core.sv``, which
no unit bench builds. M52, M54 and M109 are proved equivalent and M97 is
waived (see below), and no test kills them. The line number is where the line
stood when the table was last updated, and the runner applies a row to the
nearest line that holds its old text.

A row leaves the table only when it does not build, or when its line is gone
and no other line does the same job. When a rework rewrites the line of a
row, the row keeps its id and its fault, and its old and new text move to the
line that now does that job. The rows below have been carried in this way.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Row
     - Line it was drawn on
     - Line it is applied to now
   * - M02
     - the valid bit of the upper meter time container in the output slot
       of ``pzl_ingress.sv``
     - the same bit in ``common_phv``, the containers that both directions
       write (line 259)
   * - M26
     - the write-data register ``wdata_r`` of ``pzl_action_fetch.sv``, shared
       by the action-data and instruction RAMs
     - the action-data write register ``ad_wdata_r`` of the same file
       (line 42)
   * - M36
     - the row compare of ``pzl_tcam_bank.sv``
     - the part compare of the same file (line 63)
   * - M49, M50
     - the slot decode in ``pzl_stage.sv``
     - the same lines in ``pzl_stage_decode.sv``
   * - M51
     - the container compare of the SALU output decode in
       ``pzl_stage_out.sv``
     - the container compare of ``salu_hit_a1`` in ``pzl_stage_state.sv``
       (line 153)
   * - M52
     - the SALU loop of that decode
     - the SALU loop of ``salu_hit_a1`` (line 152)
   * - M79, M80, M87
     - the output merge in ``pzl_stage.sv``
     - the same lines in ``pzl_stage_state.sv``
   * - M86
     - the meter's ``i_ctrl_read`` connection in ``pzl_stage.sv``
     - the renamed ``i_meter_read`` connection, with the same fault
   * - M74
     - the header-ready term ``!ctrl_slot_nxt & !clear_gap`` of
       ``pzl_ingress.sv``
     - the same term with the owed idle clock, ``!ctrl_slot_nxt & !gap_due``
       (line 169)

M26, M36, M51 and M52 had left the table with their lines and were put back
under their own ids. The job of the shared write-data register is now split
between ``ad_wdata_r`` and the instruction registers ``instr_wdata_r``, and
M26 is applied to the first. M37 (an odd ternary entry that matches only when
chained) also left with the reworked ternary compare. The same fault on the
line that replaced its own was later drawn as M93, which stands for it. M22
and M48 are one fault on one line, because M48 was drawn on the line that M22
already held. Both rows are kept, each with its own test. M98 and M99 were
drawn (``--since``) on the lines that the owed idle clock of the ingress
changed, and M98 came out as the same fault on the same line as the carried
M74.

The line numbers of every row were once set again to where the lines stood,
which showed that M05, M07 and M32 had until then been applied to another
line with the same text. The test column of the top-level rows was later set
to the shortest test seen to kill each row.

``make mutants`` applies each row to a copy of the tree and runs its test at
one simulator thread, and the simulator ends the run at the first error. A
row is killed when its test fails at run time, by a check, an assertion or
the bench's cycle watchdog. A build error or a wall-clock time-out is not a
kill. Rows run side by side in the job pool (see CI run time), with one core
each and 1.5 GB for a top-level test, 1 GB for a unit bench and 4 GB for a
proof, and the proofs and top-level rows start first, the top-level rows by
the cost of their tests. A proof lets eqy run two strategies at a time, but
its processor time was 0.8 to 1.4 times its wall time, so it holds one core.

Rows that cannot change the design are listed in
``dv/mutants/equivalent.tsv`` with the argument, the module that is proved
and the submodules that both copies keep as black boxes. ``make mutants``
proves each of them equal to the design with eqy instead of simulating it.
Both copies are elaborated with arrays as registers and keep the names of
ports, register outputs and black-box pins only, so eqy cuts the design
there and a range guard is proved together with the logic that drives its
index. Each partition is first given to Yosys's SAT induction at depth 2 for
up to 30 seconds, then to k-induction at depth 2, and to property-directed
reachability at depth 5 where induction gives no answer.
``dv/mutants/eqy`` holds the partition rules of modules whose wide ports or
arrays would otherwise give one partition per bit or per row.

Waived rows, at most two, are in ``dv/mutants/waived.tsv`` with their
reasons. A row whose proof is known to give no answer within a run is listed
as ``mutant_ID`` in ``dv/known_failing.txt`` with the reason, and is reported
as known open without being run. ``make mutants`` reports killed, proved,
waived and known open rows apart, with their counts, the time of each row and
of the whole run, and fails on a survivor, a proof that fails or gives no
answer, or a row it could not judge.

M100 to M103 were drawn (``--since``) on the lines that the ternary region
added. The draw found candidate lines only in the region mask of
``pzl_ternary.sv`` and in the ``clipped`` function of ``pzl_cfg_pkg``, since
the stage's new register decode and wiring hold no operator of the list.
M100 and M101 are killed by the ``ternary`` bench and M103 by the ``exact``
bench, which reads ``TERN_RANGE.clipped`` at the ends of the region. M102
widens the loop of the region mask function by one entry, whose mask bit
falls past the end of the mask, and is proved on ``pzl_ternary`` with its two
entry banks, encoder and RAM as black boxes.

M104 to M109 were drawn (``--since``) on the lines of the egress admission and
the pipeline core. M104 and M105 clear the valid bit of an egress-only
container, a line that only the egress build has, and the ``ingress`` bench
runs them without an error, so ``ingress_egress`` kills them. M106 inverts the
choice of build and M107 sets every container of the common record, and
``ingress_egress`` kills both. M108 builds every stage but stage 0 as the
first stage in ``pzl_core.sv`` and is killed by the stage assertion of the
first-stage build in the first clocks of ``top_l2l3_ci``. M109 ties the TM
fields of the ingress top to ones instead of zeros, which the ingress build
never reads, and is proved on ``pzl_top`` with the control unit, parser,
stages, deparser and digest unit as black boxes. Its partition rules
(``dv/mutants/eqy/pzl_top.eqy``) merge the buses between the boxes, the
admission registers and the outputs, which leaves eight partitions. The
package's only candidate lines are the two values of ``direction_e``, where
every operator of the list gives two names the same value, which does not
build, so no row was drawn there. The control unit's new lines and
``pzl_egress_top.sv`` hold no operator of the list, so no row needs an egress
top-level test.

M52 is proved on ``pzl_stage_state`` with the two SALUs, the counter and the
meter as black boxes. The same proof applied to M51, whose container compare
sits on the next line, ends with the laid-over outputs different, so the
setup can fail. M97 is the one waived row. It widens the reset loop of the
stage-bus taps to a tap that does not exist, and its waiver gives the proofs
tried on the stage. M30 was waived with a similar argument and is now killed.
The extra byte slot that it builds takes laid-over data from past the end of
the byte array, and the assertion of that slot fails on the unknown value.

Gate level
==========

``make gate`` runs each routed unit of ``make pnr`` under its own unit bench,
with the kit's ASAP7 cell models without timing and every register unknown at
the start. A unit laid out at reduced sizes runs its bench at the same sizes.
The sizes in its file in ``syn/units`` are passed to the bench as parameters,
and the wrapper around the netlist stops the run when the bench asks for other
sizes. The benches then leave out what cannot fit:

- The deparser bench at 4 emit entries skips the test parse graph, which needs
  44 entries, and expects no header to reach the 256-byte cut. Its latency
  falls to 3 clocks, one register for each halving of the emit program.
- The digest bench at 2 types and 4 fields uses the reduced field register
  map (one type every 16 bytes) and a decision latency of 4 clocks, and
  expects records of types 1 and 2 only.
- The VLIW bench at 8 slots per container group takes each slot's A operand
  from the first 8 containers of its group and expects the containers past the
  slots to leave as zero and not valid.
- The parser bench at 16 entries runs random graphs in both modes, a reset in
  traffic and the entry swap instead of the test parse graph. For the engine
  netlist (one extraction, 64 slice bytes) the graphs enable only the first
  extraction, packets are at most 64 bytes long and the entry swap is left
  out. The engine netlist also stands in for the first engine, which is built
  without the extraction step, because the bench checks that no context
  reaches the first engine with an extraction pending.
- The ternary bench at 16 entries checks every one of its 16 indices and 8
  pairs, and draws the rows of its initialization check among them.
- The control unit bench leaves out the wrap of ``PKT_IN`` and ``PKT_OUT``
  (``COUNTER_PRESET`` 0), because it starts the counters near their largest
  value by a force on the RTL's counter registers, which the netlist does not
  have under those names. It prints that the check was not run.

``make gate-top`` runs one top-level test (``top_l2l3`` unless
``GATE_TOP_TEST`` names another) with one stage's synthesized netlist in place
of that stage's RTL and the rest of the block in RTL. By default the netlist
is the one that ``make synth`` builds for stages 1 to 11, placed in stage 2,
which holds the IPv4 route table of the L2/L3 program. Every packet of the
test passes through it. The netlist is simulated
with the kit's ASAP7 cell models without timing and with the RAM macros'
simulation models of ``rtl/mem/macro_models``. A configuration
(``dv/gate/pzl_top_gate_cfg.sv``) takes the instance
``g_stage[GATE_STAGE].u_stage`` from the netlist and everything else from the
RTL. Every register of the netlist and of the RTL starts unknown, because the
run is given no initial values and no random start state, and the test's own
reset is the first thing the block sees.

The netlist has no parameters, but the top still sets them, so
``dv/gate/pzl_top_gate_netlist.py`` copies the netlist with the RTL module's
parameter list and adds an elaboration check that stops the run when the
instance's parameters differ from the ones the netlist was built with
(``GATE_BUILT``, the defaults otherwise). The script also refuses a netlist
whose ports differ from the RTL module's. With ``GATE_MODULE`` and
``GATE_INSTANCE`` a unit of the stage stands in instead of the whole stage.

A checker bound into the testbench samples the block's control outputs at
every falling clock edge from the first clock after the first reset to the
end of the test. These are ``o_hdr_ready``, ``o_tm_valid``,
``o_axil_awready``, ``o_axil_wready``, ``o_axil_bvalid``, ``o_axil_arready``,
``o_axil_rvalid``, ``o_axis_tvalid`` and ``o_irq``. Data outputs count only
under their valid and are not sampled. An unknown value is a test error. The
target passes only when the simulation exits 0, the test ends in ``PASS`` and
the checker reports at least one clock and no unknown value. A test that
compares the stateful rows by name fails with a netlist in the stage, because
the netlist has no such names.

The table gives the runs of ``make gate-top`` so far. Each ran on one
simulator thread on a shared machine. In RTL alone, the same test from
unknown state takes 163 s and 1.7 GB.

.. list-table::
   :header-rows: 1
   :widths: 30 18 32 10 10

   * - Netlist
     - Instance
     - Result
     - Wall time
     - Peak memory
   * - Stage for stages 1 to 11, current RTL (1,250,338 cells)
     - ``g_stage[2].u_stage``
     - PASS, 3,000 packets compared with no mismatch at latency 136, every
       control output known in all 14,944 clocks after reset
     - 212 s
     - not recorded
   * - Stage for stages 1 to 11, earlier RTL (1,274,693 cells, 606 RAM
       macros)
     - ``g_stage[2].u_stage``
     - PASS, 3,000 packets compared with no mismatch at latency 136, every
       control output known in all 18,825 clocks after reset
     - 482 s
     - 8.6 GB
   * - SALU (64 register-file macros)
     - ``g_stage[0].u_stage.u_salu0``
     - PASS, the same counts (the L2/L3 program uses no SALU)
     - 494 s
     - 2.3 GB

The stage run needs more memory than any other top-level test, and
``make gate-top`` is not part of the test command.
