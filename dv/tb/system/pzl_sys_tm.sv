module pzl_sys_tm
  import pzl_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
  import pzl_sys_pkg::*;
(
    input logic   i_clk,
    input logic   i_rst_n,
    input longint i_cycle,

    // ingress side
    output logic o_tm_credit,

    // dequeue side, the egress header port
    output logic                 o_hdr_valid,
    input  logic                 i_hdr_ready,
    output logic [ HDR_BITS-1:0] o_hdr_data,
    output logic [HDR_LEN_W-1:0] o_hdr_byte_count,
    output logic [   PORT_W-1:0] o_hdr_port,
    output logic [PKT_LEN_W-1:0] o_hdr_pkt_len,
    output logic [     TS_W-1:0] o_hdr_timestamp,
    output logic [META_BITS-1:0] o_hdr_meta,
    output logic [  QUEUE_W-1:0] o_hdr_queue,
    output logic [          1:0] o_hdr_copy,
    output logic [    RID_W-1:0] o_hdr_rid,
    output logic [ QDEPTH_W-1:0] o_hdr_enq_depth,
    output logic [ QDEPTH_W-1:0] o_hdr_deq_depth,
    output logic [     TS_W-1:0] o_hdr_enq_timestamp,

    // transmit side credits of the egress
    output logic o_tx_credit
);

  // time stamps of the MAC and the TM, in units of one clock from a base
  bit           [TS_W-1:0] time_base = '0;

  // header places, each worth one ingress credit
  int unsigned             places = 256;
  int unsigned             free_places = 0;
  int unsigned             credit_pct = 100;
  longint                  release_due           [       $];
  longint                  granted = 0;
  longint                  received = 0;
  longint                  over_credit = 0;

  // transmit places, each worth one egress credit
  int unsigned             tx_places = 64;
  int unsigned             tx_free = 0;
  int unsigned             tx_credit_pct = 100;
  int unsigned             tx_hold_max = 20;
  longint                  tx_release_due        [       $];
  longint                  tx_granted = 0;
  longint                  tx_received = 0;
  longint                  tx_over_credit = 0;

  // percentage of clocks in which the dequeue side offers nothing
  int unsigned             deq_gap_pct = 0;

  // original packets from the MAC in arrival order, paired with headers by order
  byte unsigned            orig_q                [       $]                 [        $];

  // groups and sessions of the test
  tm_target_t              groups                [int unsigned]             [        $];
  tm_target_t              sessions              [int unsigned];

  tm_packet_t              store                 [int unsigned];
  tm_copy_t                queues                [TM_PORTS]                 [TM_QUEUES] [$];
  int unsigned             queue_cells           [TM_PORTS]                 [TM_QUEUES];
  tm_copy_t                in_flight             [       $];
  hdr_in_t                 offered;
  bit                      offer_valid = 1'b0;
  int unsigned             offer_port;
  int unsigned             offer_queue;

  // results
  longint                  enqueued = 0;
  longint                  ingress_drops = 0;
  longint                  oversize_drops = 0;
  longint                  copies                [       4] = '{default: 0};
  longint                  dequeued = 0;
  longint                  transmitted = 0;
  longint                  egress_drops = 0;
  longint                  wire_bytes = 0;
  longint                  wire_mismatches = 0;
  longint                  tm_errors = 0;
  int unsigned             max_cells = 0;
  int unsigned             same_port_mirrors = 0;
  int unsigned             longest_queued = 0;

  // a corrupted expectation, to show that a wrong byte on the wire fails the test
  bit                      selftest = 1'b0;
  initial selftest = $test$plusargs("sys_selftest");

  initial begin
    o_tm_credit = 1'b0;
    o_tx_credit = 1'b0;
    o_hdr_valid = 1'b0;
    o_hdr_data = '0;
    o_hdr_byte_count = '0;
    o_hdr_port = '0;
    o_hdr_pkt_len = '0;
    o_hdr_timestamp = '0;
    o_hdr_meta = '0;
    o_hdr_queue = '0;
    o_hdr_copy = '0;
    o_hdr_rid = '0;
    o_hdr_enq_depth = '0;
    o_hdr_deq_depth = '0;
    o_hdr_enq_timestamp = '0;
  end

  function automatic bit [TS_W-1:0] now(longint cycle);
    return time_base + TS_W'(cycle);
  endfunction

  function automatic void fail(string msg);
    tm_errors++;
    if (tm_errors <= 20) $error("tm: %s", msg);
  endfunction

  function automatic int unsigned cells_of(int unsigned bytes);
    return (bytes + TM_CELL_BYTES - 1) / TM_CELL_BYTES;
  endfunction

  function automatic bit [QDEPTH_W-1:0] depth_field(int unsigned cells);
    return (cells > 65535) ? 16'hFFFF : QDEPTH_W'(cells);
  endfunction

  function automatic int unsigned held_packets();
    return store.num();
  endfunction

  function automatic int unsigned queued_copies();
    int unsigned total = 0;
    foreach (queues[p, q]) total += queues[p][q].size();
    return total;
  endfunction

  function automatic void release_place();
    release_due.push_back(i_cycle + longint'($urandom_range(6, 0)));
  endfunction

  // a packet from the ingress: joined with its payload, dropped, or queued as its copies
  function automatic void enqueue(block_out_t o);
    tm_meta_t           word;
    byte unsigned       original   [$];
    tm_packet_t         p;
    tm_target_t         targets    [$];
    bit           [1:0] kinds      [$];
    int unsigned        queued_len;

    received++;
    if (received > granted) begin
      over_credit++;
      fail($sformatf("packet %0d received with %0d credits granted", received, granted));
    end
    if (orig_q.size() == 0) begin
      fail($sformatf("packet %0d from the ingress has no payload", o.seq));
      return;
    end
    original = orig_q.pop_front();
    word = tm_meta_t'(o.seen.meta);
    tb.u_test.check_ingress(o, original);

    if (word.drop) begin
      ingress_drops++;
      release_place();
      return;
    end

    // the queued packet: the edited header, then the original from payload_off
    queued_len = int'(word.emitted_len) + original.size() - int'(word.payload_off);
    if (queued_len > MAX_QUEUED_LEN) begin
      oversize_drops++;
      release_place();
      return;
    end
    for (int i = 0; i < int'(word.emitted_len); i++) p.bytes.push_back(o.seen.hdr[8*i+:8]);
    for (int i = int'(word.payload_off); i < original.size(); i++) p.bytes.push_back(original[i]);
    if (queued_len > longest_queued) longest_queued = queued_len;

    if (word.mcast != 0 && groups.exists(int'(word.mcast))) begin
      tm_target_t members[$];
      members = groups[int'(word.mcast)];
      foreach (members[m]) begin
        targets.push_back(members[m]);
        kinds.push_back(COPY_MCAST);
      end
    end else begin
      tm_target_t t;
      t.port  = word.egress_port;
      t.queue = word.egress_queue;
      t.rid   = '0;
      targets.push_back(t);
      kinds.push_back(COPY_ORIGINAL);
    end
    if (word.mirror != 0 && sessions.exists(int'(word.mirror))) begin
      tm_target_t t;
      t = sessions[int'(word.mirror)];
      t.rid = '0;
      if (word.mcast == 0 && t.port == word.egress_port) same_port_mirrors++;
      targets.push_back(t);
      kinds.push_back(COPY_MIRROR);
    end

    p.meta = o.seen.meta;
    p.seq = o.seq;
    p.copies_left = targets.size();
    store[o.seq] = p;
    enqueued++;
    foreach (targets[i]) begin
      tm_copy_t    c;
      int unsigned port;
      int unsigned queue;
      port = int'(targets[i].port) % TM_PORTS;
      queue = int'(targets[i].queue) % TM_QUEUES;
      c.packet = o.seq;
      c.port = PORT_W'(port);
      c.queue = QUEUE_W'(queue);
      c.copy = kinds[i];
      c.rid = targets[i].rid;
      c.cells = cells_of(queued_len);
      queue_cells[port][queue] += c.cells;
      if (queue_cells[port][queue] > max_cells) max_cells = queue_cells[port][queue];
      c.enq_depth = depth_field(queue_cells[port][queue]);
      c.enq_timestamp = now(i_cycle);
      queues[port][queue].push_back(c);
      copies[kinds[i]]++;
    end
  endfunction

  // a copy done with, sent or dropped by the egress
  function automatic void copy_done(tm_copy_t c);
    if (!store.exists(c.packet)) begin
      fail($sformatf("copy of packet %0d that the TM no longer holds", c.packet));
      return;
    end
    store[c.packet].copies_left--;
    if (store[c.packet].copies_left == 0) begin
      store.delete(c.packet);
      release_place();
    end
  endfunction

  // a packet from the egress against the queued packet: the whole packet on the wire
  function automatic void transmit(block_out_t o);
    tm_copy_t     c;
    tm_meta_t     seen_word;
    tm_meta_t     exp_word;
    byte unsigned seen_wire [$];
    byte unsigned exp_wire  [$];

    tx_received++;
    if (tx_received > tx_granted) begin
      tx_over_credit++;
      fail($sformatf("egress packet %0d sent with %0d credits granted", tx_received, tx_granted));
    end
    tx_release_due.push_back(i_cycle + longint'($urandom_range(tx_hold_max, 0)));
    if (in_flight.size() == 0) begin
      fail($sformatf("egress packet %0d with no copy dequeued", o.seq));
      return;
    end
    c = in_flight.pop_front();
    if (!store.exists(c.packet)) begin
      fail($sformatf("egress packet %0d: packet %0d not held", o.seq, c.packet));
      return;
    end
    seen_word = tm_meta_t'(o.seen.meta);
    exp_word  = tm_meta_t'(o.expected.meta);
    tb.u_test.check_egress(o, c, store[c.packet]);

    if (seen_word.drop || exp_word.drop) begin
      if (seen_word.drop != exp_word.drop) wire_mismatches++;
      egress_drops++;
    end else begin
      for (int i = 0; i < int'(o.seen.hdr_len); i++) seen_wire.push_back(o.seen.hdr[8*i+:8]);
      for (int i = int'(seen_word.payload_off); i < store[c.packet].bytes.size(); i++)
      seen_wire.push_back(store[c.packet].bytes[i]);
      for (int i = 0; i < int'(o.expected.hdr_len); i++) exp_wire.push_back(o.expected.hdr[8*i+:8]);
      for (int i = int'(exp_word.payload_off); i < store[c.packet].bytes.size(); i++)
      exp_wire.push_back(store[c.packet].bytes[i]);
      if (selftest && transmitted == 5) exp_wire[exp_wire.size()-1] ^= 8'h01;
      if (seen_wire != exp_wire) begin
        int unsigned first;
        first = 0;
        while (first < seen_wire.size() && first < exp_wire.size() &&
               seen_wire[first] == exp_wire[first])
        first++;
        wire_mismatches++;
        fail($sformatf(
             "egress packet %0d (copy %0d of packet %0d): %0d bytes on the wire, %0d expected, first difference at byte %0d",
             o.seq,
             c.copy,
             c.packet,
             seen_wire.size(),
             exp_wire.size(),
             first
             ));
      end
      transmitted++;
      wire_bytes += seen_wire.size();
    end
    copy_done(c);
  endfunction

  // the copy that the dequeue side offers in the next clock
  function automatic void choose_offer();
    int unsigned candidates[$];
    offer_valid = 1'b0;
    if ($urandom_range(99, 0) < deq_gap_pct) return;
    for (int p = 0; p < TM_PORTS; p++) begin
      for (int q = 0; q < TM_QUEUES; q++) begin
        if (queues[p][q].size() != 0) candidates.push_back(p * TM_QUEUES + q);
      end
    end
    if (candidates.size() == 0) return;
    begin
      int unsigned pick;
      tm_copy_t    c;
      pick = candidates[$urandom_range(candidates.size()-1, 0)];
      offer_port = pick / TM_QUEUES;
      offer_queue = pick % TM_QUEUES;
      c = queues[offer_port][offer_queue][0];
      offered = '{default: '0};
      for (int i = 0; i < HDR_BYTES && i < store[c.packet].bytes.size(); i++)
      offered.data[8*i+:8] = store[c.packet].bytes[i];
      offered.byte_count = HDR_LEN_W'((store[c.packet].bytes.size() > HDR_BYTES) ?
                                      HDR_BYTES : store[c.packet].bytes.size());
      offered.pkt_len = PKT_LEN_W'(store[c.packet].bytes.size());
      offered.port = c.port;
      offered.timestamp = now(i_cycle + 1);
      offered.meta = store[c.packet].meta;
      offered.queue = c.queue;
      offered.copy = c.copy;
      offered.rid = c.rid;
      offered.enq_depth = c.enq_depth;
      offered.deq_depth = depth_field(queue_cells[offer_port][offer_queue]);
      offered.enq_timestamp = c.enq_timestamp;
      offer_valid = 1'b1;
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_places = places - release_due.size();
      tx_free = tx_places - tx_release_due.size();
      granted = 0;
      received = 0;
      tx_granted = 0;
      tx_received = 0;
      o_tm_credit <= 1'b0;
      o_tx_credit <= 1'b0;
      o_hdr_valid <= 1'b0;
      offer_valid = 1'b0;
    end else begin
      // packets from both blocks, compared by their scoreboards at this edge already
      while (tb.u_sb_ingress.out_q.size() != 0) enqueue(tb.u_sb_ingress.out_q.pop_front());
      while (tb.u_sb_egress.out_q.size() != 0) transmit(tb.u_sb_egress.out_q.pop_front());

      // dequeue handshake
      if (o_hdr_valid && i_hdr_ready) begin
        tm_copy_t c;
        c = queues[offer_port][offer_queue].pop_front();
        queue_cells[offer_port][offer_queue] -= c.cells;
        c.deq_depth = o_hdr_deq_depth;
        c.deq_timestamp = o_hdr_timestamp;
        in_flight.push_back(c);
        dequeued++;
      end

      // places freed
      while (release_due.size() != 0 && release_due[0] <= i_cycle) begin
        void'(release_due.pop_front());
        free_places++;
      end
      while (tx_release_due.size() != 0 && tx_release_due[0] <= i_cycle) begin
        void'(tx_release_due.pop_front());
        tx_free++;
      end

      // one credit per clock on each side
      if (free_places != 0 && $urandom_range(99, 0) < credit_pct) begin
        o_tm_credit <= 1'b1;
        free_places--;
        granted++;
      end else begin
        o_tm_credit <= 1'b0;
      end
      if (tx_free != 0 && $urandom_range(99, 0) < tx_credit_pct) begin
        o_tx_credit <= 1'b1;
        tx_free--;
        tx_granted++;
      end else begin
        o_tx_credit <= 1'b0;
      end

      choose_offer();
      o_hdr_valid <= offer_valid;
      if (offer_valid) begin
        o_hdr_data <= offered.data;
        o_hdr_byte_count <= offered.byte_count;
        o_hdr_port <= offered.port;
        o_hdr_pkt_len <= offered.pkt_len;
        o_hdr_timestamp <= offered.timestamp;
        o_hdr_meta <= offered.meta;
        o_hdr_queue <= offered.queue;
        o_hdr_copy <= offered.copy;
        o_hdr_rid <= offered.rid;
        o_hdr_enq_depth <= offered.enq_depth;
        o_hdr_deq_depth <= offered.deq_depth;
        o_hdr_enq_timestamp <= offered.enq_timestamp;
      end
    end
  end

endmodule
