=========================
Pozzuoli-MAP interface
=========================

Pozzuoli-MAP is an ingress match-action pipeline for one 400 Gb/s port group.
It takes one packet header slice per clock, parses it into a packet header
vector (PHV), runs it through 12 match-action stages, and hands the edited
header and a 512-bit metadata word to the traffic manager (TM). Learn and
digest records leave on an AXI4-Stream port. Software programs the block
through one AXI4-Lite slave. An egress block built from the same pipeline
follows the TM, and section `Egress pipeline`_ gives what differs in it.
Everywhere else, "the block" is the ingress block, ``pzl_top``. This
document specifies release 1.2 of the blocks, which adds the selector match
kind.

The block has one clock, ``i_clk`` (360 MHz), and one synchronous reset,
``i_rst_n``, asserted low. Every port is sampled and driven on the rising
edge of ``i_clk``. Timings count clocks: a handshake in clock *t* has both
of its signals high in clock *t* and is sampled at the edge that ends it, and
clock *t* + 1 is the next clock. Clock *R* is the first clock in which
``i_rst_n`` is high after a reset. Every width, field layout, encoding and
register offset seen at the ports and in the registers is given in this
document. The packages ``pzl_pkg``, ``pzl_phv_pkg`` and ``pzl_cfg_pkg`` and
the C register header implement them, and where one of them differs from this
document, this document is right.

Ports
=====

.. list-table::
   :header-rows: 1
   :widths: 25 8 10 57

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low, already synchronized
   * - ``i_hdr_valid``
     - in
     - 1
     - header slice valid
   * - ``o_hdr_ready``
     - out
     - 1
     - header slice accepted when ``i_hdr_valid`` is also high
   * - ``i_hdr_data``
     - in
     - 2048
     - first 256 bytes of the packet, byte *i* in bits ``[8*i+7:8*i]``
   * - ``i_hdr_byte_count``
     - in
     - 9
     - valid bytes of the slice, 1 to 256
   * - ``i_hdr_port``
     - in
     - 9
     - ingress port
   * - ``i_hdr_pkt_len``
     - in
     - 14
     - whole packet length in bytes
   * - ``i_hdr_timestamp``
     - in
     - 48
     - arrival time stamped by the MAC
   * - ``o_tm_valid``
     - out
     - 1
     - one packet to the TM; while it is low, ``o_tm_hdr``, ``o_tm_hdr_len``
       and ``o_tm_meta`` carry no defined value
   * - ``o_tm_hdr``
     - out
     - 2048
     - edited header, byte *i* in bits ``[8*i+7:8*i]``, zero past its length
   * - ``o_tm_hdr_len``
     - out
     - 9
     - edited header length in bytes, 0 to 256
   * - ``o_tm_meta``
     - out
     - 512
     - metadata word (``tm_meta_t``)
   * - ``i_tm_credit``
     - in
     - 1
     - one credit returned by the TM
   * - ``i_axil_*`` / ``o_axil_*``
     - 
     - 
     - AXI4-Lite slave, 20-bit address, 32-bit data, ``wstrb`` of 4 bits
   * - ``o_axis_tvalid``, ``i_axis_tready``
     - 
     - 1
     - digest stream handshake
   * - ``o_axis_tdata``
     - out
     - 128
     - digest bytes, byte *k* of a beat in bits ``[8*k+7:8*k]``
   * - ``o_axis_tkeep``
     - out
     - 16
     - valid bytes of the beat, all ones except on the last beat
   * - ``o_axis_tlast``
     - out
     - 1
     - last beat of a record
   * - ``o_irq``
     - out
     - 1
     - level interrupt, ``ERR_STATUS & IRQ_EN`` not zero

The block leaves a fifth of the period (555.6 ps) to the logic outside it on
every port. An input, ``i_rst_n`` included, must settle no later than
555.6 ps after the rising edge of ``i_clk`` and change no earlier than 80 ps
after it. An output is settled 555.6 ps before the next rising edge and holds
for at least 62 ps after it.

Header input
============

A slice is accepted on a clock edge where ``i_hdr_valid`` and
``o_hdr_ready`` are both high. ``o_hdr_ready`` comes from a register and never
depends on ``i_hdr_valid`` in the same clock. The source may raise
``i_hdr_valid`` at any time and need not hold it.

``o_hdr_ready`` is high in every clock in which none of the causes below
holds, and low in every clock in which at least one holds. A clock can have
several causes.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cause
     - Clocks with ``o_hdr_ready`` low
   * - reset and initialization
     - every clock with ``i_rst_n`` low, and clocks *R* to *R* + 8,193, the
       last being the first clock in which ``STATUS.init_done`` reads 1
   * - ingress disabled
     - a write of ``CTRL`` whose response is first valid in clock *B*
       governs ``o_hdr_ready`` from clock *B* + 1. A header can therefore
       still be accepted in clock *B* after a write that clears ``enable``,
       and a write that sets it lets ``o_hdr_ready`` rise in clock *B* + 1
       at the earliest
   * - no credit
     - every clock in which the block holds no credit, where the credits held
       in clock *t* + 1 are those of clock *t* plus a credit returned in
       clock *t*, less a header accepted in clock *t*. After a credit pulse in
       clock *t* with none held, ``o_hdr_ready`` can be high in clock *t* + 1
   * - parser re-entry
     - clock *a* + 20 for a header accepted in clock *a* that re-enters the
       parser (see `Parser`_)
   * - control slot
     - the clock in which a control, flip or initialization slot enters the
       pipeline (see `Ordering of table writes`_)
   * - read-and-clear
     - the clock after a read-and-clear slot entered, or, when a re-entry
       claims that clock, the first later clock that no re-entry claims
   * - change of parse depth or dependency
     - from the check clock of the write through the first clock in which
       its response is valid (see `Refused operations`_)

Accepting a header takes one credit. The ingress then writes the intrinsic
metadata into the PHV: the timestamp, the meter time, the ingress port, the
packet length and the byte count (see `Packet header vector`_). All other
containers start at zero with their valid bits clear.

A header that breaks the interface rules (byte count 0, byte count above 256,
or byte count above the packet length) is still accepted and still leaves the
block exactly once. It is not parsed. Its parser error is ``BAD_HDR`` (4), its
payload offset is 0, and only the ingress and parser containers are valid when
it enters stage 0. Its timestamp still updates the meter time. ``ERR_STATUS.bad_hdr`` is set. The byte count container holds
the value received, truncated to 9 bits. Apart from the parse it is an
ordinary packet. It never re-enters the parser, its latency is that of every
other packet of the program (see `Latency`_), and it runs the stages, the
deparser and the digest unit like any other packet.

The meter time is the running maximum of the accepted timestamps under a
wrap-safe compare: a timestamp *t* replaces the held time *m* when
``(t - m) mod 2^48`` is below ``2^47``. The held time starts at the first
accepted timestamp after reset. A packet carries in W62 and H94 the meter time
after its own timestamp has been compared, so the first packet after reset
carries its own timestamp, and a later packet carries its own timestamp or the
held time, whichever the compare keeps. Meters use the meter time, so a header stamped
slightly earlier than its predecessor never refills a bucket backwards or
twice.

Traffic manager port
====================

Every accepted header leaves on the TM port exactly once, in arrival order,
as one clock of ``o_tm_valid``. A dropped packet also leaves, with the drop
bit set in its metadata, so that the TM can free its payload. ``o_tm_valid``
has no ready. The block sends a packet only while it holds a credit for it,
because it took that credit when it accepted the header.

Credits work as follows. After reset the block holds no credits. The TM
grants credits by pulsing ``i_tm_credit``, one credit per clock, both for its
initial space and whenever it frees a header place. The block holds at most
4,095 credits. A credit returned while 4,095 are held is dropped and sets
``ERR_STATUS.credit_overflow``, unless a header is accepted in the same clock.
In that case the credit is counted, the count stays at 4,095 and no error is
raised. Full rate needs at least 165 credits, which assumes the longest
latency (156 clocks) and a TM that returns the credit for a packet sent in
clock *d* by clock *d* + 8.

The TM appends the original packet from byte ``payload_off`` of the metadata,
because bytes that the parser did not extract are not carried through the
pipeline.

When the block alone is reset, the headers in flight are lost. The TM must
then discard the payload of every header that it has not yet received back,
and grant credits again only for places that are free. The block cannot tell
new packets from old ones, because the metadata carries no tag and the TM
pairs headers with payloads by order.

Metadata word
-------------

``o_tm_meta`` is ``tm_meta_t``. Fields are listed from bit 0 upwards.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Source
   * - 8:0
     - ``egress_port``
     - container H88 bits 8:0
   * - 16:9
     - ``egress_queue``
     - container B63
   * - 17
     - ``drop``
     - container B62 bit 0
   * - 33:18
     - ``mirror``
     - container H87
   * - 49:34
     - ``mcast``
     - container H86
   * - 57:50
     - ``color``
     - container B61
   * - 65:58
     - ``digest_type``
     - container B60
   * - 113:66
     - ``timestamp``
     - {H95, W63}
   * - 122:114
     - ``in_port``
     - H93 bits 8:0
   * - 136:123
     - ``pkt_len``
     - H92 bits 13:0
   * - 145:137
     - ``byte_count``
     - H91 bits 8:0
   * - 154:146
     - ``payload_off``
     - H89 bits 8:0
   * - 163:155
     - ``emitted_len``
     - edited header length, equal to ``o_tm_hdr_len``
   * - 164
     - ``truncated``
     - the emitted headers were longer than 256 bytes
   * - 172:165
     - ``parse_err``
     - H90 bits 7:0
   * - 184:173
     - ``bank``
     - bit *k* is the configuration bank that stage *k* used for the packet
   * - 255:185
     - reserved
     - zero
   * - 511:256
     - ``user``
     - W48 to W55, W48 in bits 287:256

The fields are read from the containers whatever their valid bits.

Packet header vector
====================

The PHV has 224 containers, each with a valid bit:

.. list-table::
   :header-rows: 1

   * - Containers
     - Width
     - Index in selects
     - PHV bytes
   * - B0 to B63
     - 8
     - 0 to 63
     - 0 to 63
   * - H0 to H95
     - 16
     - 64 to 159
     - 64 to 255
   * - W0 to W63
     - 32
     - 160 to 223
     - 256 to 511

A container select is 8 bits. Selects 224 to 255 name no container. An
extraction, emit entry or digest field with such a select is ignored, an
action slot operand with such a select reads zero, and a ``cond`` select
above 223 counts as not valid. The PHV bytes number the 4,096 bits from the least
significant end: container H\ *i* occupies bytes 64+2\ *i* (its low byte) and
65+2\ *i*, and W\ *i* occupies bytes 256+4\ *i* (low byte) to 259+4\ *i*.

A multi-byte field moves between the packet and a container in network
order. The first packet byte goes to the most significant byte of the
container, and the deparser emits the most significant byte first.

Fixed containers:

.. list-table::
   :header-rows: 1

   * - Container
     - Content
     - Written by
   * - W63, H95
     - timestamp bits 31:0 and 47:32
     - ingress
   * - W62, H94
     - meter time bits 31:0 and 47:32
     - ingress
   * - H93
     - ingress port
     - ingress
   * - H92
     - packet length
     - ingress
   * - H91
     - byte count
     - ingress
   * - H90
     - parser error code
     - parser
   * - H89
     - payload offset
     - parser
   * - H88, H87, H86
     - egress port, mirror session, multicast group
     - program
   * - B63, B62, B61, B60
     - queue, flags (bit 0 drop), color, digest type
     - program
   * - W48 to W55
     - user metadata to the TM
     - program

The ingress and parser containers are valid on every packet.

A valid bit decides only these things: the result of a gateway ``VALID``
comparison (the bit of container A), whether an emit entry emits (the bit of
its ``cond`` container), whether a selector lookup can choose a bucket (the
bit of its descriptor container), and the bit that a parser extraction, an
action slot, a SALU output or the meter color leaves in the container it
writes. Everywhere else the data of a container is used as it stands, whether
its valid bit is set or not, as the metadata fields are. This holds for key
bytes, the operands of the other gateway comparisons, the SALU operand P, the
action slot operands A and B and the slot's own container, the packet length,
meter time and pre-color that counters and meters read, the bytes that an emit
entry emits, the digest type, the digest fields and the record head.
``INVALID`` clears only the bit, so later stages still read the data.

Parser
======

The parser runs a state machine over the header slice. Its state is an 8-bit
parse state, a byte offset and a lookahead offset. A packet starts with the
state and lookahead offset of ``PARSER_CFG`` and offset 0.

One transition does the following:

1. The lookahead is the 4 bytes at ``offset + lookahead_offset``, the first of
   them in bits 31:24. A byte at or beyond the byte count reads as zero, and
   so does a byte beyond 255.
2. The key ``{state, lookahead}`` is searched in the 256-entry parse TCAM. An
   entry matches when it is valid and ``(key ^ value) & mask`` is zero for the
   state and the lookahead. The lowest matching index wins.
3. No match ends the parse with error ``TCAM_MISS`` (1) and the payload offset
   at the current offset.
4. The entry's extractions are checked. An enabled extraction copies the
   container's width in bytes (1, 2 or 4) from ``offset + extract.offset`` of
   the slice into container ``extract.cont`` and sets its valid bit. If any
   enabled extraction reaches past the byte count
   (``offset + extract.offset + width > byte_count``), or if
   ``offset + advance > byte_count``, the parse ends with error ``SHORT`` (2),
   none of this transition's extractions is written, and the payload offset is
   the current offset.
5. Otherwise all enabled extractions are written. Two extractions to the same
   container are resolved in favour of the higher extraction index. Then
   ``offset += advance``, ``state = next_state`` and
   ``lookahead_offset = next_la_off``.
6. If the entry's ``done`` bit is set, the parse ends without error and the
   payload offset is the new offset.

A later transition overwrites a container written by an earlier one. The
parse ends with error ``DEPTH`` (3), and the payload offset at the current
offset, when the mode's number of transitions has run without ``done``: 8 in
shallow mode and 16 in deep mode (``CTRL.deep``).

The parse depth is a global mode rather than a property of each packet. The
parser has eight engines, one transition each, and a packet passes them once.
In shallow mode the parser takes one packet per clock and never applies
backpressure, and a parse that would need more than 8 transitions ends with
``DEPTH`` instead. In deep mode a packet whose parse is still running after
its eighth transition, because no transition ended it with ``done`` or an
error, re-enters the engines once for transitions 9 to 16. A packet that ends
within 8 transitions does not re-enter, and neither does a header that breaks
the interface rules or a control slot. For a header accepted in clock *a* that
re-enters, the re-entry takes the parser input that a header accepted in
clock *a* + 20 would use, so ``o_hdr_ready`` is low in clock *a* + 20 and no
control slot enters in that clock. This one clock per re-entering packet is the only backpressure of a
deep parse. Packets of 8 transitions or less therefore run at one per clock
in deep mode too, as long as no deeper packet is among them. Every packet
spends 38 clocks in the parser in deep mode, whether it re-enters or not, so
packets stay in arrival order and the latency stays fixed.

On every packet the parser writes its error code into H90 and the payload
offset into H89 and sets both valid bits. Note that a slice that ends exactly
at a header boundary is parsed on with zero lookahead bytes, so it can end with
``TCAM_MISS`` or cleanly rather than with ``SHORT``. A packet with error code 0 had a
clean parse. Errors never stop the packet.

An extraction may name any container, the ingress containers (W62, W63 and
H91 to H95) included, and then replaces the ingress value for the rest of the
pipeline. H89 and H90 are written after the last transition's extractions, so
an extraction into either is always overwritten. An extraction whose select is
224 or more writes nothing and is left out of the ``SHORT`` check, whatever its
offset.

The parse depth changes only while the pipeline is idle (see `Refused
operations`_). Parser entries are written through the configuration ring,
and ``PCOMMIT`` takes effect between two transitions: every transition of
every packet uses either the whole old or the whole new entry. A packet in
flight may still use the old entry in one transition and the new entry in a
later one, so a parse graph whose entries depend on each other is changed
while the ingress is disabled, or in entries that traffic cannot reach.

Match-action stages
===================

Stage *k* (0 to 11) holds one logical table. A 4-bit next-table value rides
with each packet. It starts at ``CTRL.first_table`` (see `Ring timing`_ for
the first header that sees a new value).

Stage *k* runs its table for a packet only when the stage is enabled in the
packet's configuration bank, the packet's next-table value equals *k* and the
gateway lets it run. The value 15 ends table execution, and so does any value
below *k*. A stage that is disabled in the packet's bank does not evaluate its
gateway either, so a packet that reaches a disabled stage *k* with next-table
value *k* leaves it with *k*, and no later stage runs for it. Software that
takes a stage out of use points the tables ahead of it past it. A stage that
does not run changes neither the PHV, nor the next-table value (except a
gateway skip, below), nor any register cell, counter or meter, and the packet
spends the same clocks in it.

A stage has a match phase and an action phase. The match phase reads the
stage's *match PHV*: it builds the ternary key, the exact key and the gateway
comparisons, looks up the table and selects the result. The stateful units
read their PHV operands from the match PHV too. The action phase runs the
VLIW instruction on the stage's *action PHV* and writes the results of the
VLIW, the SALUs and the meter into the stage's output PHV. Which PHVs these
are depends on the stage's dependency setting (see `Dependencies and
latency`_).

Banks
-----

Every banked stage register exists twice. Packets use the active bank, and
the configuration ring reads and writes the shadow bank. When a flip marker
whose stage mask has bit *k* set enters stage *k*, the stage swaps its banks,
and every packet behind the marker uses the new active bank in that stage.
Both banks are zero after reset, and bank 0 is active.

Bit *k* of a packet's ``bank`` metadata field is the bank that was active in
stage *k* when the packet entered it. Every stage sets its bit for every
packet, whether or not its table runs, because the stage reads its enable,
gateway and next-table settings from that bank to decide. A disabled stage, a
gateway skip, a next-table value that does not name the stage and a keyless
table therefore all give the active bank. A packet ahead of a flip marker in
stream order carries the old bank in bit *k*, and a packet behind it the new
one.

Match kinds
-----------

``TABLE_CTRL.kind`` selects exact (0), ternary (1), exact with ternary on miss
(2), keyless (3) or selector (4). A keyless table always takes the miss
result. Kinds 5 to 7 read back as written and act as keyless.

Exact match
-----------

The exact key is 128 bits. Key byte *j* (bits ``8j+7:8j``) is PHV byte
``EXACT_KEY_SEL[j]`` for *j* below ``EXACT_KEY.len`` and zero above it. A
length above 16 counts as 16.

The table has two ways of 2,048 rows, each row holding two entries, plus a
stash of 4 entries per bank. An entry (``exact_entry_t``, 160 bits) is
``{valid, res_idx[13:0], ad_addr[11:0], action[4:0], key[127:0]}`` with the key
in the low bits. An entry hits when it is valid and its key equals the packet's
key in all 128 bits.

The row of way *w* is ``(crc_w(key ^ {4{seed_w}}) & row_mask_w) | row_base_w``
taken over the low 11 bits. ``crc_w`` is a 32-bit CRC with polynomial
``0x04C11DB7`` for way 0 and ``0x1EDC6F41`` for way 1, register start value 0,
no reflection and no final inversion, fed the 128 input bits from bit 127 down
to bit 0::

    crc = 0
    for i = 127 downto 0:
        feedback = crc[31] ^ in[i]
        crc = (crc << 1) ^ (feedback ? poly : 0)

A lookup reads row *r0* of way 0, row *r1* of way 1 and the stash of the
packet's bank, and the first hit in the order way 0 entry 0, way 0 entry 1,
way 1 entry 0, way 1 entry 1, stash entries 0 to 3 wins.

Ternary match
-------------

The ternary key is 320 bits. Key byte *j* (bits ``8j+7:8j``) is PHV byte
``TERN_KEY_SEL[j]`` for *j* below ``TERN_KEY.len`` and zero above it. A length
above 40 reads back as written and counts as 40. The low half of the key is
bits 159:0 (bytes 0 to 19) and the high half bits 319:160 (bytes 20 to 39).

The ternary block holds 256 entries of a 160-bit value, a 160-bit mask and a
valid bit, with action fields (``tern_action_t``: action id, action-data
address, resource index, ``next_en`` and ``next_table``). Entry *i* matches a
160-bit half *x* when it is valid and ``((x ^ value) & mask)`` is zero, so a
mask bit of 0 is a don't-care.

With a key length of 20 bytes or less, every entry is compared with the low
half, and the lowest matching index wins. With a key length of 21 to 40 bytes
the table is chained: it has 128 entries, and chained entry *p* matches only
when entry 2\ *p* matches the low half and entry 2\ *p* + 1 matches the high
half. One half matching alone is no match. The lowest matching *p* wins, and
its action fields are those of entry 2\ *p*.

A lookup compares only the entries inside the *region* of the bank that the
packet carries through the stage, set by ``TERN_RANGE`` of that bank. The
region is counted in entries when ``TERN_KEY.len`` of the same bank makes the
table unchained, and in pairs when it makes the table chained. A ``count`` of
0 gives the whole table, 256 entries or 128 pairs, whatever ``first`` holds.
Any other count gives units ``first`` to ``first`` + ``count`` - 1, cut at the
last entry or the last pair. A chained pair in the region brings both of its
entries. An entry outside the region never hits, however it matches. Both
banks reset to a count of 0, which searches the whole table.

An unchained region always holds at least one entry. A chained region with a
count other than 0 and ``first`` of 128 or above is empty, and every lookup
of that bank misses the ternary table. A bank that must see no ternary entry
uses match kind exact or keyless, or a region of invalid entries.

``TERN_RANGE.clipped`` reads 1 when ``count`` is not 0 and ``first`` +
``count`` exceeds 256 for an unchained table or 128 for a chained one, and 0
otherwise. It is not stored. A read computes it from ``first``, ``count`` and
``TERN_KEY.len`` of the shadow bank in the clock in which the read meets the
stage (see `Ring timing`_). A ``TERN_KEY`` write that changes whether the
shadow bank is chained therefore changes ``clipped`` without any write to
``TERN_RANGE``. Bit 16 of a write is ignored.

Selector match
--------------

A selector table spreads the flows of a group over the group's members. It is
used for ECMP and LAG: a route table in an earlier, match-dependent stage
writes a group descriptor into a container with its action, and the selector
table hashes the packet's flow fields into one of the group's buckets and runs
the action of the member that the bucket names. A group has many more buckets
than members, so software changes its membership by rewriting only the
buckets that must move, and flows on every other bucket keep their member.

Buckets are stored in the exact ways, which a stage whose active bank holds a
selector table does not otherwise use. A way row holds eight buckets of 40
bits (``sel_bucket_t``), bucket *b* of a row in row bits ``40b+39:40b``:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39
     - ``valid``
     - the bucket holds a member
   * - 38:34
     - ``action``
     - action id run for the member
   * - 33:22
     - ``ad_addr``
     - action-data address
   * - 21:13
     - ``live_idx``
     - liveness bit of the member, 0 to 511
   * - 12:0
     - ``reserved``
     - stored and read back, not used

Each way holds 16,384 buckets. Bucket index *i* (14 bits) is slot ``i[2:0]``
of row ``i[13:3]``. Way 0 holds the *primary* bucket and way 1 the *backup*
bucket of each index. Bucket rows are read and written as table 0 (exact
ways), one whole row of eight buckets at a time, and a row write takes effect
at its place in the packet stream like an exact entry write. The stash is not
used.

The group descriptor is the value of container ``SELECT.desc`` of the match
PHV, zero-extended to 32 bits (a 32-bit container holds all of it), and a
``desc`` above 223 counts as not valid. Bits 13:0 are the group's ``base`` and
bits 19:16 its ``size``. The group has 2\ :sup:`size` buckets, and a size
above 14 counts as 14. Other bits are ignored. With *m* = 2\ :sup:`size` - 1,
the packet's bucket index is::

    h     = crc_w(key ^ {4{seed_w}})[window+13 : window]
    index = (base & ~m) | (h & m)

where ``crc_w`` and ``seed_w`` are the CRC and the seed of way ``SELECT.crc``
(see `Exact match`_), the key is the exact key of the packet, and ``window``
is ``SELECT.window`` (a value above 18 counts as 18). The index is formed
with masks, so a group is aligned on a multiple of its size, and bits of
``base`` under the mask are ignored.

The seeds do not decorrelate two selector tables: the CRC is linear, so a
seed only XORs a constant into the hash. Two selector tables in series that
hash the same flow fields (an ECMP table followed by a LAG table) must use
different polynomials (``SELECT.crc``) or windows that share no bit.
Otherwise every flow of one ECMP member leaves on the same LAG member.

Each stage holds a 512-bit liveness vector in ``LIVE[0..15]``, bit *j* of
``LIVE[n]`` for ``live_idx`` 32\ *n* + *j*. A bucket is *usable* when it is
valid and its liveness bit is 1. A lookup reads the primary *P* and the
backup *B* of the packet's index and every primary of the same way-0 row, and
takes the first of:

#. *P*, when it is usable;
#. *B*, when it is usable;
#. the usable primary of the lowest slot of the row among the group's own
   slots (every slot when the size is 3 or more, and otherwise the slots *t*
   with ``t & ~m`` equal to ``index[2:0] & ~m``);
#. a miss.

A packet whose descriptor container is not valid misses without a bucket.
On a hit the action id and action-data address come from the chosen bucket,
the resource index is the packet's bucket index (the same for the three
choices), predicate bit ``hit`` is 1, and the next-table value becomes
``NEXT_TABLE.hit``. A miss takes the miss result (see `Result`_), so a group
whose members are all down can drop or punt through the miss action. A backup
with an action id of its own lets a program count or mark failed-over
packets.

Direct counters, meters and register cells are addressed by the bucket
index, so the load of each bucket can be counted, within the counter array's
8,192 pairs and the meters' 1,024 rows. In a group of more than 8,192 buckets,
buckets *i* and *i* + 8,192 share a counter pair, as every resource index
above the array does.

Liveness registers are not banked, so a change needs no flip. The packet
reads the vector in the clock given in `Ring timing`_, and every bit is 0
after reset, so software sets the bits of live members before a selector
table is enabled.

Selector procedures
-------------------

Software keeps each flow on one member except where membership changes, and
moves each flow at most once a step. Liveness travels on the ring, which is
faster than control slots, and bucket rows travel as posted control slots, so
two ordering rules hold:

* When a bucket's primary changes, its way-0 row is written before its way-1
  row. Otherwise packets between the two slots see the old dead primary and
  the new backup, and the flow moves twice.
* Before a liveness bit is set (a member returns or its index is reused),
  the row writes ahead of it are fenced: software issues a read command and
  waits until ``CMD_STATUS.busy`` reads 0, because the read returns behind
  every earlier slot. Otherwise headers accepted in the last *P* +
  *D*\ :sub:`k` - *k* + 3 clocks through the first clock of the last row
  write's response (see `Ring timing`_), 129 in stage 11 with a deep parse and
  every stage match-dependent, can see the new bit in stage *k* with the old
  row, and those on that row reach the new member of the old index.

Member failure:

#. Clear the member's liveness bit. Its flows go to their backups at once,
   and other flows keep their member.
#. Rewrite each row that holds the member as a primary or a backup: each
   bucket whose primary failed takes its backup as the new primary, and each
   bucket whose primary or backup is the failed member gets a new backup
   among the other live members. Backups are chosen so that every way-0 row
   of the group keeps primaries of at least two line cards when the backups
   of any one member take over. Way-0 rows go before way-1 rows.
#. Leave the bit clear until the member returns or its index is reused.

Double failure: when both the primary and the backup of a bucket are down
(two members on one line card), the bucket takes the lowest usable primary of
its row in its group, so a group with live members drops nothing while
software rewrites, as long as every way-0 row of the group (the group's own
slots, under eight buckets) keeps a usable primary. Software then rewrites the
rows as for a single failure, except that a bucket whose primary and backup
are both down takes the member that the fallback chose as its new primary.

Member addition: assign the new member its liveness index, fence, set the
bit, and move a fair share of buckets from each member to the new one by
row writes, leaving primaries of at least two line cards in every way-0 row of
the group. A moved bucket's flows change member once.

Result
------

An exact table hits on an exact hit, a ternary table on a ternary hit, an
exact-with-ternary table on an exact hit, or else on a ternary hit, and a
selector table on a chosen bucket (see `Selector match`_). On a hit
the action id, action-data address and resource index come from the winning
entry, predicate bit ``hit`` is 1, and the next-table value becomes
``NEXT_TABLE.hit``, except that a ternary hit whose entry has ``next_en`` set
takes the entry's ``next_table``. On a miss, and always for a keyless table,
they come from ``MISS_ACTION`` and ``MISS_RESOURCE``, ``hit`` is 0, and the
next-table value becomes ``NEXT_TABLE.miss``. The resource index addresses
the register cells, counters and meters of the stage, so a moved entry keeps
its state.

Gateway
-------

The gateway decides, for a packet whose next-table value names the stage,
whether the table runs. It makes four comparisons on the match PHV. For
comparison *c*, A is container ``GW_CMP[c].a`` and B is container
``GW_CMP[c].b`` when ``b_cont`` is set and ``GW_CONST[c]`` otherwise, each
zero-extended to 32 bits (a select above 223 reads zero and not valid). With
*M* = ``GW_MASK[c]`` the result *r*\ :sub:`c` is:

.. list-table::
   :header-rows: 1

   * - op
     - Name
     - Result
   * - 0
     - ``EQ``
     - ``(A & M) == (B & M)``
   * - 1
     - ``NE``
     - ``(A & M) != (B & M)``
   * - 2
     - ``LT``
     - ``(A & M) < (B & M)``, unsigned
   * - 3
     - ``GT``
     - ``(A & M) > (B & M)``, unsigned
   * - 4
     - ``VALID``
     - the valid bit of container A
   * - 5, 7
     - ``FALSE``
     - 0
   * - 6
     - ``TRUE``
     - 1

The row *r* = *r*\ :sub:`0` + 2 *r*\ :sub:`1` + 4 *r*\ :sub:`2` + 8
*r*\ :sub:`3` selects the outcome ``GW_TABLE[2r+1:2r]``: 0 runs the table
with predicate bit ``gateway`` 0, 1 runs it with ``gateway`` 1, and 2 or 3
skips it. A skipped table selects no result, runs no action and no stateful
unit, and the next-table value becomes ``GW_CTRL.next``. With
``GW_CTRL.enable`` clear the table always runs and ``gateway`` is 0.

Actions
-------

The stage reads the 256-bit action-data word at the action-data address and
instruction *action id* of its 32 instructions. An instruction has one slot
per container, 224 in all, in container index order. A slot
(``vliw_slot_t``, 40 bits) holds, from bit 0 upwards:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``op``
     - operation, below
   * - 4
     - ``pred_en``
     - predicate enable
   * - 5
     - ``pred_inv``
     - predicate inversion
   * - 7:6
     - ``pred_idx``
     - predicate bit
   * - 9:8
     - ``b_src``
     - source of B: 0 action data, 1 immediate, 2 own container, 3 zero
   * - 16:10
     - ``a_sel``
     - container A, as an index within the width group
   * - 21:17
     - ``b_field``
     - action-data field
   * - 37:22
     - ``imm``
     - immediate
   * - 39:38
     - reserved
     - ignored, kept as written

The slot writes ``dst = op(A, B)`` into its own container, with *w* the
container's width:

* A is container ``a_sel`` of the same width group (B, H or W), zero when
  ``a_sel`` is past the group's end.
* B is chosen by ``b_src``: action-data field ``b_field`` (bits
  ``w*f+w-1:w*f`` with *f* = ``b_field`` modulo 256/*w*), the immediate
  ``imm`` sign-extended from 16 bits and cut to *w*, the slot's own
  container, or zero.
* The predicate: when ``pred_en`` is set the slot runs only when predicate
  bit ``pred_idx`` differs from ``pred_inv``. Predicate bits are 0 ``hit``,
  1 ``gateway``, and 2 and 3 the outputs of SALU 0 and SALU 1 (see `Stateful
  ALUs`_).

All operands are read from the action PHV, so slots never see each other's
results. A slot that runs with an operation other than
``NOP`` sets its container's valid bit, except ``INVALID``.

.. list-table::
   :header-rows: 1

   * - op
     - Name
     - Result (unsigned, modulo 2^w)
   * - 0
     - ``NOP``
     - no write
   * - 1
     - ``SET``
     - B
   * - 2
     - ``COPY``
     - A
   * - 3
     - ``ADD``
     - A + B
   * - 4
     - ``SUB``
     - A - B
   * - 5
     - ``SADD``
     - A + B, saturating at 2^w - 1
   * - 6
     - ``MIN``
     - min(A, B)
   * - 7
     - ``MAX``
     - max(A, B)
   * - 8, 9, 10
     - ``AND``, ``OR``, ``XOR``
     - A & B, A | B, A ^ B
   * - 11
     - ``NOT``
     - ~A
   * - 12
     - ``SHL``
     - A << B, zero when B is *w* or more
   * - 13
     - ``SHR``
     - A >> B (logical), zero when B is *w* or more
   * - 14
     - ``DEPOSIT``
     - ``(rotl(A, r) & m) | (dst & ~m)``, with *r* = ``imm[4:0]`` modulo *w*,
       *m* the ones from bit ``imm[9:5]`` to bit ``imm[14:10]`` inclusive
       (none when the low bit is above the high bit, bits at *w* and above
       ignored); B is not used
   * - 15
     - ``INVALID``
     - clears the container's valid bit, data unchanged

A stage that does not run executes no slot.

The stage's output PHV is the action PHV with the stage's writes applied in
this order, a later write to the same container replacing an earlier one: the
VLIW slots, the SALU 0 output, the SALU 1 output, and the meter color.

Action map
----------

``ACTION_MAP`` gives each of the 32 action ids an 8-bit entry
(``action_map_t``): bits 1:0 the SALU 0 instruction, bit 2 SALU 0 enable,
bits 4:3 the SALU 1 instruction, bit 5 SALU 1 enable, bit 6 counter enable,
bit 7 meter enable. When the table runs, the action it selects (hit or miss)
chooses through this map which stateful units update for the packet. Every
stateful unit is addressed by the packet's resource index *n*, which comes
only from the match result.

Stateful ALUs
-------------

Each stage has SALU 0 and SALU 1. Each owns a register array of 16K x 32 bits,
held as 4,096 rows of 128 bits, and has four instructions in the banked
registers ``SALU[s][i]``. An instruction (``salu_instr_t``) views the array as
cells of *w* = 8, 16, 32 or 64 bits (``width`` 0 to 3), alone or as a pair
(``paired``). A unit is one cell, or a pair of cells, of *u* = *w* or 2\ *w*
bits, and unit *n* is the bits ``[(n*u) mod 128 +: u]`` of row
``((n*u) div 128) mod 4096``. The cell ``lo`` is the low *w* bits of the unit
and ``hi``, in a pair, the high *w* bits. A single cell has no ``hi``: it reads
as zero and is never written. Every other bit of the row is left unchanged.

All arithmetic is unsigned modulo 2\ :sup:`w`. The operands are:

* P, container ``operand`` of the match PHV, zero-extended (zero when the
  select is above 223), cut to *w* bits.
* C0 and C1, the instruction's ``const0`` and ``const1`` sign-extended from
  32 bits and cut to *w* bits.

Comparator *c* (0 or 1) compares L, which is ``hi`` when ``cmp_c_hi`` is set
and ``lo`` otherwise, with R, which is P when ``cmp_c_phv`` is set and C\ *c*
otherwise. Its ``op`` is 0 false, 1 true, 2 ``L == R``, 3 ``L != R``,
4 ``L < R``, 5 ``L >= R``, 6 ``L > R``, 7 ``L <= R``. The conditions are
``cond_lo = lo_cond[2*cmp1 + cmp0]`` and ``cond_hi = hi_cond[2*cmp1 + cmp0]``.

When ``cond_lo`` holds, ``lo`` becomes ``lo_op(lo, X)`` with X = P if
``lo_phv`` is set and C0 otherwise. When ``cond_hi`` holds in a pair, ``hi``
becomes ``hi_op(hi, X)`` with X = P if ``hi_phv`` is set and C1 otherwise. The
update ops are:

.. list-table::
   :header-rows: 1

   * - op
     - Name
     - New value
   * - 0, 7
     - ``KEEP``
     - unchanged
   * - 1
     - ``SET``
     - X
   * - 2
     - ``ADD``
     - cell + X
   * - 3
     - ``SUB``
     - cell - X
   * - 4
     - ``SADD``
     - cell + X, saturating at 2\ :sup:`w` - 1
   * - 5
     - ``SSUB``
     - cell - X, saturating at 0
   * - 6
     - ``RSUB``
     - X - cell

The output V (``out_sel``) is none (0), the old ``lo`` (1), the old ``hi``
(2), the new ``lo`` (3), the new ``hi`` (4), comparator 0 (5), comparator 1
(6) or ``cond_lo`` (7), the last three as 0 or 1. When V is not none and
``out_cont`` is below 224, V is written into container ``out_cont`` (its low
bits, zero-extended or cut to the container's width) and the container's
valid bit is set.
Predicate bit 2 (SALU 0) or 3 (SALU 1) is 1 when V is not none and not zero
over *w* bits, and 0 otherwise, also when the SALU does not run.

The SALU does one read-modify-write per clock at any row, including the same
row every clock. Each cell therefore ends equal to the updates of the packets
and control slots that reached it, applied one by one in stream order, and
every packet sees the state left by every slot ahead of it.

Counters
--------

Each stage has 8,192 counter pairs. Pair *n* is held in one 128-bit row, with
the packet count in bits 63:0 and the byte count in bits 127:64. A packet with
the counter enabled adds 1 to the packet count and its packet length (H92 bits
13:0 of the match PHV) to the byte count of pair ``n mod 8192``, both modulo
2\ :sup:`64`.

Meters
------

Each stage has 1,024 two-rate three-color meters after "A Two Rate Three Color
Marker", section 3 (Metering) and section 4 (Marking). A packet with the meter enabled uses meter ``n mod 1024``.
The meter row (``meter_row_t``, 256 bits) holds, from bit 0 upwards:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:0
     - ``tc``
     - committed bucket, in units of 2\ :sup:`-16` byte
   * - 79:40
     - ``tp``
     - peak bucket, in units of 2\ :sup:`-16` byte
   * - 127:80
     - ``last``
     - meter time of the last update
   * - 143:128
     - ``cir``
     - committed rate, ``mant[11:0] * 2^exp[15:12]`` units of 2\ :sup:`-16`
       byte per meter-time unit
   * - 159:144
     - ``pir``
     - peak rate, same format
   * - 183:160
     - ``cbs``
     - committed burst size, bytes
   * - 207:184
     - ``pbs``
     - peak burst size, bytes
   * - 208
     - ``aware``
     - color-aware mode
   * - 255:209
     - reserved
     - kept as written

For a packet with meter time *t* (``{H94, W62}`` of the match PHV) and length
*B* bytes (H92 bits 13:0), with *b* = *B* * 2\ :sup:`16`:

1. The elapsed time is *e* = ``(t - last) mod 2^48``, taken as 0 when it is
   2\ :sup:`47` or more, and limited to 2\ :sup:`24` - 1.
2. The refills are ``Ac = (e * cir.mant) << cir.exp`` and
   ``Ap = (e * pir.mant) << pir.exp``, exact.
3. ``Tc = min(tc + Ac, cbs * 2^16)`` and ``Tp = min(tp + Ap, pbs * 2^16)``.
4. The pre-color is green in color-blind mode, and in color-aware mode
   bits 1:0 of B61 of the match PHV (0 green, 1 yellow, 2 or 3 red).
5. If the pre-color is red or ``Tp < b``, the packet is red. Otherwise, if
   the pre-color is yellow or ``Tc < b``, it is yellow and ``Tp`` is reduced
   by *b*. Otherwise it is green and both are reduced by *b*.
6. The row is written back with ``tc = Tc``, ``tp = Tp`` and ``last = t``,
   the rest unchanged.
7. The color (0 green, 1 yellow, 2 red) is written into B61 of the stage's
   output PHV with its valid bit set.

Note that the elapsed-time limit means a bucket whose rate would take longer
than 2\ :sup:`24` - 1 meter-time units to fill it from empty refills at most
``(2^24 - 1) * rate`` after an idle gap. Software that needs a longer gap to
count sets a larger rate or a smaller burst.

Meters, like counters and SALUs, do one read-modify-write per clock at any
row, and the state each packet sees and leaves is that of stream order. A
control write replaces the whole row, and the packets behind it use the new
row in full, profile included, for their refill and their write-back.

Dependencies and latency
------------------------

``DEPENDENCY`` of stage *k* (1 to 11) sets how stage *k* follows stage
*k* - 1. Stage 0 always takes the parser's output and its setting is ignored.

.. list-table::
   :header-rows: 1

   * - Setting
     - Match PHV of stage *k*
     - Action PHV of stage *k*
     - Output PHV of stage *k*
     - Clocks added
   * - match (0, and 3)
     - output PHV of *k* - 1
     - its match PHV
     - action PHV with *k*'s writes
     - 9
   * - action (1)
     - match PHV of *k* - 1
     - output PHV of *k* - 1
     - action PHV with *k*'s writes
     - 3
   * - none (2)
     - match PHV of *k* - 1
     - action PHV of *k* - 1
     - output PHV of *k* - 1 with *k*'s writes
     - 1

So under ``action`` the keys, gateway and stateful operands of stage *k* do
not see the results of stage *k* - 1, but its VLIW operands do; under
``none`` stage *k* sees none of them, and its writes are laid over the output
of *k* - 1. When both stages write one container, the write of stage *k*
stays. Whether stage *k* runs is always decided on the next-table value after
stage *k* - 1, under every setting.

A packet's latency is fixed by the program:
``2 + parser + 9 + sum(added clocks of stages 1 to 11) + 8``, with the parser
at 18 clocks in shallow mode and 38 in deep mode (see `Latency`_). Enabled
and disabled stages count alike. The setting changes only while the pipeline
is idle (see `Refused operations`_).


Deparser
========

The deparser program is a list of 128 emit entries
(``emit_entry_t``: ``enable``, ``cond``, ``cont``). In list order, an enabled
entry whose ``cond`` container is valid emits the bytes of container ``cont``,
most significant byte first, after the bytes emitted before it. The edited
header is the emitted bytes, cut at 256 bytes. ``emitted_len`` is the number of
bytes kept, and ``truncated`` is set when bytes were cut. Bytes of
``o_tm_hdr`` at and above ``emitted_len`` are zero.

Digests
=======

A packet whose digest type container (B60) holds a value *t* from 1 to 8
produces a digest record from field list *t* - 1. Other values produce none.
The drop bit plays no part, so a dropped packet produces its record too. B60,
the head and the fields are read from the PHV as it leaves stage 11, which is
the PHV that also gives the packet's metadata word.
The record is a 16-byte head followed by the field bytes:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0
     - *t*
   * - 1
     - number of field bytes
   * - 2, 3
     - container H93, all 16 bits, most significant byte first
   * - 4 to 9
     - timestamp ({H95, W63}), most significant byte first
   * - 10 to 15
     - zero
   * - 16 onwards
     - each enabled field of the list in list order, its container's bytes
       most significant first

A record of *L* bytes leaves as ``ceil(L/16)`` beats. Record byte *n* is byte
``n mod 16`` of beat ``n / 16``. ``o_axis_tlast`` marks the last beat, whose
``tkeep`` has its low ``L - 16*(beats-1)`` bits set, and whose bytes above
them are zero. The stream follows the
AXI4-Stream rules: once ``tvalid`` is high, it and the beat stay unchanged
until ``tready`` is high. While ``tvalid`` is low, ``tdata``, ``tkeep`` and
``tlast`` carry no defined value.

Records pass a token bucket and a FIFO of 16 records. The record of a packet
that leaves on the TM port in clock *T* arrives at the bucket in clock
*T* - 3, and the edge that ends clock *T* - 3 is the edge at which the rules
below take or drop it and at which ``SENT``, ``DROP_TOKEN`` or ``DROP_FULL``
counts it. At most one record arrives per clock, in packet order. The bucket
holds up to ``BURST * 65536`` units. It is zero in clock *R*, and ``RATE``
units are first added at the edge that ends clock *R*. At every clock edge, if a
record arrives, the bucket holds at least 65,536 units and the FIFO holds
fewer than 16 records, the record enters the FIFO, 65,536 units are taken
and ``RATE`` units are added; otherwise ``RATE`` units are added. The bucket
never exceeds its cap. A record that finds fewer than 65,536 units is dropped
and counted in ``DROP_TOKEN``. A record that finds tokens but a full FIFO is
dropped and counted in ``DROP_FULL``. A record leaving the FIFO at the same
edge frees its place only after that edge, and a record holds its place
until its last beat is taken. Every drop sets
``ERR_STATUS.digest_drop``, which reads 1 from clock *T* - 1. Packets are
never delayed by digests, and the records that leave are, in order, exactly those accepted.

Control plane
=============

AXI4-Lite
---------

The slave has one read and one write in flight. A write is taken when both its
address and its data have arrived, and the slave can take a new write every
second clock. ``wstrb`` other than ``4'hF`` writes nothing and answers SLVERR.
Reads and writes of addresses that no register answers, and writes to
read-only registers, answer SLVERR and change nothing. These answers, and a
``wstrb`` other than ``4'hF``, set ``ERR_STATUS.bad_access`` and count in
``BAD_ACCESS``. Address bits 1:0 are ignored. Write-only registers read as zero with OKAY. Register bits that are
not listed read as zero and ignore writes. A read answered SLVERR returns
zero data. Reads and writes are
independent, and a read is answered while a write is held.

Access order
------------

A write to a global register is applied at the end of the clock in which the
slave takes it, the clock of the later of its AW and W handshakes, and
``o_axil_bvalid`` rises for it in the next clock. A held write (see `Indirect
table access`_) is likewise applied in the clock before its ``bvalid``. A read
returns a global register as it stands in the clock of its AR handshake (see
`Pipeline counters`_), and ``o_axil_rvalid`` rises for it in the next clock.
It includes every write whose ``bvalid`` rose in that clock or earlier and no
write applied in that clock itself, so a read whose AR handshake falls in the
clock of the later handshake of a write to the same register returns the old
value. This holds for a read of ``ERR_STATUS`` in the clock of a write of one
to clear it too. Counters and status bits that events update follow the same
rule, and a read includes the updates of earlier clocks and none of its own
clock.

Two accesses to one ring register are ordered by the ring (see `Ring
timing`_). A ring read returns the value of a ring write to the same register
when its AR handshake comes in a later clock than the write's later
handshake, and the old value when it comes in the same clock or earlier.
Reads pass a write held by a flip (see `Flips`_) and return the old value
until it is applied.

Error handling
--------------

Every error sets its bit in ``ERR_STATUS`` and, except the digest drops that
the digest unit counts, adds one to its own counter. The table below gives each
error's cause and answer. A bit stays set until software writes a one to it.
``o_irq`` is high in every clock in which a bit of ``ERR_STATUS`` and the same
bit of ``IRQ_EN`` both read 1, and low in every other clock. The global
block's counters are 16 bits wide, saturate at 65,535 and are cleared only by reset and by
``ERR_CLEAR``. Clearing a status bit leaves its counter alone, and clearing a
counter through ``ERR_CLEAR`` leaves its status bit alone.

An error is raised in one clock, and its status bit and its counter show it
from the next clock on. A write of ``ERR_STATUS`` or ``ERR_CLEAR`` acts in its
apply clock, so the cleared bits and counters read 0 from the first clock of its
response. An error raised in the apply clock is kept: its bit stays set, and
its counter reads the number of its errors raised in that clock (1, or 2 for
a read and a write answered ``bad_access`` together).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Error
     - First clock in which its bit reads 1
   * - ``refused``, ``bad_cmd``, ``bad_access``
     - the first clock in which the SLVERR response (``o_axil_bvalid`` or
       ``o_axil_rvalid``) is valid
   * - ``unclaimed``
     - *S* + *L* - 6 for a control slot that entered in clock *S*, with *L*
       the program's latency (see `Indirect table access`_)
   * - ``credit_overflow``
     - *t* + 2 for a credit dropped in clock *t*
   * - ``bad_hdr``
     - *a* + 3 for a header accepted in clock *a*
   * - ``digest_drop``
     - *T* - 1 for the record of a packet that leaves in clock *T*

.. list-table::
   :header-rows: 1
   :widths: 8 14 46 18 14

   * - Bit
     - Name
     - Cause
     - Answer
     - Counter
   * - 0
     - ``refused``
     - a change of parse depth or dependency while slots are in flight
     - SLVERR, nothing changes
     - ``REFUSED``
   * - 1
     - ``unclaimed``
     - a write, read or read-and-clear slot that no unit executes, such as an
       address beyond a table's size
     - OKAY (posted); a read returns zero data
     - ``UNCLAIMED``
   * - 2
     - ``credit_overflow``
     - a credit returned while 4,095 are held
     - credit dropped
     - ``CREDIT_OVF``
   * - 3
     - ``bad_hdr``
     - a header that breaks the interface rules
     - header passed through unparsed
     - ``BAD_HDR``
   * - 4
     - ``digest_drop``
     - a digest record dropped by the limiter or at a full FIFO
     - record dropped
     - ``DROP_TOKEN``, ``DROP_FULL`` (digest unit)
   * - 5
     - ``bad_cmd``
     - a write of ``CMD`` whose op, table or stage is not listed
     - SLVERR, no slot is sent
     - ``BAD_CMD``
   * - 6
     - ``bad_access``
     - an access to an address that no register answers, a write to a
       read-only register, or ``wstrb`` other than ``4'hF``
     - SLVERR, nothing changes
     - ``BAD_ACCESS``

A read and a write whose SLVERR responses first become valid in the same
clock count two. A write with
``wstrb`` other than ``4'hF`` is a bad access whatever its address and data. It
is answered at once, even to ``CMD`` while a command is busy, and is never
refused or counted as a bad command.

Global registers (``0x00000``):

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 64

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - ``0x505A4C01``
   * - 0x004
     - ``CTRL``
     - RW
     - [0] ingress enable, [1] deep parse mode, [7:4] first table
   * - 0x008
     - ``STATUS``
     - RO
     - [0] init done, [1] idle, [2] command busy (``CMD_STATUS.busy``), [3]
       flip pending, set by the write of a flip command until its slot has
       returned from the deparser
   * - 0x00C
     - ``ERR_STATUS``
     - W1C
     - [0] refused, [1] unclaimed command, [2] credit overflow, [3] bad header,
       [4] digest drop, [5] bad command, [6] bad access
   * - 0x010
     - ``IRQ_EN``
     - RW
     - [6:0] interrupt enable per ``ERR_STATUS`` bit
   * - 0x014
     - ``REFUSED``
     - RO
     - [15:0] refused writes, saturating
   * - 0x018
     - ``CREDITS``
     - RO
     - [11:0] credits held
   * - 0x01C
     - ``IN_FLIGHT``
     - RO
     - [15:0] slots of any kind in the pipeline (see `Pipeline counters`_)
   * - 0x020
     - ``PKT_IN``
     - RO
     - [31:0] headers accepted, wrapping from 0xFFFFFFFF to 0
   * - 0x024
     - ``PKT_OUT``
     - RO
     - [31:0] packets sent to the TM, wrapping from 0xFFFFFFFF to 0
   * - 0x028
     - ``UNCLAIMED``
     - RO
     - [15:0] unclaimed control slots, saturating
   * - 0x02C
     - ``CREDIT_OVF``
     - RO
     - [15:0] credits returned beyond the maximum, saturating
   * - 0x030
     - ``BAD_HDR``
     - RO
     - [15:0] headers flagged as breaking the interface rules, saturating
   * - 0x034
     - ``BAD_CMD``
     - RO
     - [15:0] commands answered SLVERR, saturating
   * - 0x038
     - ``BAD_ACCESS``
     - RO
     - [15:0] accesses answered SLVERR for their address, access or strobes,
       saturating
   * - 0x03C
     - ``ERR_CLEAR``
     - WO
     - [6:0] a one clears the counter of that ``ERR_STATUS`` bit; bit 4 has
       no counter here and is ignored
   * - 0x100
     - ``CMD``
     - RW
     - [2:0] op, [7:4] table, [11:8] stage; a write issues the command, and a
       read returns the fields of the last command issued
   * - 0x104
     - ``CMD_ADDR``
     - RW
     - [15:0] table address, or [11:0] stage mask for a flip
   * - 0x108
     - ``CMD_STATUS``
     - RO
     - [0] busy, [1] last command unclaimed
   * - 0x200 to 0x25C
     - ``STAGING[0..23]``
     - RW
     - entry data, word *i* is data bits ``32i+31:32i``

``STATUS.idle`` reads 1 in a clock in which no slot of any kind is in the
pipeline, no command or initialization slot is waiting to enter, and
``o_hdr_ready`` is low, so that no header can be accepted in the same clock.
A header accepted in clock *a* is in the pipeline from clock *a* + 1 through
the clock of its ``o_tm_valid``. A control, flip or initialization slot that
entered in clock *S* is in the pipeline from clock *S* + 1 through clock
*S* + *L*, with *L* the program's latency. A command waits to enter from the
first clock of its ``CMD`` write's response through the clock in which its
slot enters, and initialization slots wait from clock *R* through clock
*R* + 8,192. Digest
records in the bucket, the FIFO or on the stream, ring accesses and AXI4-Lite
transactions do not count.
Software disables the ingress and waits for ``idle`` before changing the parse
depth or a dependency setting, because with the ingress enabled
``o_hdr_ready`` is high in most clocks and the change is refused.

Pipeline counters
-----------------

A read of a global register returns the value that the register holds in the
clock of the read's address handshake. The clocks below are counted as in
`Latency`_, and *L* is the latency of the program loaded.

``IN_FLIGHT`` counts the slots that have entered the pipeline and not left it.
A slot enters in the clock in which the ingress accepts it and leaves in the
clock in which it reaches the end of the deparser, which for a packet is its
clock of ``o_tm_valid``. Every kind of slot counts: headers (bad headers
included), command slots for writes, reads, read-and-clears and flips (claimed
or not) and initialization slots. All of them take *L* clocks, so a slot
accepted in clock *a* is counted in clocks *a* + 1 to *a* + *L*. A read in
the clock that accepts a slot does not see it, and a read in the clock of a
packet's ``o_tm_valid`` still counts that packet. A parser re-entry is the
same packet and is not counted again, and neither the idle clock behind a
read-and-clear nor a clock claimed by a re-entry counts. The count is zero
after reset and never exceeds *L*.

A read, read-and-clear or flip slot returns to the control unit as it enters
the deparser. ``CMD_STATUS.busy`` and ``STATUS.flip_pending`` are therefore
clear from clock *a* + *L* - 6, while ``IN_FLIGHT`` still counts the slot up
to clock *a* + *L*, and ``STATUS.idle`` rises only after that.

``PKT_IN`` counts accepted headers, bad headers included, and ``PKT_OUT``
counts clocks of ``o_tm_valid``. A header accepted in clock *a* is counted
from clock *a* + 1, and a packet sent in clock *d* from clock *d* + 1. Both
counters are 32 bits wide and wrap from 0xFFFFFFFF to 0. Only reset clears
them. Reading them changes nothing, and there is no read-and-clear. In every
clock ``IN_FLIGHT`` equals ``PKT_IN`` - ``PKT_OUT`` (modulo 2\ :sup:`32`)
plus the command and initialization slots in the pipeline.

Indirect table access
---------------------

Software writes the entry into the staging registers, the target address into
``CMD_ADDR`` and the command into ``CMD``. The command ops are write (1), read
(2), read-and-clear (3) and flip (4). The block copies the staging registers,
the address and the command into a control slot, which enters the pipeline
ahead of waiting headers. Writes are posted. A read, a read-and-clear or a
flip is outstanding until its slot reaches the deparser, which returns the
data of a read or a read-and-clear into the staging registers.
``CMD_STATUS.busy`` is set from the write of ``CMD`` until the slot has entered
the pipeline and, for a read, a read-and-clear or a flip, until it has
returned.

The slot of a command enters the pipeline in clock *B* + 1, where *B* is the
first clock in which the response of its ``CMD`` write is valid. When a parser
re-entry claims clock *B* + 1, the slot enters in the first later clock that
no re-entry claims. It enters whether or not the ingress is enabled and
whether or not credits are held, and ``o_hdr_ready`` is low in the clock *S*
in which it enters. ``CMD_STATUS.busy`` reads 1 from clock *B*. After a write
it reads 0 from clock *S* + 1. A read, a read-and-clear or a flip returns to
the control plane in clock *S* + *L* - 7, with *L* the latency of a header
accepted in clock *S* (see `Latency`_), and ``busy`` and
``STATUS.flip_pending`` read 0, and the staging registers hold the read data,
from clock *S* + *L* - 6. A held write of ``CMD``, ``CMD_ADDR`` or a staging
register is applied in the first clock in which ``busy`` reads 0, and its
response is valid from the next clock.

While ``busy`` is set, and until initialization is done, a write to ``CMD``,
``CMD_ADDR`` or a staging register is held. The slave takes it, but applies it
only at the end of the first clock in which a read would return
``CMD_STATUS.busy`` = 0 and ``STATUS.init_done`` = 1, and ``o_axil_bvalid``
rises for it in the next clock. A returning read or read-and-clear writes its
data into the staging registers at the clock edge at which ``busy`` clears,
one clock before a held staging write is applied. Software therefore never
loses an entry by issuing commands back to back, and a returning read never
overwrites staging that software is refilling. A read of one of these
registers while a write to it is held returns the value before that write.

A ``CMD`` write is checked when it is applied, after any hold. It is a bad
command unless its op is 1 to 4 and, for ops 1 to 3, its table is 0 to 9 and
its stage 0 to 11. A flip ignores the table and stage fields and bits 15:12 of
``CMD_ADDR``. A bad command answers SLVERR, sets ``ERR_STATUS.bad_cmd`` and
counts in ``BAD_CMD``. It sends no slot and changes no other register, so
``CMD`` still reads the last command issued and ``CMD_STATUS.unclaimed``
keeps its value. A control slot that no unit executes (an
address beyond the table's size) sets ``ERR_STATUS.unclaimed`` and
``CMD_STATUS.unclaimed``, and a read of it returns zero data.
Every write, read or read-and-clear slot is found unclaimed, or not, when it
returns in clock *S* + *L* - 7, posted writes included, and ``CMD_STATUS.unclaimed``, ``ERR_STATUS.unclaimed``
and ``UNCLAIMED`` show it from clock *S* + *L* - 6. A posted write can
therefore set the bit after the next command was issued. A write of ``CMD``
that issues a command clears ``CMD_STATUS.unclaimed`` from the first clock of
its response, unless a returning slot sets it in that same clock, in which case
it reads 1.

Tables and their staging layout (table id in ``CMD[7:4]``):

.. list-table::
   :header-rows: 1

   * - Id
     - Table
     - Address
     - Staging words
   * - 0
     - exact ways
     - ``{way, row[10:0]}``
     - 0 to 4 entry 0, 5 to 9 entry 1 (a whole row is written); as selector
       buckets, row bits ``32w+31:32w`` in word *w*, bucket *b* in row bits
       ``40b+39:40b``
   * - 1
     - stash
     - ``bank * 4 + entry``
     - 0 to 4
   * - 2
     - action data
     - row 0 to 4095
     - 0 to 7
   * - 3
     - instructions
     - ``action * 16 + chunk``, chunk 0 to 13
     - 0 to 19, slot 16 * chunk + *i* in bits ``40i+39:40i``
   * - 4
     - ternary entry
     - entry 0 to 255
     - 0 to 11 (``tern_entry_t``)
   * - 5
     - chained ternary entry
     - *p* 0 to 127, entries 2\ *p* and 2\ *p* + 1
     - 0 to 21 (``tern_pair_t``)
   * - 6, 7
     - SALU 0, SALU 1 register rows
     - row 0 to 4095
     - 0 to 3
   * - 8
     - counter pairs
     - pair 0 to 8191
     - 0 to 3, packets in 0 and 1, bytes in 2 and 3
   * - 9
     - meter rows
     - meter 0 to 1023
     - 0 to 7 (``meter_row_t``)

An entry in staging words is the packed structure from bit 0 upwards, the low
bits of a field in the lower word. The action word of an exact or ternary
entry is [31] ``valid``, [30:17] ``res_idx``, [16:5] ``ad_addr`` and [4:0]
``action``. Exact entry 0 has its key in words 0 to 3 and its action word in
word 4, and entry 1 the same in words 5 to 9. A ternary entry has its value in
words 0 to 4, its mask in words 5 to 9, its action word in word 10 and
[4] ``next_en`` and [3:0] ``next_table`` in word 11. A chained entry has the
low value in words 0 to 4, the low mask in words 5 to 9, the high value in
words 10 to 14, the high mask in words 15 to 19, its action word in word 20
and ``next_en`` and ``next_table`` in word 21 as in word 11. Writing it sets both entries valid or invalid together and gives
entry 2\ *p* + 1 the same action fields. Reading it returns the action fields
of entry 2\ *p* and a valid bit that is the AND of the two entries' valid
bits.

A ternary write takes effect for the whole entry, value, mask, valid bit and
action fields, and for both halves of a chained entry, at its place in the
stream. A SALU, counter or meter slot enters the same read-modify-write
pipeline as the packets: a write replaces the row, a read returns the row as
the slots ahead of it left it, and a read-and-clear returns it and leaves
zero, each in stream order with the packets' updates.

A read-and-clear returns the row and writes zero to it. The ingress leaves the
clock behind a read-and-clear slot idle, because for the exact ways, stash,
action data and instructions the zero is written into a one-port RAM in the
first clock that no packet reads it. When a parser re-entry claims the clock
behind a read-and-clear, the idle clock moves to the first clock that no
re-entry claims, so every clock refused to a header has exactly one cause. A read returns zero in
the staging words above the entry and in the bits above the entry in its last
word (bits 31:5 of ternary word 11 and of chained word 21). A command to an address beyond a table's
size is unclaimed, and so is an instruction chunk of 14 or 15.

Ordering of table writes
------------------------

Control slots travel in the packet stream. Each part of an entry is written at
the pipeline point where packets read that part, so a table write takes effect
exactly at its place in the stream: headers accepted in clocks before the
clock *S* in which the slot entered see the old entry, and headers accepted
after clock *S* see the new one.
A read returns the entry as the packets around it see it. No lookup ever sees
a half-written entry.

A cuckoo move of a resident key K is two ordered writes: first K is written
into its new place, then its old place is overwritten. Between the two slots
K is present in both places and every lookup finds it; a duplicate always
returns the same action fields, so the order of hits decides nothing.
Outside a move, software must keep every key in at most one place among the
rows and the stash that one bank's lookup reads, and must
copy the resource index with the entry so that its state follows the key.

Atomic updates
--------------

Each command writes one unit whole, at one place in the stream, and every
packet sees either all of the old unit or all of the new one:

.. list-table::
   :header-rows: 1

   * - Table
     - Unit of one command
   * - exact ways
     - one row of one way, both of its entries
   * - stash
     - one entry of one bank
   * - action data
     - one 256-bit row
   * - instructions
     - one chunk of 16 slots
   * - ternary entry
     - value, mask, valid bit and action fields of one entry
   * - chained ternary entry
     - both entries of the pair, with their action fields
   * - SALU rows, counter pairs, meter rows
     - one register row, one counter pair, one meter row

Nothing larger is atomic under traffic. An instruction takes 14 commands, and
packets between two chunks see a mix of old and new slots. Software therefore
writes a new instruction under an action id that no entry uses, and then
points the entries or the miss action at it. In the same way an entry is
written after the action-data row and the instruction that it points to.
Writes to banked stage registers reach the shadow bank only, and a flip makes
the whole shadow bank of every stage in its mask active at one place in the
stream (see `Flips`_). A parser entry is committed whole by ``PCOMMIT`` (see
`Parser`_). Every other register write, to a global register,
``PARSER_CFG``, an ``EMIT`` entry or a digest register, takes effect on its
own, so a change that packets must see whole and that spans several of these
registers is made while the ingress is disabled.

Flips
-----

A flip command sends a marker with a stage mask. Stages in the mask swap banks
as the marker passes, so every packet sees either all old or all new
configuration in each stage. Headers accepted before the clock *S* in which
the flip slot enters the pipeline use the old active bank in every stage of
the mask, and headers accepted after clock *S* use the new one. A ring write
to a banked register whose response came before the flip's ``CMD`` write was
taken is in the bank that the flip makes active, because the slave has one
write in flight. The flip is outstanding until the marker reaches
the deparser. While it is outstanding, a ring write to a banked register
(offset below ``0x800``) of a stage in the mask is held, so that software can
write the new shadow bank immediately after issuing the flip. After a flip the
shadow bank holds the previous configuration.

The stash is addressed with its bank and is not held by a flip. Software
prepares the stash of the bank that a flip will make active before it issues
the flip, and a write to the active bank's stash takes effect in stream order
like any other table write.

A flip swaps the banked registers of each stage in its mask: ``TABLE_CTRL``,
the key and hash settings, ``SELECT``, the ternary region, ``NEXT_TABLE``, ``MISS_ACTION``,
``MISS_RESOURCE``, the gateway, the action map and the SALU instructions.
Lookups also read the stash of the packet's bank. The way rows, action data,
instructions, ternary entries, register arrays, counters and meters have one
copy, which both banks share. A flip therefore retargets a whole exact table
when the two banks use disjoint row ranges of the ways (``WAY0_ROWS`` and
``WAY1_ROWS``), each with the stash of its own bank, and a keyless table
through ``MISS_ACTION`` and ``MISS_RESOURCE``, provided that the action data,
instructions and resource indices of the new table lie where the old table
does not reach. A ternary table is retargeted in the same way when the two
banks' regions (``TERN_RANGE``) hold disjoint entries. Software fills the
shadow region with entry writes under traffic and then flips. Each packet
uses the region, key length and chaining of one bank, and a chained table
compares halves only as pairs inside that region. Every packet therefore sees
the whole old or the whole new table.

A flip between an exact bank and a selector bank of one stage works the same
way when the exact table's rows and the selector's groups lie in disjoint
rows of the ways. ``LIVE`` is not banked, and both banks' selector tables use
the one vector.

A ring read of a banked register or of ``STAGE_STATUS`` of a stage in the mask
returns the old shadow bank and active bank when its AR handshake comes before
``o_axil_bvalid`` rises for the flip's ``CMD`` write, and the new ones when it
comes in a clock in which ``STATUS.flip_pending`` reads 0 again. In between,
which of the two it returns is free.

Refused operations
------------------

A write to ``CTRL`` that would change ``deep``, or any write to a stage's
``DEPENDENCY``, is checked against ``STATUS.idle`` in its check clock, the
clock of the later of its address and data handshakes. If the pipeline is
not idle in that clock, the write is refused: nothing changes, the answer is
SLVERR, ``ERR_STATUS.refused`` is set and ``REFUSED`` counts it.

A write that passes the check goes ahead and its answer is OKAY. A
``DEPENDENCY`` write then travels the configuration ring, so it reaches the
stages some clocks later and its response comes 17 clocks after the ring
sends it (see `Ring timing`_), which is the check clock unless a ring read
goes first. To keep
every header under one setting, ``o_hdr_ready`` is low in every clock from
the check clock up to and including the first clock in which
``o_axil_bvalid`` is high for that write. This holds for a ``CTRL`` write that
changes ``deep`` too, whose response comes in the clock after its check
clock. A header offered in these clocks waits, as it does behind a control
slot, and no control slot enters the pipeline in them either. The first
header accepted after the write runs under the new setting in every stage and
in the parser.

Configuration ring
------------------

Registers outside the global block are reached over the configuration ring,
which carries one access at a time. An access asks for the ring in the clock
in which it arrives, which is the clock of its address handshake for a read
and the check clock for a write. It is granted in that clock if the ring is
free, and otherwise in the clock in which the response of the access on the
ring becomes valid. A read and a write that ask in the same clock are granted
read first. The response of an access granted in clock *g* is valid from
clock *g* + 17. A ring access is therefore answered within 34 clocks of its
arrival, except a write held behind a flip (see `Flips`_), which asks for the
ring only when it is released. An access to an address inside a unit that no
register answers goes round the ring and is answered SLVERR at *g* + 17. An
access outside every unit (stage numbers 12 to 15 included) and a refused
write do not use the ring and are answered in the clock after they arrive.
Unit bases:

.. list-table::
   :header-rows: 1

   * - Base
     - Unit
   * - 0x10000
     - parser
   * - 0x20000 + 0x1000 * *k*
     - stage *k*
   * - 0xE0000
     - deparser
   * - 0xF0000
     - digest

Each unit, the global block at 0x00000 included, spans 0x1000 bytes from its
base, and every other address is outside every unit.

Parser registers:

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``PARSER_CFG``
     - RW
     - [7:0] start state, [15:8] start lookahead offset
   * - 0x100 to 0x14C
     - ``PSTAGING[0..19]``
     - RW
     - entry words, below
   * - 0x180
     - ``PCOMMIT``
     - WO
     - [7:0] entry index; writes the staging into that entry in one clock
   * - 0x184
     - ``PLOAD``
     - WO
     - [7:0] entry index; copies that entry into the staging

Parser entry words: word 0 lookahead value, word 1 lookahead mask, word 2
``[31]`` valid, ``[15:8]`` state mask, ``[7:0]`` state value, word 3
``[24]`` done, ``[23:16]`` next lookahead offset, ``[15:8]`` advance,
``[7:0]`` next state, words 4 to 19 extraction 0 to 15 as ``[31]`` enable,
``[15:8]`` container, ``[7:0]`` offset.

Stage registers (offsets below ``0x800`` are banked):

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``TABLE_CTRL``
     - RW
     - [0] enable, [3:1] match kind
   * - 0x004
     - ``EXACT_KEY``
     - RW
     - [4:0] key length in bytes
   * - 0x008
     - ``NEXT_TABLE``
     - RW
     - [3:0] on hit, [7:4] on miss
   * - 0x00C
     - ``MISS_ACTION``
     - RW
     - [4:0] action id, [19:8] action-data address
   * - 0x010
     - ``MISS_RESOURCE``
     - RW
     - [13:0] resource index
   * - 0x014, 0x018
     - ``HASH_SEED0``, ``HASH_SEED1``
     - RW
     - [31:0] seeds of way 0 and way 1
   * - 0x01C, 0x020
     - ``WAY0_ROWS``, ``WAY1_ROWS``
     - RW
     - [10:0] row mask, [26:16] row base
   * - 0x024
     - ``TERN_KEY``
     - RW
     - [5:0] ``len``, ternary key length in bytes
   * - 0x028
     - ``TERN_RANGE``
     - RW
     - [7:0] ``first`` entry or pair, [15:8] ``count`` (0 for the whole
       table), [16] ``clipped`` (read only)
   * - 0x02C
     - ``SELECT``
     - RW
     - [7:0] ``desc``, descriptor container; [8] ``crc``, CRC of way 0 or
       way 1; [20:16] ``window``, low bit of the 14-bit hash window (above
       18 counts as 18)
   * - 0x040 to 0x07C
     - ``EXACT_KEY_SEL[0..15]``
     - RW
     - [8:0] PHV byte of exact key byte *j*
   * - 0x080 to 0x11C
     - ``TERN_KEY_SEL[0..39]``
     - RW
     - [8:0] PHV byte of ternary key byte *j*
   * - 0x140
     - ``GW_CTRL``
     - RW
     - [0] enable, [7:4] next table on a skip
   * - 0x144
     - ``GW_TABLE``
     - RW
     - outcome of row *r* in bits ``2r+1:2r``
   * - 0x180 + 0x10 * *c*
     - ``GW_CMP[c]``
     - RW
     - [7:0] container A, [15:8] container B, [18:16] op, [19] B is a
       container; *c* 0 to 3
   * - 0x184 + 0x10 * *c*
     - ``GW_MASK[c]``
     - RW
     - [31:0] mask
   * - 0x188 + 0x10 * *c*
     - ``GW_CONST[c]``
     - RW
     - [31:0] constant B
   * - 0x200 + 4 * *m*
     - ``ACTION_MAP[m]``
     - RW
     - entry of action 4\ *m* + *i* in bits ``8i+7:8i``; *m* 0 to 7
   * - 0x240 + 0x40 * *s* + 0x10 * *i*
     - ``SALU_CTRL[s][i]``
     - RW
     - ``salu_ctrl_t``: [1:0] width, [2] paired, [5:3] cmp0 op, [6] cmp0 hi,
       [7] cmp0 P, [10:8] cmp1 op, [11] cmp1 hi, [12] cmp1 P, [15:13] lo op,
       [16] lo P, [19:17] hi op, [20] hi P, [23:21] output, [27:24]
       ``lo_cond``, [31:28] ``hi_cond``
   * - 0x244 + 0x40 * *s* + 0x10 * *i*
     - ``SALU_CONST0[s][i]``
     - RW
     - [31:0] C0
   * - 0x248 + 0x40 * *s* + 0x10 * *i*
     - ``SALU_CONST1[s][i]``
     - RW
     - [31:0] C1
   * - 0x24C + 0x40 * *s* + 0x10 * *i*
     - ``SALU_OPER[s][i]``
     - RW
     - [7:0] operand container, [15:8] output container
   * - 0x800
     - ``DEPENDENCY``
     - RW
     - [1:0] towards stage *k* - 1: 0 match, 1 action, 2 none, 3 treated as
       match; not banked
   * - 0x804
     - ``STAGE_STATUS``
     - RO
     - [0] active bank
   * - 0x840 + 4 * *n*
     - ``LIVE[n]``
     - RW
     - [31:0] liveness bits 32\ *n* + 31 to 32\ *n*; *n* 0 to 15; not
       banked

Reads of banked registers return the shadow bank. Register fields not listed
read as zero.

Deparser registers: ``EMIT[0..127]`` at 0x000 to 0x1FC, ``[31]`` enable,
``[15:8]`` cond container, ``[7:0]`` container.

Digest registers:

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x040 * *t* + 4 * *i*
     - ``FIELD[t][i]``
     - RW
     - [31] enable, [7:0] container; *t* 0 to 7, *i* 0 to 15
   * - 0x200
     - ``RATE``
     - RW
     - [23:0] units added per clock (65,536 units are one record)
   * - 0x204
     - ``BURST``
     - RW
     - [15:0] bucket cap in records
   * - 0x208
     - ``SENT``
     - RO
     - records accepted into the FIFO
   * - 0x20C
     - ``DROP_TOKEN``
     - RO
     - records dropped for lack of tokens
   * - 0x210
     - ``DROP_FULL``
     - RO
     - records dropped at a full FIFO

The three counters are 32 bits wide and wrap.

Ring timing
-----------

The ring is a loop of registers, one in each unit, in the order control unit,
parser, stages 0 to 11, deparser and digest. It carries one access at a time
and never stalls. An access is sent in the clock in which the ring takes it.
When the ring is free, that is the check clock of a write (the later of its
address and data handshakes) or the clock of a read's address handshake. A
read and a write waiting in the same clock go read first, and an access
waiting behind another is sent 17 clocks after it. A held write (see `Flips`_)
is sent once its hold ends, in the first clock in which
``STATUS.flip_pending`` reads 0, and a read whose address handshake comes in
that clock goes first. The response of every ring access is first valid
(``o_axil_bvalid`` or ``o_axil_rvalid`` high) exactly 17 clocks after its send
clock.

With *r* the first clock of the response, each unit meets the access in the
clock given below. A read returns the register as it is in that clock, and a
written register holds its new value from the next clock.

.. list-table::
   :header-rows: 1

   * - Unit
     - Clock of the access
     - New value from
   * - parser
     - *r* - 16
     - *r* - 15
   * - stage *k*
     - *r* - 15 + *k*
     - *r* - 14 + *k*
   * - deparser
     - *r* - 3
     - *r* - 2
   * - digest
     - *r* - 2
     - *r* - 1

Each packet reads an unbanked register of the parser, deparser or digest in
one clock, so it always sees the whole old or the whole new value. Which one
follows from the clock in which the packet reads the register, so the
boundary is exact and has no window of free order. With *r* again the first
clock of the write's response, *a* the clock that accepts a header, *L* the
latency of the program (see `Latency`_) and *d* = *a* + *L* the clock of the
packet's ``o_tm_valid``:

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Register
     - Read for a packet
     - The packet sees the new value when
   * - ``PARSER_CFG``
     - as the packet enters the parser, in clock *a* + 2
     - *a* >= *r* - 17
   * - ``EMIT[i]``
     - as the packet enters the deparser, in clock *d* - 8
     - *d* >= *r* + 6
   * - ``FIELD[t][i]``
     - as the packet enters the digest unit, in clock *d* - 8
     - *d* >= *r* + 7
   * - ``CTRL.first_table``
     - as the header is accepted, in clock *a*
     - *a* >= *r*

A packet reads ``LIVE`` of stage *k* in one clock, *a* + *P* + 6 + *D*\ :sub:`k`,
where *P* is the parser's latency (18 or 38) and *D*\ :sub:`k` the sum of the
clocks of stages 1 to *k* (9, 3 or 1 each, see `Latency`_; *D*\ :sub:`0` is 0).
It sees the new value of a ``LIVE`` write when *a* + *P* + 6 + *D*\ :sub:`k` >=
*r* - 14 + *k*, and the whole old or the whole new word otherwise.

``CTRL`` is a global register, and its write response comes in the clock after
its check clock, so a header accepted in the check clock still starts at the
old first table. Because *L* is at least 48, every header accepted in or after
clock *r* - 42 sees a new ``EMIT`` entry, and packets in flight when the write
is issued can see it too, while a new ``PARSER_CFG`` reaches only headers
accepted from 17 clocks before the response.

The limiter takes ``RATE`` and ``BURST`` through two registers of its own. The
edges that end clock *r* + 1 and every later clock add the new ``RATE`` and
cap the bucket at the new ``BURST``, and the edge that ends clock *r* still
uses the old values. A bucket above a lowered cap is cut to it at the first of
these edges. At that edge a record is tested against the bucket as held, and
the result is cut to the new cap.

Reset and initialization
========================

Reset clears all control state and sets every register to its reset value:
ingress disabled, all stages disabled in both banks, bank 0 active, parser
entries, stash entries and deparser entries invalid, credits zero. Every
register but ``ID``, ``RATE`` (65,536) and ``BURST`` (16) resets to zero. This
includes ``CTRL``, ``IRQ_EN``, ``CMD``, ``CMD_ADDR``, the staging registers,
``PARSER_CFG``, the parser staging, both banks of every banked stage
register, ``DEPENDENCY`` (match), ``LIVE``, ``EMIT`` and the digest ``FIELD``
registers. While
``i_rst_n`` is low, ``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``,
``o_axil_bvalid``, ``o_axil_rvalid``, ``o_hdr_ready``, ``o_tm_valid``,
``o_axis_tvalid`` and ``o_irq`` are low, and credits are not counted.

In clock *R* the three AXI4-Lite ready signals are high, and a write or read
whose handshake falls in clock *R* is served like any other. A credit pulse in
clock *R* is counted. ``o_hdr_ready``, ``o_tm_valid``, ``o_axis_tvalid``,
``o_axil_bvalid``, ``o_axil_rvalid`` and ``o_irq`` are low in clock *R*.

After reset the block sends one initialization slot per RAM row, 8,192 in all.
Slot *r* writes zero into row *r* of every RAM that has that row: both exact
ways, the action data, row *r* of every instruction chunk, ternary entry *r*
(value, mask, valid bit and action fields), both SALU arrays, the counters and
the meters. After initialization every exact, stash and ternary entry is
therefore invalid with all its fields zero, so the first lookup misses, every
instruction slot is zero (``NOP``), and every action-data row, register cell,
counter pair and meter row is zero. A parser entry not committed since reset is
invalid, and ``PLOAD`` copies zeros from it. Initialization
and flip slots never set the unclaimed status. Slot *r* enters the pipeline in
clock *R* + 1 + *r*, and ``STATUS.init_done`` reads 1 from clock *R* + 8,193.
Register accesses work from clock *R*. With the reset settings (shallow
parse, every stage match-dependent, latency 136) the last initialization slot
is in the pipeline through clock *R* + 8,328, so ``STATUS.idle`` reads 1 from
clock *R* + 8,329 at the earliest. Writes to ``CMD``, ``CMD_ADDR`` and the
staging registers are held until initialization is done (see `Indirect table
access`_), while ``CMD_STATUS.busy`` and ``STATUS[2]`` read 0. Other writes
and every read are answered as usual, except that a ``CTRL`` write that
changes ``deep`` and every ``DEPENDENCY`` write are refused until
``STATUS.idle`` is set, because the pipeline is not idle. The header port
stays not ready until initialization is done.

A reset in mid-traffic discards every slot in flight, including outstanding
reads and flips. The TM's part is described under `Traffic manager port`_.
Every other transfer in progress is dropped without a trace:

* An AXI4-Lite write or read whose address or data handshake came before the
  reset, and whose response had not been taken, is never answered, including
  a ``CMD`` write held behind a busy command and an access on the ring. A
  response valid when the reset came is not offered again.
* A digest record that was partly sent is cut. The sink has seen its first
  beats without ``o_axis_tlast``, and the first beat after the reset starts a
  new record. Records still in the FIFO are lost, and ``SENT``,
  ``DROP_TOKEN`` and ``DROP_FULL`` restart from zero.
* A reset during initialization restarts it at slot 0.

Latency
=======

A packet's latency is counted in clocks from the edge that accepts its header
to the edge at which the TM samples it with ``o_tm_valid`` high. It is identical
for every packet of a program:

.. list-table::
   :header-rows: 1

   * - Part
     - Clocks
   * - ingress
     - 2
   * - parser, shallow and deep mode
     - 18 and 38
   * - stage 0
     - 9
   * - stages 1 to 11, each
     - 9 under match, 3 under action, 1 under none
   * - deparser
     - 8
   * - total, all stages match-dependent, shallow and deep mode
     - 136 and 156
   * - total, stages 1 to 11 none, shallow mode
     - 48

Requests that meet
==================

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - A header and a control slot want the same input clock
     - The control slot goes first, and the header waits (``o_hdr_ready``
       low) for that one clock. Behind a read-and-clear it also waits for the
       idle clock that follows.
   * - A parser re-entry and a control slot or header want the same clock
     - The re-entry goes first.
   * - A parser re-entry claims the idle clock behind a read-and-clear
     - The re-entry takes the clock, and the idle clock follows in the first
       clock that no re-entry claims. Headers and control slots wait through
       both.
   * - A table write and packets on the same entry
     - Stream order: packets ahead see the old entry, packets behind the new.
   * - A bucket row write and packets hitting that row, at any distance
     - Stream order, the whole row: packets ahead see all eight old primaries
       or backups, packets behind all eight new ones. A packet reads its
       way-0 and way-1 rows in one clock, so it can see a new way-0 row with
       an old way-1 row only between two row writes.
   * - A ``LIVE`` write under traffic
     - Each packet sees the whole old or the whole new word, decided by the
       clock in which it reads ``LIVE`` (see `Ring timing`_). Row writes
       posted before the ``LIVE`` write can land after it; software fences
       them (see `Selector procedures`_).
   * - A read and a write to the same entry
     - Stream order of their slots.
   * - Two lookups and a cuckoo move
     - The key is found throughout (copy first, then overwrite).
   * - A parser entry commit under traffic
     - Each transition uses the whole old or the whole new entry; which one a
       packet in flight meets is free.
   * - A write under traffic to ``PARSER_CFG``, ``EMIT``, a digest
       register or ``CTRL.first_table``
     - Each packet sees the whole old or the whole new value, decided by the
       clock in which it reads the register (see `Ring timing`_).
   * - A read and a write of one global register with their handshakes in
       the same clock
     - The read returns the old value.
   * - A ring read and a ring write of one register
     - The read returns the old value when its AR handshake comes in the
       clock of the write's later handshake or earlier, or while a flip holds
       the write, and the new value otherwise.
   * - A ring read of a banked register or ``STAGE_STATUS`` during a flip of
       that stage
     - The old or the new shadow bank; which one is free. ``clipped`` comes
       from the same bank as the ``first`` and ``count`` returned with it.
   * - A ring read of ``TERN_RANGE`` and a ring write of ``TERN_KEY`` of the
       same stage
     - ``clipped`` is computed from the new key length when the read's AR
       handshake comes in a later clock than the write's later handshake,
       and from the old one when it comes in that clock or earlier, or while
       a flip holds the write.
   * - A ring write to a banked register under traffic
     - It reaches the shadow bank and is seen only after a flip.
   * - A ring write to a banked register during a flip of that stage
     - Held until the flip completes.
   * - A command while another is busy, or before init is done
     - Held until busy clears.
   * - A change of parse depth or dependency with slots in flight
     - Refused (SLVERR, error bit, counter).
   * - A header offered while an accepted change of parse depth or
       dependency takes effect
     - The header waits (``o_hdr_ready`` low) from the write's check clock
       through the first clock of its write response.
   * - A credit returned in the clock a header is accepted
     - Both counted, and the credit count does not change. This holds at
       4,095 credits too, where the credit is not dropped and no error is
       raised.
   * - A digest record and a full FIFO or an empty bucket
     - The record is dropped whole and counted; the packet is not delayed.
   * - A write to ``ERR_STATUS`` in the clock an error is raised
     - The new error stays set.
   * - A control write, read or read-and-clear and packet updates of the same
       register cell, counter pair or meter row, at any distance
     - Stream order: the control slot sees every update ahead of it, and the
       packets behind it see its write or clear.
   * - Packets updating the same register cell, counter or meter, at any
       distance including every clock
     - Stream order, never stalled.
   * - A ternary entry write and lookups of that entry
     - Stream order, the whole entry: packets ahead see the old entry, packets
       behind it the new one, both halves of a chained entry alike, whether
       or not the entry is inside the active region.
   * - A flip and lookups of a ternary table
     - Packets ahead of the marker search the old region with the old key
       and chaining, packets behind it the new ones. An entry inside both
       banks' regions can hit on either side of the marker.
   * - A VLIW slot, a SALU output and a meter color to one container
     - The meter color is kept over a SALU 1 output, a SALU 1 output over
       a SALU 0 output, and a SALU 0 output over the VLIW slot.
   * - Stage *k* and stage *k* - 1 write one container
     - The write of stage *k* stays, under every dependency setting.

Egress pipeline
===============

The egress block, ``pzl_egress_top``, is the pipeline that follows the TM.
It contains the same parser, stages, deparser, digest unit and control unit
as the ingress block and runs on the same clock with its own synchronous
reset, AXI4-Lite slave, digest stream and interrupt. It takes one packet per
clock from the TM's dequeue side and hands the edited header and a metadata
word to the transmit side. Everything that this document says of the ingress
block holds for the egress block, with the port names, the admission and
the ``ID`` value below. This covers the header port rules and
``o_hdr_ready``, credits, bad headers, the meter time, control slots, flips,
initialization, errors, resets, the registers and their offsets, the
latency formula and the requests that meet. ``CTRL.enable`` enables the
egress header port.

Egress ports
------------

The clock, reset, control, digest and interrupt ports are those of the
ingress block. The others are:

.. list-table::
   :header-rows: 1
   :widths: 25 8 10 57

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_hdr_valid``, ``o_hdr_ready``
     - 
     - 1
     - header handshake from the TM, with the rules of `Header input`_
   * - ``i_hdr_data``
     - in
     - 2048
     - first 256 bytes of the packet as queued, byte *i* in bits
       ``[8*i+7:8*i]``
   * - ``i_hdr_byte_count``
     - in
     - 9
     - valid bytes of the slice, 1 to 256
   * - ``i_hdr_pkt_len``
     - in
     - 14
     - length of the packet as queued, in bytes
   * - ``i_hdr_port``
     - in
     - 9
     - egress port of this copy
   * - ``i_hdr_timestamp``
     - in
     - 48
     - dequeue time
   * - ``i_hdr_meta``
     - in
     - 512
     - the ingress metadata word (``tm_meta_t``) that the TM stored with the
       packet
   * - ``i_hdr_queue``
     - in
     - 8
     - queue of the copy
   * - ``i_hdr_copy``
     - in
     - 2
     - kind of copy (``copy_kind_e``): 0 original, 1 multicast copy, 2
       ingress mirror copy; 3 is not sent by the TM and is carried as
       received
   * - ``i_hdr_rid``
     - in
     - 16
     - replication id of a multicast copy, 0 for other copies
   * - ``i_hdr_enq_depth``
     - in
     - 16
     - depth of the queue when the packet was enqueued, in the TM's unit
   * - ``i_hdr_deq_depth``
     - in
     - 16
     - depth of the queue when the packet was dequeued, in the TM's unit
   * - ``i_hdr_enq_timestamp``
     - in
     - 48
     - enqueue time
   * - ``o_tx_valid``
     - out
     - 1
     - one packet to the transmit side, with the rules of ``o_tm_valid``
   * - ``o_tx_hdr``
     - out
     - 2048
     - edited header, as ``o_tm_hdr``
   * - ``o_tx_hdr_len``
     - out
     - 9
     - edited header length, as ``o_tm_hdr_len``
   * - ``o_tx_meta``
     - out
     - 512
     - metadata word (``tm_meta_t``), built as ``o_tm_meta``
   * - ``i_tx_credit``
     - in
     - 1
     - one credit returned by the transmit side, with the rules of
       ``i_tm_credit``

Every TM field is sampled with the header, in the clock of its handshake.

A packet as queued is the ingress's edited header (``emitted_len`` bytes of
``o_tm_hdr``) followed by the original packet from byte ``payload_off`` of
the ingress word, or by nothing where ``payload_off`` is at or past its end.
The TM counts the original packet's bytes as it holds them, not from the
word's ``pkt_len``, which a program can change. The TM never queues a packet
whose queued length is above 16,383 bytes. It drops such a packet at
enqueue, with all its copies, so ``i_hdr_pkt_len`` never wraps. The
transmit side sends ``o_tx_hdr_len`` bytes of ``o_tx_hdr`` followed by the
packet as queued from byte ``payload_off`` of ``o_tx_meta``, and frees the
packet without sending it when ``drop`` is set. The length sent is not
bounded by 16,383 bytes, because the egress header may be longer than the
bytes it replaces (at most 256 + 16,383 bytes). ``pkt_len`` of
``o_tx_meta`` is the queued length, ``i_hdr_pkt_len``, unless a program
changes it.

When the egress block alone is reset, the headers accepted from the TM and
not yet handed to the transmit side are lost. The transmit side pairs
headers with queued packets by order, so the TM and the transmit side must
then discard every packet dequeued and not yet transmitted, and the transmit
side grants credits again only for places that are free, as the TM does
after an ingress reset.

Egress admission
----------------

Accepting a header writes the containers below and sets their valid bits.
Every other container starts at zero with its valid bit clear, as in the
ingress.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Container
     - Content
   * - W63, H95
     - dequeue time (``i_hdr_timestamp``) bits 31:0 and 47:32
   * - W62, H94
     - meter time bits 31:0 and 47:32, the running maximum of the accepted
       dequeue times under the ingress rule
   * - H93
     - ``in_port`` of the ingress word
   * - H92
     - ``i_hdr_pkt_len``
   * - H91
     - ``i_hdr_byte_count``
   * - H88
     - ``i_hdr_port``
   * - H87, H86
     - ``mirror`` and ``mcast`` of the ingress word
   * - B63
     - ``i_hdr_queue``
   * - B62, B60
     - zero (no drop, no digest)
   * - B61
     - ``color`` of the ingress word
   * - W48 to W55
     - ``user`` of the ingress word, W48 from bits 287:256
   * - W61, H85
     - ingress arrival time, ``timestamp`` of the ingress word, bits 31:0
       and 47:32
   * - W60, H84
     - enqueue time (``i_hdr_enq_timestamp``) bits 31:0 and 47:32
   * - H83
     - ``i_hdr_enq_depth``
   * - H82
     - ``i_hdr_deq_depth``
   * - H81
     - ``i_hdr_rid``
   * - B59
     - ``i_hdr_copy`` in bits 1:0, bits 7:2 zero
   * - B58
     - ``parse_err`` of the ingress word

Fields narrower than their container are zero-extended. The parser then
writes its error code into H90 and the payload offset into H89, both about
the packet as queued. A program can overwrite every one of these
containers. Only the admitted containers above and the parser containers are
valid on a header that breaks the interface rules, which is not parsed,
exactly as on the ingress.

Containers W60, W61, H81 to H85, B58 and B59 have no fixed meaning on the
ingress, where programs may use them freely. The package
``pzl_phv_pkg`` names the egress ones.

Egress identity
---------------

``ID`` reads ``0x505A4C02`` on the egress block and ``0x505A4C01`` on the
ingress block.
