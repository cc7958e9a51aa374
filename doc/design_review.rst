=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan later added the cases
marked R2, and a fault found during design is marked D. The table keeps each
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
       lead); ``top_deep_parse`` test.
   * - 4
     - A parse transition needs three to four clocks at the plan's figures,
       giving a worst program of 168 to 184 clocks.
     - missed latency target
     - Two-clock transition with the extractions outside the loop.
     - Synthesis of one parser engine (``make synth``); top-level latency
       measurement.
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
       ``top_random_program`` (cuckoo moves under traffic to keys with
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
       ``top_counters_meters``; ``top_salu_distances``.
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
       ``meter`` unit bench (elapsed time backwards and across the wrap);
       ``top_counters_meters``.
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
       clears beside other traffic); ``top_reads``.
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
     - ``make synth`` (stage-1 step, met with 8 ps); ``gateway`` and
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
       commits halved, 736 to 368).
   * - D-7
     - Found by a top-level test. A one-clock reset with slots in flight made
       the stage's dependency check fire, because the check compared the
       setting across the reset.
     - false alarm
     - The check skips the clock after reset.
     - ``top_reset_traffic`` (one-clock resets on odd seeds).
   * - D-8
     - Found in synthesis of the ternary block alone. The compare clock held
       the chained key select, the 160-bit reduction of every row and the
       chained combine, and met the clock with 1 ps.
     - timing
     - Each row registers four part matches of 40 bits. The parts and the
       chained combine are taken in the encoder's first clock, so the
       latency is unchanged.
     - ``make synth-unit U=pzl_ternary`` (met with 74 ps); ``ternary``,
       ``ternary_s2``, ``top_ternary``, ``top_ternary_commit``.
