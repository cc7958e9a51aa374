module pzl_sys_sb
  import pzl_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
  import pzl_sys_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS,
    parameter string      NAME      = "ingress"
) (
    input logic       i_clk,
    input logic       i_rst_n,
    input longint     i_cycle,
    input parser_in_t i_parser_in,

    // header port
    input logic                 i_hdr_valid,
    input logic                 i_hdr_ready,
    input logic [ HDR_BITS-1:0] i_hdr_data,
    input logic [HDR_LEN_W-1:0] i_hdr_byte_count,
    input logic [   PORT_W-1:0] i_hdr_port,
    input logic [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input logic [     TS_W-1:0] i_hdr_timestamp,
    input logic [META_BITS-1:0] i_hdr_meta,
    input logic [  QUEUE_W-1:0] i_hdr_queue,
    input logic [          1:0] i_hdr_copy,
    input logic [    RID_W-1:0] i_hdr_rid,
    input logic [ QDEPTH_W-1:0] i_hdr_enq_depth,
    input logic [ QDEPTH_W-1:0] i_hdr_deq_depth,
    input logic [     TS_W-1:0] i_hdr_enq_timestamp,

    // output port
    input logic                 i_out_valid,
    input logic [ HDR_BITS-1:0] i_out_hdr,
    input logic [HDR_LEN_W-1:0] i_out_hdr_len,
    input logic [META_BITS-1:0] i_out_meta
);

  localparam int unsigned LATENCY_LIMIT = 160;

  typedef struct {
    hdr_in_t     hdr;
    longint      cycle;
    int unsigned seq;
  } sys_accepted_t;

  typedef struct {
    tm_out_t     exp;
    hdr_in_t     hdr;
    longint      accept_cycle;
    int unsigned seq;
  } sys_expected_t;

  pzl_model      model;

  sys_accepted_t accepted_q          [$];
  sys_expected_t exp_q               [$];
  read_ret_t     read_q              [$];
  block_out_t    out_q               [$];
  digest_rec_t   dig_q               [$];

  // table writes as software issued them, against the control slots that carry them
  issued_write_t issued_q            [$];
  longint        writes_compared = 0;
  longint        writes_bad = 0;

  // counts since the last reset
  longint        accepted = 0;
  longint        pkts_in = 0;
  longint        pkts_out = 0;
  longint        ctrl_slots = 0;
  longint        dig_expected = 0;

  longint        compared = 0;
  longint        mismatches = 0;
  longint        unexpected = 0;
  longint        lat_checked = 0;
  longint        lat_bad = 0;
  int            lat_min = 1 << 30;
  int            lat_max = -1;
  int unsigned   report_limit = 20;
  bit            in_reset = 1'b0;

  // a corrupted expectation, to show that a mismatch fails the test
  bit            selftest = 1'b0;

  initial begin
    model = new(DIRECTION);
    selftest = $test$plusargs("sys_selftest");
  end

  function automatic longint errors();
    return mismatches + unexpected + lat_bad + writes_bad;
  endfunction

  function automatic int unsigned entry_bits(table_e tbl);
    case (tbl)
      TBL_EXACT: return EXACT_RAM_W;
      TBL_STASH: return EXACT_ENTRY_W;
      TBL_ACTION_DATA: return AD_W;
      TBL_INSTR: return VLIW_CHUNK_W;
      TBL_TCAM: return $bits(tern_entry_t);
      TBL_TCAM_PAIR: return $bits(tern_pair_t);
      TBL_SALU0, TBL_SALU1: return SALU_ROW_W;
      TBL_COUNTER: return COUNTER_ROW_W;
      default: return METER_ROW_W;
    endcase
  endfunction

  function automatic void write_slot(ctrl_t ctrl, logic [CTRL_DATA_BITS-1:0] data);
    issued_write_t                      w;
    logic          [CTRL_DATA_BITS-1:0] mask;
    if (issued_q.size() == 0) begin
      writes_bad++;
      report($sformatf("table write slot with no write issued (cycle %0d)", i_cycle));
      return;
    end
    w = issued_q.pop_front();
    mask = (CTRL_DATA_BITS'(1) << entry_bits(w.ctrl.tbl)) - 1'b1;
    writes_compared++;
    if (ctrl.stage != w.ctrl.stage || ctrl.tbl != w.ctrl.tbl || ctrl.addr != w.ctrl.addr ||
        ((data ^ w.data) & mask) != '0) begin
      writes_bad++;
      report($sformatf(
             "write slot stage %0d table %0d address %0d, issued stage %0d table %0d address %0d%s",
             ctrl.stage,
             ctrl.tbl,
             ctrl.addr,
             w.ctrl.stage,
             w.ctrl.tbl,
             w.ctrl.addr,
             (((data ^ w.data) & mask) != '0) ? ", data differs" : ""
             ));
    end
  endfunction

  function automatic void report(string msg);
    if (errors() <= report_limit) $error("%s sb: %s", NAME, msg);
  endfunction

  function automatic string out_diff(tm_out_t seen, tm_out_t exp);
    string msg = "";
    if (seen.hdr_len != exp.hdr_len)
      msg = {msg, $sformatf(" hdr_len %0d/%0d", seen.hdr_len, exp.hdr_len)};
    for (int i = 0; i < HDR_BYTES; i++) begin
      if (seen.hdr[8*i+:8] != exp.hdr[8*i+:8]) begin
        msg = {msg, $sformatf(" hdr byte %0d %02h/%02h", i, seen.hdr[8*i+:8], exp.hdr[8*i+:8])};
        break;
      end
    end
    if (seen.meta != exp.meta) msg = {msg, meta_diff(seen.meta, exp.meta)};
    return msg;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        model.reset();
        accepted = 0;
        pkts_in = 0;
        pkts_out = 0;
        ctrl_slots = 0;
        dig_expected = 0;
      end
      accepted_q.delete();
      exp_q.delete();
      read_q.delete();
      dig_q.delete();
      issued_q.delete();
    end else begin
      in_reset = 1'b0;

      // header handshake, with every field the admission samples
      if (i_hdr_valid && i_hdr_ready) begin
        sys_accepted_t a;
        a.hdr.data          = i_hdr_data;
        a.hdr.byte_count    = i_hdr_byte_count;
        a.hdr.port          = i_hdr_port;
        a.hdr.pkt_len       = i_hdr_pkt_len;
        a.hdr.timestamp     = i_hdr_timestamp;
        a.hdr.meta          = (DIRECTION == DIR_EGRESS) ? i_hdr_meta : '0;
        a.hdr.queue         = (DIRECTION == DIR_EGRESS) ? i_hdr_queue : '0;
        a.hdr.copy          = (DIRECTION == DIR_EGRESS) ? i_hdr_copy : '0;
        a.hdr.rid           = (DIRECTION == DIR_EGRESS) ? i_hdr_rid : '0;
        a.hdr.enq_depth     = (DIRECTION == DIR_EGRESS) ? i_hdr_enq_depth : '0;
        a.hdr.deq_depth     = (DIRECTION == DIR_EGRESS) ? i_hdr_deq_depth : '0;
        a.hdr.enq_timestamp = (DIRECTION == DIR_EGRESS) ? i_hdr_enq_timestamp : '0;
        a.cycle             = i_cycle;
        a.seq               = 32'(accepted);
        accepted_q.push_back(a);
        accepted++;
      end

      // stream order at the parser input
      case (i_parser_in.slot.kind)
        SLOT_PKT: begin
          if (accepted_q.size() == 0) begin
            unexpected++;
            report($sformatf("packet slot with no accepted header (cycle %0d)", i_cycle));
          end else begin
            sys_accepted_t a;
            sys_expected_t e;
            digest_rec_t   d;
            a = accepted_q.pop_front();
            model.packet(a.hdr, e.exp, d);
            e.hdr = a.hdr;
            e.accept_cycle = a.cycle;
            e.seq = a.seq;
            exp_q.push_back(e);
            pkts_in++;
            if (d.valid) begin
              dig_expected++;
              dig_q.push_back(d);
            end
          end
        end
        SLOT_CTRL: begin
          logic [CTRL_DATA_BITS-1:0] rdata;
          logic claimed;
          if (i_parser_in.slot.ctrl.op == OP_WRITE)
            write_slot(i_parser_in.slot.ctrl, i_parser_in.slot.phv.data[CTRL_DATA_BITS-1:0]);
          model.ctrl_slot(i_parser_in.slot.ctrl, i_parser_in.slot.phv.data[CTRL_DATA_BITS-1:0],
                          rdata, claimed);
          ctrl_slots++;
          if (i_parser_in.slot.ctrl.op == OP_READ || i_parser_in.slot.ctrl.op == OP_READ_CLEAR)
          begin
            read_ret_t r;
            r.data = rdata;
            r.claimed = claimed;
            read_q.push_back(r);
          end
        end
        SLOT_FLIP: model.flip(i_parser_in.slot.ctrl.flip_mask);
        default:   ;
      endcase

      // packet out, compared with the model and handed on
      if (i_out_valid) begin
        block_out_t o;
        o.seen.hdr = i_out_hdr;
        o.seen.hdr_len = i_out_hdr_len;
        o.seen.meta = i_out_meta;
        o.cycle = i_cycle;
        pkts_out++;
        if (exp_q.size() == 0) begin
          unexpected++;
          report($sformatf("output with no packet expected (cycle %0d)", i_cycle));
        end else begin
          sys_expected_t e;
          string         msg;
          int            latency;
          e = exp_q.pop_front();
          o.expected = e.exp;
          o.hdr = e.hdr;
          o.seq = e.seq;
          if (selftest && compared == 10) e.exp.meta[0] = !e.exp.meta[0];
          compared++;
          msg = out_diff(o.seen, e.exp);
          if (msg != "") begin
            mismatches++;
            report($sformatf("packet %0d (seen/expected):%s", e.seq, msg));
          end
          latency = int'(i_cycle - e.accept_cycle);
          lat_checked++;
          if (latency < lat_min) lat_min = latency;
          if (latency > lat_max) lat_max = latency;
          if (latency != int'(model.program_latency()) || latency > LATENCY_LIMIT) begin
            lat_bad++;
            report($sformatf(
                   "packet %0d latency %0d, program %0d", e.seq, latency, model.program_latency()));
          end
          out_q.push_back(o);
        end
      end
    end
  end

endmodule
