=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan later added the cases
marked R2, and a fault found during design is marked D. The rework of the
read-modify-write loops and the registered stage boundary were reviewed the
same way, and their cases are marked L and B, as was the banked ternary
region, whose cases are marked T. The plan's egress pipeline was reviewed
by one reviewer with the requirements, the plan and the ingress
specification, and its cases are marked E. The selector match kind was reviewed
by one reviewer with the requirements, the plan with its selection section
and the specification, and its cases are marked S. The table keeps each
failing case, its severity, the fix, and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 26 24

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A ternary entry committed in one clock gives packets up to three slots
       behind it an old match with a new action.
     - data corruption
     - Each part of an entry is written where packets read it.
     - ``top_ternary_commit`` (commits to entries that traffic hits, chained
       and unchained, every packet checked whole old or whole new, torn
       lookups counted); ``ternary`` unit bench (writes beside lookups every
       clock).
   * - 2
     - A posted flip let ring writes for the next update reach the shadow bank
       before the marker and become live with it.
     - data corruption
     - A flip completes at the deparser, and ring writes to banked registers
       of stages in its mask are held until then.
     - ``csr`` unit test (held ring writes); ``top_flip`` test.
   * - 3
     - In deep mode a header admitted in the slot that a re-entry needs
       collides with it.
     - data corruption
     - The re-entry is announced four clocks ahead and the ingress leaves that
       slot idle.
     - ``parser`` unit test (every spacing); ``ingress`` unit test (claim
       lead); ``top_deep_parse_ci``, and ``top_deep_parse`` in the full list;
       ``make formal`` (``pzl_ingress``, ``a_ingress_claim_first``, proved by
       induction).
   * - 4
     - A parse transition needs three to four clocks at the plan's figures,
       giving a worst program of 168 to 184 clocks.
     - missed latency target
     - Two-clock transition with the extractions outside the loop.
     - Synthesis of one parser engine (``make synth``); ``top_latency``.
   * - 5
     - A stash shared by both banks makes a flip between two exact tables with
       different stash contents hit stale entries.
     - data corruption
     - One stash per bank, chosen by the packet's bank.
     - ``exact`` unit test (stash in both banks across a flip).
   * - 6
     - State addressed by match location follows the location after a cuckoo
       move.
     - data corruption
     - Each entry carries a resource index that moves with it.
     - ``exact`` unit test (the resource index moves with the entry);
       ``top_random_program_ci_s3``, and ``top_random_program_s1`` to
       ``_s4`` in the full list (cuckoo moves under traffic to keys with
       SALU, counter and meter state, all rows checked at the end).
   * - 7
     - A meter hit twice one clock apart refills twice from a stale
       last-update time.
     - data corruption
     - Forwarding of the last-update time into the refill step.
     - ``meter`` unit bench (the same meter every clock and alternating
       meters at every distance up to 7); ``top_counters_meters``.
   * - 8
     - Reading every register cell through the control port at the end of a
       test takes millions of clocks.
     - missed CI budget
     - Cells compared through the RAM models, touched cells also read through
       AXI4-Lite.
     - Every stateful top-level test compares all SALU, counter and meter
       rows through the RAM models and reads the touched rows through
       AXI4-Lite; ``top_reads`` reads every table kind.
   * - 9
     - Two ways of one-entry rows fill to about half before inserts fail.
     - missed capacity
     - Rows of two entries, plus the stash.
     - ``exact`` unit test (cuckoo inserts to about 89 % fill).
   * - 10
     - A parse-depth change with a control slot in flight could lose the slot
       and leave busy set.
     - hang
     - Depth and dependency changes need a pipeline with no slot of any kind
       and the header port not ready.
     - ``csr`` unit test (refused change).
   * - 11
     - One short extraction of a transition let the others write.
     - data corruption
     - A transition is all or nothing.
     - ``parser`` unit test; ``top_short`` test.
   * - 12
     - A chained ternary entry needs about 23 writes, which fit 64 clocks only
       at one write per two clocks.
     - missed table-update target
     - The slave takes a write every second clock.
     - ``csr`` unit test (write rate).
   * - R2-1
     - The meter needs row read, subtract, multiply and update after result
       select, which does not fit three action clocks, and one more clock per
       stage breaks the latency budget. A packet four clocks behind reads old
       tokens. A SALU indexed by action data is late too.
     - data corruption, missed latency target
     - SALU, counter and meter indices come only from the match result. The
       meter fix was revised during design (row D-2): the meter finishes
       inside its stage and forwarding covers its whole read-to-write
       distance.
     - ``meter`` and ``salu`` unit benches at every forwarding distance;
       ``top_counters_meters``; ``top_salu_distances``; ``make formal``
       (``pzl_salu`` and ``pzl_counter``, slot order at every distance,
       bounded at depth 9).
   * - R2-2
     - After a reset of the block alone the TM pairs new headers with the
       payloads of lost ones, and can hold more credits than places.
     - data corruption
     - The specification makes the TM discard the payload of every header not
       yet returned and grant credits only for free places.
     - ``top_reset`` test, with the TM model left running.
   * - R2-3
     - The parser checks extractions but not the advance against the byte
       count, and the lookahead past the byte count reads undefined bytes.
     - data corruption
     - An advance past the byte count ends the parse with ``SHORT``, and
       lookahead bytes past the byte count read as zero.
     - ``parser`` unit test; ``top_short`` test.
   * - R2-4
     - A second table command issued while the first waits for its slot loses
       a posted write, and a returning read overwrites staging being
       refilled.
     - data corruption
     - Writes to the command and staging registers are held while a command is
       busy and before initialization is done.
     - ``csr`` unit test (back-to-back commands, staging during a read).
   * - R2-5
     - A timestamp slightly older than its predecessor refills a meter almost
       completely and moves its last-update time back.
     - data corruption
     - Meters use the meter time, the wrap-safe running maximum of the
       accepted timestamps, written by the ingress.
     - ``ingress`` unit test (timestamps out of order and wrapping);
       ``ingress_egress`` unit test (the same on dequeue times);
       ``make formal`` (``pzl_ingress`` and ``pzl_ingress_egress``,
       ``a_ingress_meter_time``, proved by induction); ``meter`` unit bench
       (elapsed time backwards and across the wrap); ``top_counters_meters``.
   * - R2-6
     - A packet one clock behind a meter profile write uses the old rates and
       writes them back, losing the control write.
     - data corruption
     - Control writes forward the whole meter row, profile included, into the
       refill and the write-back.
     - ``meter`` unit bench (profile writes 1 to 6 clocks ahead of packets);
       ``top_counters_meters`` (profile rewrites under traffic).
   * - D-1
     - Found during design. A read-and-clear takes the port of a one-port
       RAM, so its zero write waits for a free clock. Under unbroken traffic a
       second read-and-clear of the same RAM can arrive first, and the first
       clear is lost.
     - data corruption
     - The ingress leaves the clock behind a read-and-clear idle, and the
       stage forwards zero for the pending row until the write is done.
     - ``ingress`` unit test (idle clock); ``exact`` unit test (deferred
       clears beside other traffic); ``top_reads``; ``make formal``
       (``pzl_ingress``, ``a_ingress_clear_gap``, proved by induction).
   * - D-2
     - Found during design. A meter color merged two clocks after the stage's
       output reaches stage *k*\ +1 after its action PHV is taken under the
       action setting, and after it has left under the none setting, so the
       rule "first seen by stage *k*\ +1" cannot hold in every setting.
     - data corruption
     - The meter finishes inside its stage: elapsed time at action clock 0,
       refill products at clock 1, the token loop at clock 2 over
       precomputed terms. The color is written into the stage's own output
       like any other write of the stage.
     - ``meter`` unit bench; ``top_counters_meters`` (color of every packet
       checked).
   * - D-3
     - Found by the ternary unit bench. Chained entry writes in consecutive
       clocks overflowed a one-deep buffer for the second action-field row,
       and entry 2\ *p*\ +1 kept its old fields.
     - data corruption
     - Every control slot writes one action-field row; a reset row map
       records which row each entry of a pair reads.
     - ``ternary`` unit bench (back-to-back pair and entry writes).
   * - D-4
     - Found during design. A parser entry committed in one clock gives a
       transition that compares in that clock the old match and the new
       action row.
     - data corruption
     - The match fields are written one clock before the action fields.
     - ``parser`` unit bench (an entry rewritten 300 times under
       back-to-back traffic, every packet one whole version).
   * - D-5
     - Found in synthesis. Stages 1 to 11 select their entry slot by the
       dependency setting, which stage 0 lacks, and there the gateway's
       container-valid read, an and-or over 224 containers, missed the clock
       by 4.7 ns. Synthesis of stage 0 alone did not show it.
     - timing
     - The valid bit is an indexed read of the valid vector padded to 256
       bits; ``make synth`` builds the stage as stage 0 and as stage 1.
     - ``make synth`` (stage-1 step, met with 5 ps); ``gateway`` and
       ``top_gateway``.
   * - D-6
     - Found during review. The ingress reserved the clock after each control
       request for a following one, so an isolated command cost two header
       clocks.
     - throughput
     - After initialization a taken request frees the next clock; init slots
       stay back to back.
     - ``ingress`` unit bench (one header clock per command under full
       header pressure); ``top_ternary_commit`` (header stalls during the
       commits halved, 736 to 368); ``make formal`` (``pzl_ingress``,
       ``a_ingress_ctrl_bound``, a waiting command is taken by its second
       clock unless a re-entry claims it or it is owed to a read-and-clear,
       proved by induction).
   * - D-7
     - Found by a top-level test. A one-clock reset with slots in flight made
       the stage's dependency check fire, because the check compared the
       setting across the reset.
     - false alarm
     - The check skips the clock after reset.
     - ``top_reset_traffic_ci``, and ``top_reset_traffic`` in the full list
       (seed 21, whose resets last one clock).
   * - D-8
     - Found in synthesis. The SALU's one-clock read-modify-write loop held
       the forwarding select of the whole row, the cell extract shifter, the
       compare or add, the update selects and the merge of the new cells into
       the 128-bit row. It met the clock by 16 ps in the synthesis estimate.
     - timing
     - The loop registers hold the new cells only. The row for the next
       slot's cells (the row before the slot ahead, a control slot's
       replacement value, or the row written two slots ahead) is chosen at
       position 5 and registered, and each cell byte that the slot ahead
       updated is taken from the loop registers by a one-hot select set at
       position 5. The new cells are merged into the row at position 7,
       ahead of the RAM write. The loop holds that byte select, one level of
       compare or add, and the update selects. Ports and positions are
       unchanged.
     - ``salu`` unit bench (two updates of one row at distances 1 to 3, same
       cell, neighbouring cell, pair and single on its hi half, narrower and
       wider overlapping cells, every width; a control slot between two
       updates at every split); ``top_salu_throughput``,
       ``top_salu_distances``; ``make synth-unit U=pzl_salu`` (met with
       20 ps and 983 ps to spare in a build for speed, against 16 ps and
       798 ps before).
   * - D-9
     - Found in synthesis. The meter's refill clock held the 24 x 12
       product, the rate exponent shift of the product and the subtracts
       against the burst size and the packet's need, and met the clock by
       2 ps in the synthesis estimate.
     - timing
     - The exponent shifts the elapsed time at action clock 0, so the
       refill clock holds the product and the subtracts only.
     - ``meter`` unit bench; ``top_counters_meters``;
       ``make synth-unit U=pzl_meter`` (met with 21 ps, against 2 ps
       before; 1 ps on the current RTL, on the refill path to
       ``u_refill_p.o_room``).
   * - L-1
     - The first loop plan took the RAM data through the cell extract and the
       byte select of the forwarded bytes before the arithmetic, so the path
       from the RAM to the new cells and to ``o_pred`` was no shorter than
       the old loop.
     - timing
     - Forwarded bytes are selected only in the forwarded branch. The RAM
       data takes the extract alone and joins at the last select before the
       arithmetic, and the extract's byte positions are registered at
       position 5.
     - ``make synth-unit U=pzl_salu`` (worst path from the RAM's tile select
       to ``o_pred``).
   * - L-2
     - An assertion comparing the forwarded cells, before the slot ahead's
       bytes are put in, with the whole row would fire on every update of
       one cell in consecutive clocks, and it shares the hit decision with
       the design, so a wrong choice would pass it.
     - false alarm
     - The cells after the byte select are compared with the whole row, and
       the whole row with the last two writes of the RAM's write port, kept
       apart from the hit logic.
     - ``salu`` unit bench and every top-level test with assertions on.
   * - L-3
     - The plan extracted a single cell's hi from the row, where the
       specification reads it as zero. A comparator on hi or an output of
       the old or new hi would see the neighbouring cell.
     - data corruption
     - A single cell picks no hi byte, so hi reads as zero from the RAM and
       from a forwarded row.
     - ``salu`` unit bench (a single cell with comparator and output on hi
       beside nonzero neighbours, from the RAM and forwarded, every width).
   * - L-4
     - A read-and-clear carries the write-data field of its slot. The plan
       named the clear's zero only at position 5, so the merge at position 7
       could write that field instead of zero.
     - data corruption
     - One replacement value per slot (the write data, or zero for a
       read-and-clear) is decoded at position 5 and used by the forwarding
       and the merge.
     - ``salu`` unit bench (the write-data input carries random data on
       every read and read-and-clear); ``top_salu_ctrl_race``.
   * - B-0
     - Found in synthesis. A stage's output PHV left through an unregistered
       merge (VLIW result, previous stage under none, SALU outputs, meter
       color and read data), and the next stage decodes its entry slot
       without a register. Each stage met its own 20 % port budget, so the
       path from one stage's registers into the next stage's key crossbars
       could take up to 1.6 periods.
     - timing
     - The merge is folded into the VLIW result register, so every field of
       the stage bus leaves a flop. The choice among the VLIW result, the
       container as it came, the previous stage's output and the laid-over
       values is registered a clock earlier. The stage ports have budgets
       that add up to one period with a wire allowance.
     - ``vliw`` unit bench (base, previous-stage and laid-over values);
       ``top_dependencies``, ``top_latency``, ``top_reads``;
       ``make synth``, in which every stage-bus output leaves a tap
       register of its own and meets its budget (stage 0 with 15 ps, from
       the action-input tap, and stages 1 to 11 with 21 ps);
       ``make boundary-timing`` (buffered, wires of zero length, worst
       path across the bus met with 1,565 ps).
   * - B-1
     - A meter read returning through later stages is overwritten by the
       meter of every later stage, if the read flag is not limited to the
       addressed stage.
     - none
     - No fault: the meter flag of the entry decode is set only for a control
       slot addressed to this stage. An assertion checks it.
     - ``top_reads``; assertion in the stage.
   * - B-2
     - The meter color at position 8 now ends in the stage's output register
       through the laid-over select, a path from the meter's token registers
       that the meter alone did not time.
     - timing
     - The select of the color byte is registered, and the color joins the
       last or-level of the slot. The meter gives its position-8 color and
       read data as two further outputs.
     - ``top_counters_meters``; ``make synth`` of the stage, which meets the
       clock in both builds, with this path not among the four latest
       register-to-register paths of either.
   * - B-3
     - After a one-clock reset with SALU outputs in flight, the data
       registers load while the select registers reset, so a check of the
       output against the laid-over values fails on a correct design.
     - false alarm
     - The output checks start in the third clock after reset.
     - ``top_reset_traffic_ci``, and ``top_reset_traffic`` in the full list
       (seed 21, whose resets last one clock).
   * - B-4
     - A write of none to the dependency setting of stage 0 would make
       stage 0 take the parser-side bus as the base of its output.
     - none
     - No fault: the output base uses the same effective setting as the
       entry select, in which stage 0 and setting 3 count as match.
     - Not covered by a test of its own.
   * - B-5
     - Found in synthesis. The VLIW adder, its carry and the min and max
       selects passed a 16-way result select before the result register,
       within 20 ps of the clock.
     - timing
     - The op is decoded a clock early into one-hot result groups, so the
       sum and the carry pass a single and-or level.
     - ``vliw`` and ``vliw_s2`` unit benches; ``make synth`` of the stage,
       whose latest paths are now elsewhere (row B-0).
   * - B-6
     - Found in synthesis. One write-data register drove the pins of the
       action-data RAM and of all 14 instruction RAMs (about 30 macro pins).
     - timing
     - Each RAM has a write-data register of its own, loaded only for its own
       control write, so synthesis keeps the copies apart.
     - ``top_reads``; ``make synth`` of the stage, whose latest paths are
       elsewhere (row B-0).
   * - D-10
     - Found in synthesis of the ternary block alone. The compare clock held
       the chained key select, the 160-bit reduction of every row and the
       chained combine, and met the clock with 1 ps.
     - timing
     - Each row registers four part matches of 40 bits. The parts and the
       chained combine are taken in the encoder's first clock, so the
       latency is unchanged.
     - ``make synth-unit U=pzl_ternary`` (met with 74 ps); ``ternary``,
       ``ternary_s2``, ``top_ternary``, ``top_ternary_commit``.
   * - D-11
     - Found in layout. The ports' minimum input delay of 20 ps was set
       against the ideal clock, while a routed unit's registers see their
       clock 46 to 105 ps after the edge at the fast corner, so nearly every
       path from an input was padded with hold buffers and routed units held
       1.4 to 4.8 times their synthesized cells. The output minimum of
       -20 ps left out the receiving unit's clock tree in the same way.
     - area
     - The minimum delays stand for the neighbour's clock tree, from the
       routed control unit at the fast corner: an input changes no earlier
       than 80 ps after the edge (46 ps of clock tree and 33 ps
       clock-to-output), and an output holds until 62 ps (46 ps and a hold
       time of 14 ps). Hold is still checked at both corners, and the output
       check with the clock uncertainty keeps every output steady until
       112 ps.
     - ``make pnr-pzl_csr`` (5,981 cells in synthesis and 10,533 routed,
       down from 14,501; hold met with 25.7 ps at WC and 6.6 ps at BC);
       ``make pnr`` on every unit laid out.
   * - D-12
     - Found by a top-level test. In deep mode a parser re-entry could claim
       the idle clock behind a read-and-clear, so that one clock served both
       and the clocks refused to headers could not be counted from the
       ports. No clear was lost, because a re-entered packet keeps its own
       place in the stages' stream and the claimed clock stays idle there.
     - specification
     - The idle clock is owed until a clock that no re-entry claims, so every
       refused clock has one cause. This costs a header at most one clock per
       read-and-clear in deep mode.
     - ``ingress`` unit bench (idle clocks moved past a claim counted and
       required); ``make formal`` (``pzl_ingress``,
       ``a_ingress_gap_unclaimed``, proved by induction, and failing on the
       earlier ingress); ``top_reentry`` (refused header clocks counted
       exactly) and ``top_clear_lost`` (pairs of read-and-clears with both
       idle clocks claimed, passing before and after the change), both in
       the full list only.
   * - D-13
     - Found against the requirements. A flip retargets a whole exact or
       keyless table, but the 256 ternary entries of a stage had no banked
       region and every lookup searched all of them, so a flip could not move
       a stage from one ternary table to another.
     - requirement
     - A banked register ``TERN_RANGE`` gives the first entry (or chained
       pair) and the count that a lookup searches, 0 being the whole table.
       Each bank's range and chaining are decoded into an entry mask in a
       register, and the packet's bank selects the mask that gates the match
       vector ahead of the encoder, so the compare clock gains no adder or
       comparator and the stage keeps its latency.
     - ``ternary`` unit bench (regions at the edges, matches just outside,
       banks alternating every clock); ``make formal`` (``pzl_ternary``,
       ``a_tern_region_hit``, ``a_tern_region_miss`` and ``a_tern_lowest``,
       proved by induction at 4 entries); ``top_ternary_flip`` (48 flips
       between a chained and an unchained table under back-to-back traffic,
       every packet checked against the model); ``top_random_program``
       (regions drawn); mutant rows M100 to M103; ``make synth``,
       ``make pnr-pzl_ternary`` and ``make regress`` on the new RTL (see
       Sign-off).
   * - T1
     - The bound checker of the ternary block follows one entry and requires
       a hit at or below it whenever it matches. With a region that starts
       at entry 64 and entries 0 to 63 still valid from the old table, a
       lookup rightly hits entry 64, and the checker fails whenever it
       follows one of the lower entries.
     - false failure
     - The checker counts a match only inside the region of the lookup's
       bank, and two properties were added: no hit outside the region, and
       no miss while a valid entry inside it matches.
     - ``make formal`` (``pzl_ternary``); ``ternary`` unit bench;
       ``top_ternary_flip_sva`` in ``make regress``.
   * - T2
     - The mask of a bank is registered, so it trails a write of that bank's
       ``TERN_RANGE`` or ``TERN_KEY`` by one clock. A lookup of the bank in
       that clock would be gated by the old region.
     - none found
     - No change. Ring writes reach the shadow bank only. The write is held
       while a flip of the stage is outstanding, and a flip command is taken
       only after the write's response, so the marker reaches the stage at
       least 37 clocks after the mask has followed. The assertion
       ``a_region_current`` of the ternary block checks every lookup's mask
       against its bank's current settings.
     - Every simulation with the block (``a_region_current``);
       ``top_ternary_flip`` (a region write held behind a flip).
   * - T3
     - An unchained region always holds at least one entry, so a bank of an
       exact-with-ternary table cannot be given an empty ternary table by
       its range alone, and ``clipped`` depends on the key length, which a
       later ``TERN_KEY`` write can change.
     - specification
     - The specification states how a bank is given no ternary entry (match
       kind exact or keyless, or a region of invalid entries), that a
       chained region starting past the last pair is empty, and that
       ``clipped`` is computed at the read from the shadow bank's range and
       key length.
     - ``top_ternary_flip`` (a region past the last pair, ``clipped`` after
       a key-length change); ``top_table_bounds``; ``model`` unit bench.
   * - T4
     - The rule that software keeps every exact key in at most one place
       contradicted a retarget, in which a key of both tables sits in the
       row ranges of both banks. The clock in which a ring write held by a
       flip is sent, and the order against a read in that clock, were not
       stated.
     - specification
     - The rule applies to the rows and stash that one bank's lookup reads.
       A held write is sent in the first clock in which
       ``STATUS.flip_pending`` reads 0, and a read whose address handshake
       comes in that clock goes first.
     - ``top_flip`` (exact tables in disjoint row ranges);
       ``top_held_release`` (reads from *R* - 4 to *R* + 3 around the
       release of a held write, in the full list).
   * - E1
     - An ingress ACL mirrors a packet to a session whose collector sits
       behind the original's port. Both copies reach the egress with the
       same port, word, replication id and queue, so the egress program
       cannot encapsulate the mirror copy alone.
     - wrong output
     - The TM passes the kind of copy (original, multicast copy, ingress
       mirror copy), and the admission writes it into an egress-only
       container (B59).
     - ``top_system`` (a mirror session on the original's port, each copy
       checked against the ingress, TM and egress models); ``top_egress``
       (the kind of copy read by the program and checked); the
       ``ingress_egress`` unit bench.
   * - E2
     - The egress repeats the ingress's top-level share of CI (an
       8,194-clock initialization per run, a system test of two pipelines,
       coverage again) on a two-core CI already at 96 of 120 minutes.
     - missed CI budget
     - The egress checks are folded into one CI run with the targets, one
       reset run and a short system test, with the long forms in
       ``make regress``, and the minutes that the egress adds to each target
       are measured.
     - ``.ci/run`` from a clean clone on eight and on two cores (see
       Sign-off, CI runs).
   * - E3
     - A 16,350-byte packet given a 50-byte encapsulation queues at 16,400
       bytes, wraps to 16 on the 14-bit length and is taken as a bad header.
     - wrong output
     - The TM drops a packet that would queue past 16,383 bytes, and the
       specification states it as a rule of the TM.
     - ``top_system`` (its TM model applies the rule to a packet grown past
       the limit by its ingress encapsulation).
   * - E4
     - ``ID`` is a constant in an unchanged control unit, so both blocks
       read the same value.
     - minor
     - ``pzl_csr`` takes an ``ID`` parameter, and the specification lists
       both values.
     - ``top_egress_reset`` (reads ``ID`` on the egress); every ingress
       top-level test reads it on the ingress; ``layout`` bench.
   * - E5
     - The ingress rule that only admission and parser containers are valid
       on a bad header meets the rule that every egress intrinsic container
       is valid, so a gateway ``VALID`` test on bridged metadata differs
       between model and RTL.
     - minor
     - Every egress intrinsic container is valid on a bad header too.
     - ``top_egress`` (a bad header through ``VALID`` gateways on the
       egress containers); the ``ingress_egress`` unit bench.
   * - E6
     - A direction parameter on the admission unit is no new unit, so
       layout, the routed-netlist proof and the reset check never see the
       egress build.
     - minor
     - ``make pnr`` and ``make gate`` list the egress admission build as a
       unit of its own, and ``make gate-top`` runs one egress top-level test
       with its netlist.
     - ``make pnr``, ``make gate``, ``make gate-top`` (see Sign-off).
   * - S1
     - The CRC is linear, so a seed only XORs a constant into the hash. An
       ECMP table of 16 buckets (next hop = bucket mod 4) followed by a LAG
       table of 16 buckets (port = bucket mod 4) on the same flow fields gives
       port = next hop XOR a constant, so every flow of a next hop leaves on
       one port.
     - wrong output
     - The selector's hash is a banked choice of the way-0 or way-1 CRC and of
       a 14-bit window of it. The specification states that seeds do not
       decorrelate and that tables in series take different choices.
     - ``top_l2l3_ci`` (the spread group: each next hop's flows counted per
       LAG port from the outputs and from the model, every port carrying
       packets); ``select`` unit bench (both CRCs, every window).
   * - S2
     - A liveness index is reused right after the posted row write that
       removed the old member. The ring write lands in the stage ahead of the
       row's control slot, so packets on that bucket reach the new member of
       the old index in between.
     - wrong output
     - Software fences the posted row writes with a read command and waits
       for busy to clear before it sets a liveness bit; the specification
       states the procedure.
     - ``top_l2l3_ci`` (an index reused behind a fence with the row's flows
       offered around it, and a return of both members of a group behind a
       fence, no packet to a dead member); ``+sel_no_fence`` shows that the
       flow monitor fails the run without the fence.
   * - S3
     - A bucket {A, B} with A failed becomes {B, C} by two row writes. With
       the way-1 row first, packets between the two slots see dead A and live
       C and go to C, then back to B.
     - wrong output
     - When a primary changes, the way-0 row is written before the way-1
       row.
     - ``top_l2l3_ci`` (flow monitor failing any move the step does not
       allow and any second move within a step, and counting the flows moved
       against the test's own tables); ``+sel_way1_first`` shows that the
       monitor fails the wrong order.
   * - S4
     - Two members of one group fail together. Buckets whose primary and
       backup are those two take the miss while members of the group are
       still up, until software has rewritten the rows.
     - wrong output
     - When both candidates are down, the lowest usable primary of the same
       group in the way-0 row already read is taken, within the group's own
       slots for groups under eight buckets. This drops nothing as long as
       every way-0 row of the group keeps a usable primary, so the procedures
       keep primaries of at least two line cards in every row.
     - ``top_l2l3_ci`` (next hops 2 and 3 failing in one ``LIVE`` write, no
       packet of the group dropped; the slot group with a usable primary
       outside its own slots); ``select`` unit bench (every valid and live
       combination and every fallback slot, groups below and above eight
       buckets); ``make formal`` (``pzl_select``, proved by induction).
   * - S5
     - The two-core CI run had 205 s to spare. A new top-level run costs
       about 135 s in the simulator and again in coverage, and a rewrite of a
       16K-bucket group takes about 98,000 clocks.
     - missed CI budget
     - No new CI run: the selectors and the resilience phase join
       ``top_l2l3_ci`` with groups of at most 64 buckets, the 16K-bucket group
       and its rewrites run in ``make regress``, and the added minutes are
       measured.
     - ``.ci/run`` from a clean clone (see the sign-off record); the cost of
       the phase is in the test plan (Selector resilience).
   * - S6
     - Per-bucket load of a 16K-bucket group cannot be counted, because
       buckets 100 and 8,292 share counter pair 100.
     - minor
     - The specification states that per-bucket counting holds within the
       counter array's 8,192 pairs and the meters' 1,024 rows.
     - None needed beyond the specification (Selector match).
