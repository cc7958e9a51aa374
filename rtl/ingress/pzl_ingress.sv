module pzl_ingress
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic i_clk,
    input logic i_rst_n,

    // header slice in
    input  logic                    i_hdr_valid,
    output logic                    o_hdr_ready,
    input  logic    [ HDR_BITS-1:0] i_hdr_data,
    input  logic    [HDR_LEN_W-1:0] i_hdr_byte_count,
    input  logic    [   PORT_W-1:0] i_hdr_port,
    input  logic    [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input  logic    [     TS_W-1:0] i_hdr_timestamp,
    input  tm_deq_t                 i_hdr_deq,
    input  logic                    i_tm_credit,

    // control plane
    input  logic                     i_enable,
    input  logic                     i_init_done,
    input  logic                     i_setting_hold,
    input  logic      [         3:0] i_first_table,
    input  logic                     i_ctrl_req_valid,
    input  ctrl_req_t                i_ctrl_req,
    output logic                     o_ctrl_req_ready,
    output logic      [CREDIT_W-1:0] o_credits,
    output logic                     o_credit_overflow,
    output logic                     o_bad_hdr,
    output logic                     o_pkt_in,
    output logic                     o_admit,

    // parser
    input  logic       i_claim,
    output parser_in_t o_parser_in
);

  localparam int unsigned CLAIM_GAP = CLAIM_LEAD - INGRESS_LAT - 1;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;
  localparam int unsigned MTIME_HALF_BIT = TS_W - 1;

  // intrinsic container indices within their groups
  localparam int unsigned TS_LO_IDX = 32'(C_TS_LO) - W_BASE;
  localparam int unsigned TS_HI_IDX = 32'(C_TS_HI) - H_BASE;
  localparam int unsigned MTIME_LO_IDX = 32'(C_MTIME_LO) - W_BASE;
  localparam int unsigned MTIME_HI_IDX = 32'(C_MTIME_HI) - H_BASE;
  localparam int unsigned IN_PORT_IDX = 32'(C_IN_PORT) - H_BASE;
  localparam int unsigned PKT_LEN_IDX = 32'(C_PKT_LEN) - H_BASE;
  localparam int unsigned BYTE_COUNT_IDX = 32'(C_BYTE_COUNT) - H_BASE;
  localparam int unsigned EGRESS_PORT_IDX = 32'(C_EGRESS_PORT) - H_BASE;
  localparam int unsigned MIRROR_IDX = 32'(C_MIRROR) - H_BASE;
  localparam int unsigned MCAST_IDX = 32'(C_MCAST) - H_BASE;
  localparam int unsigned QUEUE_IDX = 32'(C_QUEUE) - B_BASE;
  localparam int unsigned COLOR_IDX = 32'(C_COLOR) - B_BASE;
  localparam int unsigned ARRIVAL_LO_IDX = 32'(C_ARRIVAL_LO) - W_BASE;
  localparam int unsigned ARRIVAL_HI_IDX = 32'(C_ARRIVAL_HI) - H_BASE;
  localparam int unsigned ENQ_TS_LO_IDX = 32'(C_ENQ_TS_LO) - W_BASE;
  localparam int unsigned ENQ_TS_HI_IDX = 32'(C_ENQ_TS_HI) - H_BASE;
  localparam int unsigned ENQ_DEPTH_IDX = 32'(C_ENQ_DEPTH) - H_BASE;
  localparam int unsigned DEQ_DEPTH_IDX = 32'(C_DEQ_DEPTH) - H_BASE;
  localparam int unsigned RID_IDX = 32'(C_RID) - H_BASE;
  localparam int unsigned COPY_IDX = 32'(C_COPY) - B_BASE;
  localparam int unsigned IN_PARSE_ERR_IDX = 32'(C_IN_PARSE_ERR) - B_BASE;

  // admission
  logic                       hdr_ready_r;
  logic                       hdr_ready_nxt;
  logic                       ctrl_slot_r;
  logic                       ctrl_slot_nxt;
  logic                       clear_gap;
  logic                       gap_due;
  logic                       gap_owed_r;
  logic       [CLAIM_GAP-1:0] claim_r;
  logic                       claim_next_clock;
  logic                       hdr_take;
  logic                       ctrl_take;

  // credits
  logic       [ CREDIT_W-1:0] credits_r;
  logic       [ CREDIT_W-1:0] credits_nxt;
  logic                       credit_full;
  logic                       credit_drop;
  logic                       credit_left;
  logic                       credit_overflow_r;

  // first register stage
  slot_kind_e                 s1_kind_r;
  ctrl_t                      s1_ctrl_r;
  logic       [ HDR_BITS-1:0] s1_data_r;
  logic       [HDR_LEN_W-1:0] s1_byte_count_r;
  logic       [   PORT_W-1:0] s1_port_r;
  logic       [PKT_LEN_W-1:0] s1_pkt_len_r;
  logic       [     TS_W-1:0] s1_timestamp_r;
  logic       [          3:0] s1_first_table_r;
  slot_kind_e                 s1_kind_nxt;

  // meter time
  logic                       mtime_seen_r;
  logic       [     TS_W-1:0] mtime_r;
  logic       [     TS_W-1:0] mtime_diff;
  logic       [     TS_W-1:0] mtime_nxt;
  logic                       s1_is_pkt;

  // intrinsic containers
  phv_t                       common_phv;
  phv_t                       intrinsic_phv;

  // output stage
  parser_in_t                 out_nxt;
  slot_kind_e                 out_kind_r;
  parser_in_t                 out_r;
  logic                       s1_bad_hdr;
  logic                       bad_hdr_r;

  // claim delay
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_r <= '0;
    end else begin
      for (int i = CLAIM_GAP - 1; i > 0; i--) begin
        claim_r[i] <= claim_r[i-1];
      end
      claim_r[0] <= i_claim;
    end
  end

  assign claim_next_clock = claim_r[CLAIM_GAP-1];

  // handshakes of this clock
  assign o_hdr_ready = hdr_ready_r & i_rst_n;
  assign hdr_take = i_hdr_valid & o_hdr_ready;
  assign o_ctrl_req_ready = ctrl_slot_r & i_ctrl_req_valid & i_rst_n;
  assign ctrl_take = o_ctrl_req_ready;

  // credit count, a credit returned while full is dropped
  assign credit_full = (credits_r == CREDIT_MAX);
  assign credit_drop = i_tm_credit & !hdr_take & credit_full;

  always_comb begin
    unique case ({
      i_tm_credit, hdr_take
    })
      2'b10:   credits_nxt = credit_full ? credits_r : credits_r + 1'b1;
      2'b01:   credits_nxt = credits_r - 1'b1;
      default: credits_nxt = credits_r;
    endcase
  end

  // kept off the adder, because the header valid input feeds it
  assign credit_left = i_tm_credit | (credits_r > CREDIT_W'(1)) |
      ((credits_r == CREDIT_W'(1)) & !hdr_take);

  // next clock's input slot
  // A waiting request reserves the next clock. During initialization the clock
  // after a taken request stays reserved too, because the next init slot follows
  // at once. After it commands come at least two clocks apart, so a taken request
  // frees the next clock for a header.
  // The slot behind a read-and-clear stays idle, so that the stages can write
  // the cleared row into a one-port RAM before the next access claims the port.
  // A clock that a re-entry claims does not count as that idle clock, so that
  // every clock refused to a header has one cause.
  assign clear_gap = ctrl_take & (i_ctrl_req.ctrl.op == OP_READ_CLEAR);
  assign gap_due = clear_gap | gap_owed_r;
  assign ctrl_slot_nxt = i_ctrl_req_valid & !(ctrl_take & i_init_done) & !claim_next_clock &
      !gap_due;
  assign hdr_ready_nxt = i_enable & i_init_done & credit_left & !claim_next_clock &
      !ctrl_slot_nxt & !gap_due & !i_setting_hold;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_ready_r       <= 1'b0;
      ctrl_slot_r       <= 1'b0;
      gap_owed_r        <= 1'b0;
      credits_r         <= '0;
      credit_overflow_r <= 1'b0;
    end else begin
      hdr_ready_r       <= hdr_ready_nxt;
      ctrl_slot_r       <= ctrl_slot_nxt;
      gap_owed_r        <= gap_due & claim_next_clock;
      credits_r         <= credits_nxt;
      credit_overflow_r <= credit_drop;
    end
  end

  // first stage capture
  always_comb begin
    if (ctrl_take) begin
      s1_kind_nxt = (i_ctrl_req.ctrl.op == OP_FLIP) ? SLOT_FLIP : SLOT_CTRL;
    end else if (hdr_take) begin
      s1_kind_nxt = SLOT_PKT;
    end else begin
      s1_kind_nxt = SLOT_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_kind_r <= SLOT_IDLE;
    end else begin
      s1_kind_r <= s1_kind_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctrl_take) begin
      s1_ctrl_r <= i_ctrl_req.ctrl;
      s1_data_r <= HDR_BITS'(i_ctrl_req.data);
    end else begin
      s1_ctrl_r <= '0;
      s1_data_r <= i_hdr_data;
    end
    s1_byte_count_r  <= i_hdr_byte_count;
    s1_port_r        <= i_hdr_port;
    s1_pkt_len_r     <= i_hdr_pkt_len;
    s1_timestamp_r   <= i_hdr_timestamp;
    s1_first_table_r <= i_first_table;
  end

  // running maximum of accepted timestamps, wrap safe
  assign s1_is_pkt  = (s1_kind_r == SLOT_PKT);
  assign mtime_diff = s1_timestamp_r - mtime_r;

  always_comb begin
    if (!mtime_seen_r || !mtime_diff[MTIME_HALF_BIT]) begin
      mtime_nxt = s1_timestamp_r;
    end else begin
      mtime_nxt = mtime_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mtime_seen_r <= 1'b0;
      mtime_r      <= '0;
    end else if (s1_is_pkt) begin
      mtime_seen_r <= 1'b1;
      mtime_r      <= mtime_nxt;
    end
  end

  // interface rule check
  assign s1_bad_hdr = (s1_byte_count_r == '0) || (s1_byte_count_r > HDR_LEN_W'(HDR_BYTES)) ||
      (PKT_LEN_W'(s1_byte_count_r) > s1_pkt_len_r);

  // containers that both directions write
  always_comb begin
    common_phv = '0;
    common_phv.data.w[TS_LO_IDX] = s1_timestamp_r[31:0];
    common_phv.data.h[TS_HI_IDX] = s1_timestamp_r[TS_W-1:32];
    common_phv.data.w[MTIME_LO_IDX] = mtime_nxt[31:0];
    common_phv.data.h[MTIME_HI_IDX] = mtime_nxt[TS_W-1:32];
    common_phv.data.h[PKT_LEN_IDX] = 16'(s1_pkt_len_r);
    common_phv.data.h[BYTE_COUNT_IDX] = 16'(s1_byte_count_r);
    common_phv.valid[C_TS_LO] = 1'b1;
    common_phv.valid[C_TS_HI] = 1'b1;
    common_phv.valid[C_MTIME_LO] = 1'b1;
    common_phv.valid[C_MTIME_HI] = 1'b1;
    common_phv.valid[C_IN_PORT] = 1'b1;
    common_phv.valid[C_PKT_LEN] = 1'b1;
    common_phv.valid[C_BYTE_COUNT] = 1'b1;
  end

  if (DIRECTION == DIR_EGRESS) begin : g_egress
    tm_deq_t s1_deq_r;

    always_ff @(posedge i_clk) begin
      s1_deq_r <= i_hdr_deq;
    end

    // the header port carries the copy's egress port, the word its ingress port
    always_comb begin
      intrinsic_phv = common_phv;
      intrinsic_phv.data.h[IN_PORT_IDX] = 16'(s1_deq_r.meta.in_port);
      intrinsic_phv.data.h[EGRESS_PORT_IDX] = 16'(s1_port_r);
      intrinsic_phv.data.h[MIRROR_IDX] = s1_deq_r.meta.mirror;
      intrinsic_phv.data.h[MCAST_IDX] = s1_deq_r.meta.mcast;
      intrinsic_phv.data.b[QUEUE_IDX] = s1_deq_r.queue_id;
      intrinsic_phv.data.b[COLOR_IDX] = s1_deq_r.meta.color;
      intrinsic_phv.data.w[USER_META_FIRST_W+:NUM_USER_META] = s1_deq_r.meta.user;
      intrinsic_phv.data.w[ARRIVAL_LO_IDX] = s1_deq_r.meta.timestamp[31:0];
      intrinsic_phv.data.h[ARRIVAL_HI_IDX] = s1_deq_r.meta.timestamp[TS_W-1:32];
      intrinsic_phv.data.w[ENQ_TS_LO_IDX] = s1_deq_r.enq_timestamp[31:0];
      intrinsic_phv.data.h[ENQ_TS_HI_IDX] = s1_deq_r.enq_timestamp[TS_W-1:32];
      intrinsic_phv.data.h[ENQ_DEPTH_IDX] = s1_deq_r.enq_depth;
      intrinsic_phv.data.h[DEQ_DEPTH_IDX] = s1_deq_r.deq_depth;
      intrinsic_phv.data.h[RID_IDX] = s1_deq_r.rid;
      intrinsic_phv.data.b[COPY_IDX] = 8'(s1_deq_r.copy);
      intrinsic_phv.data.b[IN_PARSE_ERR_IDX] = s1_deq_r.meta.parse_err;
      intrinsic_phv.valid[C_EGRESS_PORT] = 1'b1;
      intrinsic_phv.valid[C_MIRROR] = 1'b1;
      intrinsic_phv.valid[C_MCAST] = 1'b1;
      intrinsic_phv.valid[C_QUEUE] = 1'b1;
      intrinsic_phv.valid[C_FLAGS] = 1'b1;
      intrinsic_phv.valid[C_COLOR] = 1'b1;
      intrinsic_phv.valid[C_DIGEST_TYPE] = 1'b1;
      intrinsic_phv.valid[W_BASE+USER_META_FIRST_W+:NUM_USER_META] = '1;
      intrinsic_phv.valid[C_ARRIVAL_LO] = 1'b1;
      intrinsic_phv.valid[C_ARRIVAL_HI] = 1'b1;
      intrinsic_phv.valid[C_ENQ_TS_LO] = 1'b1;
      intrinsic_phv.valid[C_ENQ_TS_HI] = 1'b1;
      intrinsic_phv.valid[C_ENQ_DEPTH] = 1'b1;
      intrinsic_phv.valid[C_DEQ_DEPTH] = 1'b1;
      intrinsic_phv.valid[C_RID] = 1'b1;
      intrinsic_phv.valid[C_COPY] = 1'b1;
      intrinsic_phv.valid[C_IN_PARSE_ERR] = 1'b1;
    end
  end else begin : g_ingress
    logic unused_deq;

    assign unused_deq = ^i_hdr_deq;

    always_comb begin
      intrinsic_phv = common_phv;
      intrinsic_phv.data.h[IN_PORT_IDX] = 16'(s1_port_r);
    end
  end

  // output slot
  always_comb begin
    out_nxt = '0;
    out_nxt.slot.kind = s1_kind_r;
    unique case (s1_kind_r)
      SLOT_PKT: begin
        out_nxt.slot.next_table = s1_first_table_r;
        out_nxt.slot.phv = intrinsic_phv;
        out_nxt.slice = s1_data_r;
        out_nxt.byte_count = s1_byte_count_r;
        out_nxt.bad_hdr = s1_bad_hdr;
      end
      SLOT_CTRL, SLOT_FLIP: begin
        out_nxt.slot.ctrl = s1_ctrl_r;
        out_nxt.slot.phv.data[CTRL_DATA_BITS-1:0] = s1_data_r[CTRL_DATA_BITS-1:0];
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_kind_r <= SLOT_IDLE;
      bad_hdr_r  <= 1'b0;
    end else begin
      out_kind_r <= out_nxt.slot.kind;
      bad_hdr_r  <= s1_is_pkt & s1_bad_hdr;
    end
  end

  always_ff @(posedge i_clk) begin
    out_r <= out_nxt;
  end

  always_comb begin
    o_parser_in = out_r;
    o_parser_in.slot.kind = out_kind_r;
  end

  // status
  assign o_credits         = credits_r;
  assign o_credit_overflow = credit_overflow_r;
  assign o_bad_hdr         = bad_hdr_r;
  assign o_pkt_in          = hdr_take;
  assign o_admit           = hdr_take | ctrl_take;

`ifndef SYNTHESIS
  a_clear_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_gap |=> !hdr_take && !ctrl_take)
  else $error("pzl_ingress: slot admitted behind a read-and-clear");

  a_gap_unclaimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gap_due && !claim_next_clock |=> !hdr_take && !ctrl_take && !gap_owed_r)
  else $error("pzl_ingress: the clock owed to a read-and-clear was not left idle");

  a_gap_owed_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gap_owed_r |-> !hdr_take && !ctrl_take)
  else $error("pzl_ingress: slot admitted while the idle clock of a read-and-clear is owed");

  a_claimed_slot_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_claim |-> ##CLAIM_LEAD (o_parser_in.slot.kind == SLOT_IDLE))
  else $error("pzl_ingress: slot admitted into a claimed clock");

  a_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_take && ctrl_take))
  else $error("pzl_ingress: header and control slot in one clock");

  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hdr_take |-> (credits_r != '0))
  else $error("pzl_ingress: header accepted without a credit");

  a_ready_registered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ##1 o_hdr_ready == $past(hdr_ready_nxt))
  else $error("pzl_ingress: header ready is not the registered value");

  a_reserved_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_done |=> !ctrl_slot_r || i_ctrl_req_valid)
  else $error("pzl_ingress: reserved clock left idle after initialization");

  a_one_clock_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_init_done && ctrl_take |=> !ctrl_slot_r)
  else $error("pzl_ingress: control slot reserved a second clock after initialization");

  a_slot_frees_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_done && i_enable && ctrl_take && !clear_gap && !claim_next_clock && credit_left &&
      !i_setting_hold |=> o_hdr_ready)
  else $error("pzl_ingress: header port not ready in the clock after a control slot");

  a_init_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done && ctrl_take && !claim_next_clock && !clear_gap |=> ctrl_slot_r)
  else $error("pzl_ingress: initialization slots not back to back");

  a_ready_not_reserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hdr_ready |-> !ctrl_slot_r && (credits_r != '0))
  else $error("pzl_ingress: header ready in a reserved clock or without credit");

  a_setting_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_setting_hold |=> !o_hdr_ready)
  else $error("pzl_ingress: header port ready behind a setting change");

  a_ctrl_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ctrl_req_valid && !o_ctrl_req_ready |=> i_ctrl_req_valid && $stable(
      i_ctrl_req
  ))
  else $error("pzl_ingress: control request changed before it was taken");

  if (DIRECTION == DIR_EGRESS) begin : g_egress_checks
    localparam int unsigned FLAGS_IDX = 32'(C_FLAGS) - B_BASE;
    localparam int unsigned DIGEST_TYPE_IDX = 32'(C_DIGEST_TYPE) - B_BASE;

    // fields as sampled with the header of the slot now leaving
    tm_deq_t   [INGRESS_LAT-1:0]             deq_pipe;
    logic      [INGRESS_LAT-1:0][PORT_W-1:0] port_pipe;
    tm_deq_t                                 sent_deq;
    logic      [     PORT_W-1:0]             sent_port;
    phv_data_t                               out_data;
    logic      [   NUM_CONT-1:0]             out_valid;

    always_ff @(posedge i_clk) begin
      deq_pipe  <= {deq_pipe[INGRESS_LAT-2:0], i_hdr_deq};
      port_pipe <= {port_pipe[INGRESS_LAT-2:0], i_hdr_port};
    end

    assign sent_deq  = deq_pipe[INGRESS_LAT-1];
    assign sent_port = port_pipe[INGRESS_LAT-1];
    assign out_data  = o_parser_in.slot.phv.data;
    assign out_valid = o_parser_in.slot.phv.valid;

    a_egress_tm_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_parser_in.slot.kind == SLOT_PKT |->
        out_data.h[EGRESS_PORT_IDX] == 16'(sent_port) &&
        out_data.b[QUEUE_IDX] == sent_deq.queue_id &&
        out_data.b[COPY_IDX] == 8'(sent_deq.copy) &&
        out_data.h[RID_IDX] == sent_deq.rid &&
        out_data.h[ENQ_DEPTH_IDX] == sent_deq.enq_depth &&
        out_data.h[DEQ_DEPTH_IDX] == sent_deq.deq_depth &&
        {out_data.h[ENQ_TS_HI_IDX], out_data.w[ENQ_TS_LO_IDX]} == sent_deq.enq_timestamp)
    else $error("pzl_ingress: egress container differs from the TM field sampled with the header");

    a_egress_word_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_parser_in.slot.kind == SLOT_PKT |->
        out_data.h[IN_PORT_IDX] == 16'(sent_deq.meta.in_port) &&
        out_data.h[MIRROR_IDX] == sent_deq.meta.mirror &&
        out_data.h[MCAST_IDX] == sent_deq.meta.mcast &&
        out_data.b[COLOR_IDX] == sent_deq.meta.color &&
        out_data.b[IN_PARSE_ERR_IDX] == sent_deq.meta.parse_err &&
        out_data.w[USER_META_FIRST_W+:NUM_USER_META] == sent_deq.meta.user &&
        {out_data.h[ARRIVAL_HI_IDX], out_data.w[ARRIVAL_LO_IDX]} == sent_deq.meta.timestamp)
    else
      $error("pzl_ingress: egress container differs from the ingress word sampled with the header");

    a_egress_program_fields_clear :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_parser_in.slot.kind == SLOT_PKT |->
        out_data.b[FLAGS_IDX] == '0 && out_data.b[DIGEST_TYPE_IDX] == '0)
    else $error("pzl_ingress: egress drop or digest container not zero on entry");

    // a bad header included
    a_egress_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_parser_in.slot.kind == SLOT_PKT |-> &{
        out_valid[C_TS_LO],
        out_valid[C_TS_HI],
        out_valid[C_MTIME_LO],
        out_valid[C_MTIME_HI],
        out_valid[C_IN_PORT],
        out_valid[C_PKT_LEN],
        out_valid[C_BYTE_COUNT],
        out_valid[C_EGRESS_PORT],
        out_valid[C_MIRROR],
        out_valid[C_MCAST],
        out_valid[C_QUEUE],
        out_valid[C_FLAGS],
        out_valid[C_COLOR],
        out_valid[C_DIGEST_TYPE],
        out_valid[W_BASE+USER_META_FIRST_W+:NUM_USER_META],
        out_valid[C_ARRIVAL_LO],
        out_valid[C_ARRIVAL_HI],
        out_valid[C_ENQ_TS_LO],
        out_valid[C_ENQ_TS_HI],
        out_valid[C_ENQ_DEPTH],
        out_valid[C_DEQ_DEPTH],
        out_valid[C_RID],
        out_valid[C_COPY],
        out_valid[C_IN_PARSE_ERR]
    })
    else $error("pzl_ingress: egress intrinsic container not valid on a packet slot");
  end
`endif

endmodule
