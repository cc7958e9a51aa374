module pzl_ingress_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_hdr_valid,
    input logic                       o_hdr_ready,
    input logic       [ HDR_BITS-1:0] i_hdr_data,
    input logic       [HDR_LEN_W-1:0] i_hdr_byte_count,
    input logic       [   PORT_W-1:0] i_hdr_port,
    input logic       [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input logic       [     TS_W-1:0] i_hdr_timestamp,
    input tm_deq_t                    i_hdr_deq,
    input logic                       i_tm_credit,
    input logic                       i_enable,
    input logic                       i_init_done,
    input logic       [          3:0] i_first_table,
    input logic                       i_ctrl_req_valid,
    input logic                       i_claim,
    input ctrl_req_t                  i_ctrl_req,
    input logic                       o_ctrl_req_ready,
    input logic       [ CREDIT_W-1:0] o_credits,
    input logic                       o_credit_overflow,
    input parser_in_t                 o_parser_in,
    input logic                       claim_next_clock,
    input logic                       ctrl_slot_r,
    input logic                       gap_owed_r,
    input logic                       mtime_seen_r,
    input logic       [     TS_W-1:0] mtime_r
);

  localparam logic [CREDIT_W-1:0] CREDIT_LIMIT = '1;
  localparam int unsigned WAIT_W = 6;

  logic hdr_take;
  logic ctrl_take;

  assign hdr_take  = i_hdr_valid && o_hdr_ready;
  assign ctrl_take = i_ctrl_req_valid && o_ctrl_req_ready;

  // model of the two-clock slot pipe
  slot_kind_e [INGRESS_LAT-1:0]                kind_r;
  ctrl_t      [INGRESS_LAT-1:0]                ctrl_r;
  logic       [INGRESS_LAT-1:0][ HDR_BITS-1:0] data_r;
  logic       [INGRESS_LAT-1:0][HDR_LEN_W-1:0] byte_count_r;
  logic       [INGRESS_LAT-1:0][          3:0] table_r;
  slot_kind_e                                  kind_in;

  always_comb begin
    if (ctrl_take) begin
      kind_in = (i_ctrl_req.ctrl.op == OP_FLIP) ? SLOT_FLIP : SLOT_CTRL;
    end else if (hdr_take) begin
      kind_in = SLOT_PKT;
    end else begin
      kind_in = SLOT_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < INGRESS_LAT; i++) begin
        kind_r[i] <= SLOT_IDLE;
      end
    end else begin
      kind_r[0] <= kind_in;
      for (int i = 1; i < INGRESS_LAT; i++) begin
        kind_r[i] <= kind_r[i-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ctrl_r[0]       <= i_ctrl_req.ctrl;
    data_r[0]       <= ctrl_take ? HDR_BITS'(i_ctrl_req.data) : i_hdr_data;
    byte_count_r[0] <= i_hdr_byte_count;
    table_r[0]      <= i_first_table;
    for (int i = 1; i < INGRESS_LAT; i++) begin
      ctrl_r[i]       <= ctrl_r[i-1];
      data_r[i]       <= data_r[i-1];
      byte_count_r[i] <= byte_count_r[i-1];
      table_r[i]      <= table_r[i-1];
    end
  end

  // credit model
  logic [CREDIT_W-1:0] credits_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= '0;
    end else if (i_tm_credit && !hdr_take && credits_r != CREDIT_LIMIT) begin
      credits_r <= credits_r + 1'b1;
    end else if (hdr_take && !i_tm_credit) begin
      credits_r <= credits_r - 1'b1;
    end
  end

  // claims reserve the input clock CLAIM_LEAD - INGRESS_LAT later
  localparam int unsigned CLAIM_AHEAD = CLAIM_LEAD - INGRESS_LAT;

  logic [CLAIM_AHEAD-1:0] claim_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claim_history_r <= '0;
    end else begin
      claim_history_r <= {claim_history_r[CLAIM_AHEAD-2:0], i_claim};
    end
  end

  // idle clock owed to a read-and-clear, carried past clocks that a re-entry claims
  logic owed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r <= 1'b0;
    end else begin
      owed_r <= (ctrl_take && i_ctrl_req.ctrl.op == OP_READ_CLEAR) ||
          (owed_r && claim_history_r[CLAIM_AHEAD-1]);
    end
  end

  // control request wait, and the clocks of it that a parser re-entry claimed
  // or that were owed to a read-and-clear
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] claimed_r;
  logic              claimed_before_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r           <= '0;
      claimed_r        <= '0;
      claimed_before_r <= 1'b0;
    end else begin
      claimed_before_r <= claim_next_clock;
      if (!i_ctrl_req_valid || ctrl_take) begin
        wait_r    <= '0;
        claimed_r <= '0;
      end else if (wait_r != '1) begin
        wait_r    <= wait_r + 1'b1;
        claimed_r <= claimed_r + WAIT_W'(claimed_before_r || owed_r);
      end
    end
  end

  // fields sampled with a header
  logic    [   PORT_W-1:0] port_r;
  logic    [PKT_LEN_W-1:0] pkt_len_r;
  logic    [     TS_W-1:0] timestamp_r;
  tm_deq_t                 deq_r;

  always_ff @(posedge i_clk) begin
    port_r      <= i_hdr_port;
    pkt_len_r   <= i_hdr_pkt_len;
    timestamp_r <= i_hdr_timestamp;
    deq_r       <= i_hdr_deq;
  end

  // meter time, the running maximum of packet timestamps less than half the range apart
  localparam logic [TS_W-1:0] TS_HALF = {1'b1, {(TS_W - 1) {1'b0}}};

  logic            meter_seen_r;
  logic [TS_W-1:0] meter_time_r;
  logic [TS_W-1:0] meter_time;

  assign meter_time = (!meter_seen_r || (timestamp_r - meter_time_r) < TS_HALF) ? timestamp_r :
      meter_time_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meter_seen_r <= 1'b0;
      meter_time_r <= '0;
    end else if (kind_r[0] == SLOT_PKT) begin
      meter_seen_r <= 1'b1;
      meter_time_r <= meter_time;
    end
  end

  // intrinsic record of a packet slot, one container at a time
  function automatic phv_t put(phv_t phv, cont_idx_t idx, logic [31:0] value);
    if (32'(idx) < H_BASE) begin
      phv.data.b[32'(idx)-B_BASE] = value[7:0];
    end else if (32'(idx) < W_BASE) begin
      phv.data.h[32'(idx)-H_BASE] = value[15:0];
    end else begin
      phv.data.w[32'(idx)-W_BASE] = value;
    end
    phv.valid[idx] = 1'b1;
    return phv;
  endfunction

  phv_t record;
  phv_t record_r;

  always_comb begin
    record = '0;
    record = put(record, C_TS_LO, timestamp_r[31:0]);
    record = put(record, C_TS_HI, 32'(timestamp_r[TS_W-1:32]));
    record = put(record, C_MTIME_LO, meter_time[31:0]);
    record = put(record, C_MTIME_HI, 32'(meter_time[TS_W-1:32]));
    record = put(record, C_PKT_LEN, 32'(pkt_len_r));
    record = put(record, C_BYTE_COUNT, 32'(byte_count_r[0]));
    if (DIRECTION == DIR_EGRESS) begin
      record = put(record, C_IN_PORT, 32'(deq_r.meta.in_port));
      record = put(record, C_EGRESS_PORT, 32'(port_r));
      record = put(record, C_MIRROR, 32'(deq_r.meta.mirror));
      record = put(record, C_MCAST, 32'(deq_r.meta.mcast));
      record = put(record, C_QUEUE, 32'(deq_r.queue_id));
      record = put(record, C_FLAGS, '0);
      record = put(record, C_COLOR, 32'(deq_r.meta.color));
      record = put(record, C_DIGEST_TYPE, '0);
      for (int i = 0; i < NUM_USER_META; i++) begin
        record = put(record, cont_idx_t'(W_BASE + USER_META_FIRST_W + i), deq_r.meta.user[i]);
      end
      record = put(record, C_ARRIVAL_LO, deq_r.meta.timestamp[31:0]);
      record = put(record, C_ARRIVAL_HI, 32'(deq_r.meta.timestamp[TS_W-1:32]));
      record = put(record, C_ENQ_TS_LO, deq_r.enq_timestamp[31:0]);
      record = put(record, C_ENQ_TS_HI, 32'(deq_r.enq_timestamp[TS_W-1:32]));
      record = put(record, C_ENQ_DEPTH, 32'(deq_r.enq_depth));
      record = put(record, C_DEQ_DEPTH, 32'(deq_r.deq_depth));
      record = put(record, C_RID, 32'(deq_r.rid));
      record = put(record, C_COPY, 32'(deq_r.copy));
      record = put(record, C_IN_PARSE_ERR, 32'(deq_r.meta.parse_err));
    end else begin
      record = put(record, C_IN_PORT, 32'(port_r));
    end
  end

  always_ff @(posedge i_clk) begin
    record_r <= record;
  end

  // reset and admission
  a_ingress_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !(o_hdr_ready || o_ctrl_req_ready))
  else $error("pzl_ingress_sva: transfer possible in reset");

  a_ingress_ready_rules :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_hdr_ready || ($past(
      i_rst_n
  ) && $past(
      i_init_done
  ) && $past(
      i_enable
  ) && credits_r != '0))
  else $error("pzl_ingress_sva: header ready after reset, before init, disabled or without credit");

  a_ingress_one_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(hdr_take && ctrl_take))
  else $error("pzl_ingress_sva: header and control slot in one clock");

  a_ingress_claim_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !claim_history_r[CLAIM_AHEAD-1] || kind_in == SLOT_IDLE)
  else $error("pzl_ingress_sva: slot taken in a clock claimed by a parser re-entry");

  a_ingress_gap_unclaimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owed_r || kind_in == SLOT_IDLE)
  else $error("pzl_ingress_sva: slot taken before the idle clock owed to a read-and-clear");

  a_ingress_gap_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      gap_owed_r == (owed_r && claim_history_r[CLAIM_AHEAD-1]))
  else $error("pzl_ingress_sva: owed idle clock %0d, model %0d", gap_owed_r, owed_r);

  // the clock behind a read-and-clear stays idle
  a_ingress_clear_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || !$past(
      ctrl_take && i_ctrl_req.ctrl.op == OP_READ_CLEAR
  ) || kind_in == SLOT_IDLE)
  else $error("pzl_ingress_sva: slot taken in the clock behind a read-and-clear");

  // every slot leaves once, in order, two clocks after it was taken
  a_ingress_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_parser_in.slot.kind == kind_r[INGRESS_LAT-1])
  else
    $error(
        "pzl_ingress_sva: slot %0d out, model %0d", o_parser_in.slot.kind, kind_r[INGRESS_LAT-1]
    );

  a_ingress_hdr_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kind_r[INGRESS_LAT-1] != SLOT_PKT || (o_parser_in.slice == data_r[INGRESS_LAT-1] &&
      o_parser_in.byte_count == byte_count_r[INGRESS_LAT-1] &&
      o_parser_in.slot.next_table == table_r[INGRESS_LAT-1]))
  else $error("pzl_ingress_sva: header fields changed on the way");

  a_ingress_ctrl_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(kind_r[INGRESS_LAT-1] inside {SLOT_CTRL, SLOT_FLIP}) ||
      (o_parser_in.slot.ctrl == ctrl_r[INGRESS_LAT-1] &&
      o_parser_in.slot.phv.data[CTRL_DATA_BITS-1:0] == data_r[INGRESS_LAT-1][CTRL_DATA_BITS-1:0]))
  else $error("pzl_ingress_sva: control slot changed on the way");

  // intrinsic containers of a packet slot, a bad header included
  a_ingress_record_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kind_r[INGRESS_LAT-1] != SLOT_PKT || o_parser_in.slot.phv.valid == record_r.valid)
  else $error("pzl_ingress_sva: container valid bits of a packet slot differ from the record");

  a_ingress_record_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kind_r[INGRESS_LAT-1] != SLOT_PKT || o_parser_in.slot.phv.data == record_r.data)
  else $error("pzl_ingress_sva: container data of a packet slot differ from the record");

  a_ingress_meter_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mtime_seen_r == meter_seen_r && mtime_r == meter_time_r)
  else $error("pzl_ingress_sva: meter time %0h, model %0h", mtime_r, meter_time_r);

  // credits
  a_ingress_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_credits == credits_r && !(hdr_take && credits_r == '0))
  else $error("pzl_ingress_sva: credits %0d, model %0d", o_credits, credits_r);

  a_ingress_credit_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || o_credit_overflow == $past(
      i_tm_credit && !hdr_take && credits_r == CREDIT_LIMIT
  ))
  else $error("pzl_ingress_sva: credit overflow flag wrong");

  // A waiting control request is taken in its second clock at the latest,
  // plus one clock for every clock a parser re-entry claimed or a read-and-clear
  // was owed meanwhile.
  a_ingress_ctrl_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      claimed_r <= wait_r && (wait_r == '1 || wait_r <= claimed_r + 1'b1))
  else $error("pzl_ingress_sva: control request waited %0d clocks, %0d claimed", wait_r, claimed_r);

  // the reserved clock after a waiting clock is lost only to a claim or an owed idle clock
  a_ingress_ctrl_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wait_r == '0 || ctrl_slot_r == !(claimed_before_r || owed_r))
  else $error("pzl_ingress_sva: waiting request not given the next clock");

endmodule

bind pzl_ingress pzl_ingress_sva #(.DIRECTION(DIRECTION)) u_sva (.*);
