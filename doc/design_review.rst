=============
Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan later added the cases
marked R2, and a fault found during design is marked D. The table keeps each
failing case, its severity, the fix, and the test or run that covers it. A row whose feature is not built says so, and its
test is part of the test plan.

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
     - Ternary match is not built. Test plan: one commit per 64 clocks under
       full traffic, every packet old or new, never mixed.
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
     - Counters, meters and register cells are not built. The resource index
       is carried and checked in the ``exact`` unit test.
   * - 7
     - A meter hit twice one clock apart refills twice from a stale
       last-update time.
     - data corruption
     - Forwarding of the last-update time into the refill step.
     - Meters are not built. Test plan: meter unit bench at distances 1 to 3.
   * - 8
     - Reading every register cell through the control port at the end of a
       test takes millions of clocks.
     - missed CI budget
     - Cells compared through the RAM models, touched cells also read through
       AXI4-Lite.
     - Stateful cells are not built. The ``top_reads`` test reads every built
       table kind through the control port.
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
     - The meter outlasts its stage: its color merges into the packet two
       clocks late through a side path, stage *k*\ +1 is the first to see it,
       and forwarding covers the whole read-to-write distance. SALU, counter
       and meter indices come only from the match result.
     - Meters and SALUs are not built. The rule is in the specification.
       Test plan: meter unit bench at every forwarding distance.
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
     - ``ingress`` unit test (timestamps out of order and wrapping).
   * - R2-6
     - A packet one clock behind a meter profile write uses the old rates and
       writes them back, losing the control write.
     - data corruption
     - Control writes forward the whole meter row, profile included, into the
       refill and the write-back.
     - Meters are not built. The rule is in the specification. Test plan:
       profile writes at every forwarding distance.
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
