module pzl_tb_sb
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input longint     i_cycle,
    input parser_in_t i_parser_in
);

  pzl_model    model;

  expected_t   exp_q              [$];
  digest_rec_t exp_dig_q          [$];
  read_ret_t   read_q             [$];

  // stream counts since the last reset
  longint      pkts_in = 0;
  longint      ctrl_slots = 0;
  longint      init_slots = 0;
  longint      flips = 0;
  longint      dig_expected = 0;

  // comparison results
  longint      compared = 0;
  longint      mismatches = 0;
  longint      unexpected = 0;
  longint      dig_seen = 0;
  longint      dig_skipped = 0;
  longint      dig_mismatches = 0;
  // matched records whose head has bits 15:9 of h93 set
  longint      dig_head_high = 0;
  int unsigned resets = 0;

  // latency per program
  int          lat_spec = -1;
  int          lat_ref = -1;
  int          lat_min = 1 << 30;
  int          lat_max = -1;
  longint      lat_checked = 0;
  longint      lat_bad = 0;
  localparam int unsigned LatencyLimit = 160;

  bit          in_reset = 1'b0;
  int unsigned report_limit = 20;

  // packets that the test compares itself, still checked here for order and latency
  bit          hand_off = 1'b0;
  bit          handed_q          [$];
  accepted_t   hand_in_q         [$];
  tm_rx_t      hand_rx_q         [$];

  // a corrupted expectation, to show that a mismatch fails the test
  bit          selftest = 1'b0;

  initial begin
    model = new(DIRECTION);
    selftest = $test$plusargs("sb_selftest");
  end

  function automatic void new_program(int spec_latency);
    lat_spec = spec_latency;
    lat_ref  = -1;
  endfunction

  function automatic void report(string msg);
    if (mismatches + unexpected + dig_mismatches + lat_bad <= report_limit) $error("%s", msg);
    else if (mismatches + unexpected + dig_mismatches + lat_bad == report_limit + 1)
      $error("sb: further mismatches not printed");
  endfunction

  // stream order at the parser input
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        resets++;
        model.reset();
        pkts_in = 0;
        ctrl_slots = 0;
        init_slots = 0;
        flips = 0;
        dig_expected = 0;
        dig_seen = 0;
        dig_skipped = 0;
        dig_head_high = 0;
      end
      exp_q.delete();
      exp_dig_q.delete();
      read_q.delete();
      handed_q.delete();
      hand_in_q.delete();
      hand_rx_q.delete();
      tb.u_src.accepted_q.delete();
    end else begin
      in_reset = 1'b0;
      case (i_parser_in.slot.kind)
        SLOT_PKT: begin
          if (tb.u_src.accepted_q.size() == 0) begin
            unexpected++;
            report(
                $sformatf(
                "sb: packet slot at the parser input with no accepted header (cycle %0d)", i_cycle
                ));
          end else begin
            accepted_t   a;
            expected_t   e;
            digest_rec_t d;
            a = tb.u_src.accepted_q.pop_front();
            d.valid = 1'b0;
            e.exp = '{default: '0};
            if (hand_off) hand_in_q.push_back(a);
            else model.packet(a.hdr, e.exp, d);
            e.accept_cycle = a.cycle;
            e.seq = a.seq;
            exp_q.push_back(e);
            handed_q.push_back(hand_off);
            pkts_in++;
            if (d.valid) begin
              exp_dig_q.push_back(d);
              dig_expected++;
            end
          end
        end
        SLOT_CTRL: begin
          read_ret_t r;
          logic [CTRL_DATA_BITS-1:0] rdata;
          logic claimed;
          model.ctrl_slot(i_parser_in.slot.ctrl, i_parser_in.slot.phv.data[CTRL_DATA_BITS-1:0],
                          rdata, claimed);
          if (i_parser_in.slot.ctrl.op == OP_INIT) init_slots++;
          else if (i_parser_in.slot.ctrl.op == OP_FLIP) flips++;
          else ctrl_slots++;
          if (i_parser_in.slot.ctrl.op == OP_READ || i_parser_in.slot.ctrl.op == OP_READ_CLEAR)
          begin
            r.data = rdata;
            r.claimed = claimed;
            read_q.push_back(r);
          end
        end
        SLOT_FLIP: begin
          model.flip(i_parser_in.slot.ctrl.flip_mask);
          flips++;
        end
        default: ;
      endcase
    end
  end

  // compare between edges
  always @(negedge i_clk) begin
    while (tb.u_tm.rx_q.size() != 0) begin
      tm_rx_t r;
      r = tb.u_tm.rx_q.pop_front();
      if (exp_q.size() == 0) begin
        unexpected++;
        report($sformatf("sb: TM output with no packet expected (cycle %0d)", r.cycle));
      end else begin
        expected_t e;
        int        latency;
        string     msg;
        e = exp_q.pop_front();
        if (selftest && compared == 10) e.exp.meta[0] = !e.exp.meta[0];
        compared++;
        msg = "";
        if (handed_q.pop_front()) begin
          hand_rx_q.push_back(r);
          e.exp.hdr = r.hdr;
          e.exp.hdr_len = r.hdr_len;
          e.exp.meta = r.meta;
        end
        if (r.hdr_len != e.exp.hdr_len)
          msg = {msg, $sformatf(" hdr_len %0d/%0d", r.hdr_len, e.exp.hdr_len)};
        if (r.hdr != e.exp.hdr) begin
          for (int i = 0; i < HDR_BYTES; i++) begin
            if (r.hdr[8*i+:8] != e.exp.hdr[8*i+:8]) begin
              msg = {
                msg, $sformatf(" hdr byte %0d %02h/%02h", i, r.hdr[8*i+:8], e.exp.hdr[8*i+:8])
              };
              break;
            end
          end
        end
        if (r.meta != e.exp.meta) msg = {msg, meta_diff(r.meta, e.exp.meta)};
        if (msg != "") begin
          mismatches++;
          report($sformatf("sb: packet %0d (seen/expected):%s", e.seq, msg));
        end

        // edges from the accepting edge to the edge at which the TM samples the packet
        latency = int'(r.cycle - e.accept_cycle);
        lat_checked++;
        if (latency < lat_min) lat_min = latency;
        if (latency > lat_max) lat_max = latency;
        if (lat_ref < 0) lat_ref = latency;
        if (latency != lat_ref || latency > LatencyLimit || (lat_spec >= 0 && latency != lat_spec))
        begin
          lat_bad++;
          report($sformatf(
                 "sb: packet %0d latency %0d, first of program %0d, specified %0d",
                 e.seq,
                 latency,
                 lat_ref,
                 lat_spec
                 ));
        end
      end
    end

    // digest records are an in-order subsequence of the expected ones
    while (tb.u_sink.rec_q.size() != 0) begin
      digest_rec_t seen;
      bit          found;
      seen  = tb.u_sink.rec_q.pop_front();
      found = 1'b0;
      dig_seen++;
      while (exp_dig_q.size() != 0 && !found) begin
        digest_rec_t e;
        e = exp_dig_q.pop_front();
        if (e.bytes == seen.bytes) found = 1'b1;
        else dig_skipped++;
      end
      if (found && seen.bytes.size() > 2 && seen.bytes[2][7:1] != 0) dig_head_high++;
      if (!found) begin
        dig_mismatches++;
        report($sformatf(
               "sb: digest record %0d of %0d bytes matches no expected record",
               dig_seen,
               seen.bytes.size()
               ));
      end
    end
  end

  function automatic longint errors();
    return mismatches + unexpected + dig_mismatches + lat_bad;
  endfunction

endmodule
