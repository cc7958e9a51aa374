module pzl_tb_sb
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input longint                       i_cycle,
    input parser_in_t                   i_parser_in,
    input logic       [AXIL_ADDR_W-1:0] i_awaddr,
    input logic                         i_awvalid,
    input logic                         i_awready,
    input logic       [AXIL_DATA_W-1:0] i_wdata,
    input logic                         i_wvalid,
    input logic                         i_wready,
    input logic       [            1:0] i_bresp,
    input logic                         i_bvalid,
    input logic                         i_bready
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
  // slots and headers out of the order that the control port gave them
  longint      order_errors = 0;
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
  localparam int unsigned LATENCY_LIMIT = 160;

  bit          in_reset = 1'b0;
  int unsigned report_limit = 20;

  // packets that the test compares itself, still checked here for order and latency
  bit          hand_off = 1'b0;
  bit          handed_q          [$];
  accepted_t   hand_in_q         [$];
  tm_rx_t      hand_rx_q         [$];

  // Flips as the control port issued them. A flip goes into the model between the headers
  // accepted up to clock B, the first clock of its CMD write response, and those accepted
  // later, because its slot enters in B + 1 or in the first later clock that no re-entry
  // claims, and no header is accepted in between.
  typedef struct {
    longint                resp_cycle;
    longint                command;
    logic [NUM_STAGES-1:0] mask;
  } port_flip_t;

  port_flip_t                   port_flip_q          [$];
  logic       [AXIL_ADDR_W-1:0] write_addr_q         [$];
  logic       [AXIL_DATA_W-1:0] write_data_q         [$];
  logic       [           15:0] cmd_addr = '0;
  bit                           resp_seen = 1'b0;
  longint                       commands = 0;
  longint                       command_slots = 0;
  longint                       port_flips = 0;
  longint                       flip_resp_cycle = -1;
  // flips with a header offered in the clock after their response
  longint                       flip_offers = 0;
  bit                           flip_command         [longint];

  // a corrupted expectation, to show that a mismatch fails the test
  bit                           selftest = 1'b0;

  // Slots at the parser input reach the model in stream order, but while hold is set they
  // wait, so that a LIVE write is known before the packets that read its stage after the
  // write lands. A test sets hold at least a latency ahead of the write's response.
  typedef enum {
    EV_PACKET,
    EV_CTRL,
    EV_FLIP
  } model_event_e;

  typedef struct {
    model_event_e              kind;
    accepted_t                 accepted;
    bit                        handed;
    ctrl_t                     ctrl;
    logic [CTRL_DATA_BITS-1:0] data;
    logic [NUM_STAGES-1:0]     mask;
  } model_event_t;

  bit           hold = 1'b0;
  model_event_t held_q              [$];
  longint       held_max = 0;
  // LIVE writes that landed before selector lookups already modelled read them, and the
  // response clock of the last LIVE write
  longint       live_late = 0;
  longint       live_resp = -1;

  // the model's match results of each packet, kept while keep_results is set
  bit           keep_results = 1'b0;
  pkt_result_t  result_q            [$];

  // With defer set, every slot waits as under hold, and each packet reaches the model once
  // every LIVE write that it can read has answered, a fixed number of clocks after its
  // acceptance, so that LIVE writes can go at any time under traffic. Flips are not
  // expected meanwhile.
  bit           defer = 1'b0;
  longint       live_writes = 0;

  // packets by the buckets that two selector stages chose, for those accepted in a window;
  // the key is {hit, action-data address} of the first stage, then of the second
  int unsigned  pick_stage           [2] = '{0, 0};
  longint       pick_from = -1;
  longint       pick_to = -1;
  longint       pick_count           [bit [31:0]];

  initial begin
    model = new(DIRECTION);
    selftest = $test$plusargs("sb_selftest");
  end

  function automatic void new_program(int spec_latency);
    lat_spec = spec_latency;
    lat_ref  = -1;
  endfunction

  // lowest and highest latency from here on
  function automatic void clear_latency();
    lat_min = 1 << 30;
    lat_max = -1;
  endfunction

  function automatic void report(string msg);
    if (errors() <= report_limit) $error("%s", msg);
    else if (errors() == report_limit + 1) $error("sb: further mismatches not printed");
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
        port_flips = 0;
        flip_offers = 0;
        commands = 0;
        command_slots = 0;
        cmd_addr = '0;
        flip_resp_cycle = -1;
        dig_expected = 0;
        dig_seen = 0;
        dig_skipped = 0;
        dig_head_high = 0;
      end
      exp_q.delete();
      exp_dig_q.delete();
      read_q.delete();
      held_q.delete();
      hold = 1'b0;
      result_q.delete();
      handed_q.delete();
      hand_in_q.delete();
      hand_rx_q.delete();
      tb.u_src.accepted_q.delete();
      port_flip_q.delete();
      flip_command.delete();
      write_addr_q.delete();
      write_data_q.delete();
      resp_seen = 1'b0;
    end else begin
      in_reset = 1'b0;
      if (!hold) while (held_q.size() != 0 && due(held_q[0])) model_apply(held_q.pop_front());
      if (defer && port_flip_q.size() != 0) begin
        unexpected++;
        report($sformatf("sb: flip issued while the model is deferred (cycle %0d)", i_cycle));
      end
      watch_control_port();
      apply_flips(1'b0);
      case (i_parser_in.slot.kind)
        SLOT_PKT: begin
          if (tb.u_src.accepted_q.size() != 0) flips_before_header(tb.u_src.accepted_q[0].cycle);
          if (tb.u_src.accepted_q.size() == 0) begin
            unexpected++;
            report(
                $sformatf(
                "sb: packet slot at the parser input with no accepted header (cycle %0d)", i_cycle
                ));
          end else begin
            model_event_t ev;
            ev = '{kind: EV_PACKET, default: '0};
            ev.accepted = tb.u_src.accepted_q.pop_front();
            ev.handed = hand_off;
            model_event(ev);
          end
        end
        SLOT_CTRL: begin
          if (i_parser_in.slot.ctrl.op != OP_INIT) command_slot(1'b0);
          // a flip reaches the model from the control port only
          if (i_parser_in.slot.ctrl.op == OP_INIT) init_slots++;
          else if (i_parser_in.slot.ctrl.op == OP_FLIP) flips++;
          else ctrl_slots++;
          if (i_parser_in.slot.ctrl.op != OP_FLIP) begin
            model_event_t ev;
            ev = '{kind: EV_CTRL, default: '0};
            ev.ctrl = i_parser_in.slot.ctrl;
            ev.data = i_parser_in.slot.phv.data[CTRL_DATA_BITS-1:0];
            model_event(ev);
          end
        end
        SLOT_FLIP: begin
          command_slot(1'b1);
          apply_flips(1'b0);
          flips++;
        end
        default: ;
      endcase
    end
  end

  // Clocks from acceptance to the LIVE read of stage k. A packet accepted in clock a sees a
  // write answered in clock r when a + offset(k) >= r - 14 + k, so it is modelled after the
  // clock a + offset(11) + 14 - 11, when every write it can see has answered.
  function automatic int live_read_offset(int unsigned stage);
    int offset;
    offset = (model.deep_mode() ? pzl_model_stage_pkg::LAT_PARSER_DEEP :
              pzl_model_stage_pkg::LAT_PARSER_SHALLOW) + 6;
    for (int j = 1; j <= int'(stage); j++)
      offset += pzl_model_stage_pkg::dependency_clocks(model.dependency[j]);
    return offset;
  endfunction

  function automatic bit due(model_event_t ev);
    return !defer || ev.kind != EV_PACKET ||
        ev.accepted.cycle + live_read_offset(NUM_STAGES - 1) + 14 - (NUM_STAGES - 1) < i_cycle;
  endfunction

  function automatic bit [15:0] pick_of(int unsigned stage);
    match_res_t r;
    r = model.last_match(stage);
    return (r.selector && r.sel.choice != SEL_MISS) ? {1'b1, 15'(r.sel.bucket.ad_addr)} : 16'h0;
  endfunction

  function automatic void model_event(model_event_t ev);
    if (hold || defer || held_q.size() != 0) begin
      held_q.push_back(ev);
      if (held_q.size() > held_max) held_max = held_q.size();
    end else begin
      model_apply(ev);
    end
  endfunction

  function automatic void model_apply(model_event_t ev);
    case (ev.kind)
      EV_PACKET: begin
        expected_t   e;
        digest_rec_t d;
        d.valid = 1'b0;
        e.exp   = '{default: '0};
        if (ev.handed) hand_in_q.push_back(ev.accepted);
        else model.packet(ev.accepted.hdr, e.exp, d, ev.accepted.cycle);
        if (!ev.handed && ev.accepted.cycle >= pick_from && ev.accepted.cycle < pick_to) begin
          bit [31:0] key;
          key = {pick_of(pick_stage[0]), pick_of(pick_stage[1])};
          if (pick_count.exists(key)) pick_count[key]++;
          else pick_count[key] = 1;
        end
        if (keep_results && !ev.handed)
          result_q.push_back('{ev.accepted.seq, ev.accepted.cycle, model.last_ctx.bank,
                             model.last_ctx.result});
        e.accept_cycle = ev.accepted.cycle;
        e.seq = ev.accepted.seq;
        exp_q.push_back(e);
        handed_q.push_back(ev.handed);
        pkts_in++;
        if (d.valid) begin
          exp_dig_q.push_back(d);
          dig_expected++;
        end
      end
      EV_CTRL: begin
        read_ret_t r;
        logic [CTRL_DATA_BITS-1:0] rdata;
        logic claimed;
        model.ctrl_slot(ev.ctrl, ev.data, rdata, claimed);
        if (ev.ctrl.op == OP_READ || ev.ctrl.op == OP_READ_CLEAR) begin
          r.data = rdata;
          r.claimed = claimed;
          read_q.push_back(r);
        end
      end
      default: model.flip(ev.mask);
    endcase
  endfunction

  // slots held back from the model
  function automatic void hold_model(bit on);
    hold = on;
  endfunction

  function automatic int unsigned held();
    return held_q.size();
  endfunction

  // writes of CMD_ADDR and CMD, taken at the first clock of their responses
  function automatic void watch_control_port();
    if (i_awvalid && i_awready) write_addr_q.push_back(i_awaddr);
    if (i_wvalid && i_wready) write_data_q.push_back(i_wdata);
    if (i_bvalid && !resp_seen) begin
      if (write_addr_q.size() == 0 || write_data_q.size() == 0) begin
        unexpected++;
        report($sformatf("sb: write response with no write taken (cycle %0d)", i_cycle));
      end else if (i_bresp == 2'b00) begin
        logic [AXIL_ADDR_W-1:0] addr;
        logic [AXIL_DATA_W-1:0] data;
        addr = write_addr_q[0];
        data = write_data_q[0];
        if (addr == GLOBAL_BASE + 20'(REG_CMD_ADDR)) cmd_addr = data[15:0];
        // LIVE reaches each packet at the clock that the ring timing gives
        if (is_live(addr)) live_response(addr, data);
        if (addr == GLOBAL_BASE + 20'(REG_CMD)) begin
          commands++;
          if (data[CMD_OP_LSB+:3] == 3'(OP_FLIP)) begin
            port_flip_t f;
            f.resp_cycle = i_cycle;
            f.command = commands;
            f.mask = cmd_addr[NUM_STAGES-1:0];
            port_flip_q.push_back(f);
            flip_command[commands] = 1'b1;
            flip_resp_cycle = i_cycle;
          end
        end
      end
      resp_seen = 1'b1;
    end

    // the clock after a flip's response goes to its slot or to a re-entry, never to a header
    if (i_cycle == flip_resp_cycle + 1 && tb.hdr_valid) flip_offers++;
    if (i_cycle == flip_resp_cycle + 1 && tb.hdr_valid && tb.hdr_ready) begin
      order_errors++;
      report($sformatf(
             "sb: header accepted in clock %0d, the clock after a flip's response", i_cycle));
    end
    if (i_bvalid && i_bready) begin
      if (write_addr_q.size() != 0) void'(write_addr_q.pop_front());
      if (write_data_q.size() != 0) void'(write_data_q.pop_front());
      resp_seen = 1'b0;
    end
  endfunction

  function automatic void live_response(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    int unsigned stage;
    stage = (addr - STAGE_BASE) / STAGE_STRIDE;
    if (model.live_read_last[stage] >= i_cycle - 14 + longint'(stage)) begin
      live_late++;
      report($sformatf(
             "sb: LIVE write to %05h answered in clock %0d reaches selector lookups already modelled",
             addr,
             i_cycle
             ));
    end
    model.live_write(addr, data, i_cycle);
    live_resp = i_cycle;
    live_writes++;
  endfunction

  function automatic bit is_live(logic [AXIL_ADDR_W-1:0] addr);
    return addr >= STAGE_BASE && addr < STAGE_BASE + STAGE_STRIDE * NUM_STAGES &&
        addr[11:0] >= SREG_LIVE && addr[11:0] < SREG_LIVE + 12'(4 * LIVE_WORDS);
  endfunction

  function automatic void apply_flip();
    model_event_t ev;
    ev = '{kind: EV_FLIP, default: '0};
    ev.mask = port_flip_q[0].mask;
    model_event(ev);
    port_flips++;
    void'(port_flip_q.pop_front());
  endfunction

  // Flips whose headers before them have all reached the model. With every_due set, also
  // those that the control slot now at the parser input follows.
  function automatic void apply_flips(bit every_due);
    while (port_flip_q.size() != 0 && i_cycle > port_flip_q[0].resp_cycle &&
           (every_due ? port_flip_q[0].command < command_slots :
                        port_flip_q[0].command <= command_slots) &&
           (tb.u_src.accepted_q.size() == 0 ||
            tb.u_src.accepted_q[0].cycle > port_flip_q[0].resp_cycle)) begin
      apply_flip();
    end
  endfunction

  // a header accepted after a flip's response clock sees the flip
  function automatic void flips_before_header(longint accept_cycle);
    while (port_flip_q.size() != 0 && accept_cycle > port_flip_q[0].resp_cycle) begin
      if (port_flip_q[0].command > command_slots + 1) begin
        order_errors++;
        report($sformatf(
               "sb: header of clock %0d at the parser input before the command ahead of a flip",
               accept_cycle
               ));
      end
      apply_flip();
    end
  endfunction

  // A control or flip slot at the parser input, counted against the commands issued. The
  // flip itself reaches the model by the rule above, not by its slot.
  function automatic void command_slot(bit is_flip);
    command_slots++;
    if (command_slots > commands) begin
      unexpected++;
      report($sformatf(
             "sb: control slot %0d with only %0d commands issued (cycle %0d)",
             command_slots,
             commands,
             i_cycle
             ));
    end else if (is_flip != flip_command.exists(command_slots)) begin
      unexpected++;
      report($sformatf(
             "sb: command %0d %s a flip, but its slot %s (cycle %0d)",
             command_slots,
             is_flip ? "is not" : "is",
             is_flip ? "is" : "is not",
             i_cycle
             ));
    end
    flip_command.delete(command_slots);
    if (!is_flip) apply_flips(1'b1);
    if (port_flip_q.size() != 0 && port_flip_q[0].command < command_slots) begin
      order_errors++;
      report($sformatf(
             "sb: control slot %0d at the parser input before a header accepted ahead of flip %0d",
             command_slots,
             port_flip_q[0].command
             ));
    end
  endfunction

  // compare between edges
  always @(negedge i_clk) begin
    while (tb.u_tm.rx_q.size() != 0 && (exp_q.size() != 0 || held_q.size() == 0)) begin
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
        if (latency != lat_ref || latency > LATENCY_LIMIT || (lat_spec >= 0 && latency != lat_spec))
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
    while (tb.u_sink.rec_q.size() != 0 && held_q.size() == 0) begin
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
    return mismatches + unexpected + dig_mismatches + lat_bad + order_errors + live_late;
  endfunction

endmodule
