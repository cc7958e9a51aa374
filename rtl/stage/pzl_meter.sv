module pzl_meter
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter  int unsigned ROWS  = METER_ROWS,
    localparam int unsigned IDX_W = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // request, position 5
    input logic                   i_pkt,
    input logic [      IDX_W-1:0] i_index,
    input logic [       TS_W-1:0] i_now,
    input logic [  PKT_LEN_W-1:0] i_bytes,
    input logic [            1:0] i_pre_color,
    input logic                   i_ctrl_write,
    input logic                   i_ctrl_read,
    input logic                   i_ctrl_clear,
    input logic [      IDX_W-1:0] i_ctrl_row,
    input logic [METER_ROW_W-1:0] i_ctrl_wdata,

    // position 9
    output logic                   o_color_valid,
    output logic [            1:0] o_color,
    output logic [METER_ROW_W-1:0] o_ctrl_rdata,

    // the same a clock early, for the stage's output register
    output logic [            1:0] o_color_p8,
    output logic [METER_ROW_W-1:0] o_ctrl_rdata_p8
);

  localparam int unsigned BURST_W = 24;
  localparam int unsigned RATE_W = 16;
  localparam int unsigned TOKEN_W = BURST_W + METER_TOKEN_FRAC;
  localparam int unsigned NEED_W = PKT_LEN_W + METER_TOKEN_FRAC;
  localparam int unsigned ELAPSED_W = $clog2(METER_ELAPSED_MAX + 1);
  localparam int unsigned BUCKETS_W = 2 * TOKEN_W;
  localparam int unsigned MANT_W = 12;
  localparam int unsigned EXP_W = RATE_W - MANT_W;
  localparam int unsigned SCALED_W = ELAPSED_W + (1 << EXP_W) - 1;
  // slots ahead whose writes a read can miss, from position 6 to 9
  localparam int unsigned AHEAD = 4;

  // request decode
  logic             req_read;
  logic             req_writer;
  logic [IDX_W-1:0] req_row;

  assign req_read   = i_pkt || i_ctrl_read;
  assign req_writer = i_pkt || i_ctrl_write || i_ctrl_clear;
  assign req_row    = i_pkt ? i_index : i_ctrl_row;

  // slot flags, positions 6 to 9
  logic [9:6] pkt_r;
  logic       write_p6_r;
  logic [7:6] read_r;
  logic [8:6] clear_r;
  logic [9:6] writer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r      <= '0;
      write_p6_r <= 1'b0;
      read_r     <= '0;
      clear_r    <= '0;
      writer_r   <= '0;
    end else begin
      pkt_r      <= {pkt_r[8:6], i_pkt};
      write_p6_r <= i_ctrl_write;
      read_r     <= {read_r[6], req_read};
      clear_r    <= {clear_r[7:6], i_ctrl_clear};
      writer_r   <= {writer_r[8:6], req_writer};
    end
  end

  // slot data
  logic       [    IDX_W-1:0] index_r    [9:6];
  logic       [     TS_W-1:0] now_p6_r;
  logic       [PKT_LEN_W-1:0] bytes_r    [7:6];
  logic       [          1:0] pre_r      [8:6];
  meter_row_t                 wdata_p6_r;

  always_ff @(posedge i_clk) begin
    index_r[6] <= req_row;
    index_r[7] <= index_r[6];
    index_r[8] <= index_r[7];
    index_r[9] <= index_r[8];
    now_p6_r   <= i_now;
    bytes_r[6] <= i_bytes;
    bytes_r[7] <= bytes_r[6];
    pre_r[6]   <= i_pre_color;
    pre_r[7]   <= pre_r[6];
    pre_r[8]   <= pre_r[7];
    if (i_ctrl_write) begin
      wdata_p6_r <= i_ctrl_wdata;
    end
  end

  // slots ahead that write the same row, nearest first
  logic [AHEAD:1] ahead;
  logic [AHEAD:1] first;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int d = 1; d <= AHEAD; d++) begin
      ahead[d] = writer_r[5+d] && (index_r[5+d] == req_row);
      first[d] = ahead[d] && !seen;
      seen     = seen || ahead[d];
    end
  end

  // header select for position 6; a clear at position 7 or 8 still holds its old header
  logic [AHEAD:0] head_sel;
  logic [AHEAD:0] head_sel_p6_r;
  logic [AHEAD:1] ahead_p6_r;

  always_comb begin
    head_sel[0] = !(|ahead);
    head_sel[1] = first[1] && !clear_r[6];
    head_sel[2] = first[2] && !clear_r[7];
    head_sel[3] = first[3];
    head_sel[4] = first[4];
  end

  always_ff @(posedge i_clk) begin
    head_sel_p6_r <= head_sel;
    ahead_p6_r    <= ahead;
  end

  // ram, read at position 5 and written at position 9
  meter_row_t ram_rdata;
  meter_row_t row_p7_r;
  meter_row_t row_p8_r;
  meter_row_t row_p9_r;
  meter_row_t row_p10_r;

  pzl_ram_1r1w #(
      .WIDTH(METER_ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (req_read),
      .i_raddr(req_row),
      .o_rdata(ram_rdata),
      .i_we   (writer_r[9]),
      .i_waddr(index_r[9]),
      .i_wdata(row_p9_r)
  );

  // old header at position 6, from the ram or the nearest slot ahead
  meter_row_t old_p6;

  always_comb begin
    old_p6 = ({METER_ROW_W{head_sel_p6_r[0]}} & ram_rdata) |
        ({METER_ROW_W{head_sel_p6_r[1]}} & row_p7_r) |
        ({METER_ROW_W{head_sel_p6_r[2]}} & row_p8_r) |
        ({METER_ROW_W{head_sel_p6_r[3]}} & row_p9_r) |
        ({METER_ROW_W{head_sel_p6_r[4]}} & row_p10_r);
  end

  // elapsed meter time
  logic [     TS_W-1:0] since;
  logic [ELAPSED_W-1:0] elapsed;

  assign since = now_p6_r - old_p6.last;

  always_comb begin
    if (since[TS_W-1]) begin
      elapsed = '0;
    end else if (|since[TS_W-2:ELAPSED_W]) begin
      elapsed = ELAPSED_W'(METER_ELAPSED_MAX);
    end else begin
      elapsed = since[ELAPSED_W-1:0];
    end
  end

  // row as the slot leaves it, tokens of a packet still to come
  meter_row_t row_p6;

  always_comb begin
    row_p6    = old_p6;
    row_p6.tc = '0;
    row_p6.tp = '0;
    if (pkt_r[6]) begin
      row_p6.last = now_p6_r;
    end
    if (write_p6_r) begin
      row_p6 = wdata_p6_r;
    end
  end

  // Each rate's exponent is applied to the elapsed time here rather than to its
  // product, so the refill clock has the multiply and the subtracts only.
  logic [SCALED_W-1:0] scaled_c;
  logic [SCALED_W-1:0] scaled_p;
  logic [SCALED_W-1:0] scaled_c_p7_r;
  logic [SCALED_W-1:0] scaled_p_p7_r;

  assign scaled_c = SCALED_W'(elapsed) << row_p6.cir[RATE_W-1:MANT_W];
  assign scaled_p = SCALED_W'(elapsed) << row_p6.pir[RATE_W-1:MANT_W];

  // token base at position 6 from the two farthest slots or the ram; the two nearest
  // slots have no tokens yet and are taken at position 7
  logic [BUCKETS_W-1:0] base_p6;
  logic [BUCKETS_W-1:0] base_p7_r;
  logic [BUCKETS_W-1:0] ram_buckets;
  logic [BUCKETS_W-1:0] p9_buckets;
  logic [BUCKETS_W-1:0] p10_buckets;

  assign ram_buckets = {ram_rdata.tp, ram_rdata.tc};
  assign p9_buckets  = {row_p9_r.tp, row_p9_r.tc};
  assign p10_buckets = {row_p10_r.tp, row_p10_r.tc};

  always_comb begin
    if (ahead_p6_r[3]) begin
      base_p6 = p9_buckets;
    end else if (ahead_p6_r[4]) begin
      base_p6 = p10_buckets;
    end else begin
      base_p6 = ram_buckets;
    end
  end

  // token select for position 7
  logic loop_sel_p7_r;
  logic fixed_sel_p7_r;
  logic p9_sel_p7_r;
  logic base_sel_p7_r;

  always_ff @(posedge i_clk) begin
    row_p7_r       <= row_p6;
    scaled_c_p7_r  <= scaled_c;
    scaled_p_p7_r  <= scaled_p;
    base_p7_r      <= base_p6;
    loop_sel_p7_r  <= ahead_p6_r[1] && pkt_r[7];
    fixed_sel_p7_r <= ahead_p6_r[1] && !pkt_r[7];
    p9_sel_p7_r    <= !ahead_p6_r[1] && ahead_p6_r[2];
    base_sel_p7_r  <= !ahead_p6_r[1] && !ahead_p6_r[2];
  end

  // refill products and loop terms, position 7
  logic [TOKEN_W-1:0] refill_c;
  logic               full_c;
  logic [TOKEN_W-1:0] room_c;
  logic               covers_c;
  logic [ NEED_W-1:0] deficit_c;
  logic [TOKEN_W-1:0] surplus_c;
  logic [TOKEN_W-1:0] cap_c;
  logic               cap_lacks_c;
  logic [TOKEN_W-1:0] cap_left_c;
  logic [TOKEN_W-1:0] refill_p;
  logic               full_p;
  logic [TOKEN_W-1:0] room_p;
  logic               covers_p;
  logic [ NEED_W-1:0] deficit_p;
  logic [TOKEN_W-1:0] surplus_p;
  logic [TOKEN_W-1:0] cap_p;
  logic               cap_lacks_p;
  logic [TOKEN_W-1:0] cap_left_p;

  pzl_meter_refill #(
      .ELAPSED_W(ELAPSED_W),
      .BURST_W  (BURST_W),
      .BYTES_W  (PKT_LEN_W),
      .MANT_W   (MANT_W),
      .EXP_W    (EXP_W)
  ) u_refill_c (
      .i_clk      (i_clk),
      .i_scaled   (scaled_c_p7_r),
      .i_mant     (row_p7_r.cir[MANT_W-1:0]),
      .i_burst    (row_p7_r.cbs),
      .i_bytes    (bytes_r[7]),
      .o_refill   (refill_c),
      .o_full     (full_c),
      .o_room     (room_c),
      .o_covers   (covers_c),
      .o_deficit  (deficit_c),
      .o_surplus  (surplus_c),
      .o_cap      (cap_c),
      .o_cap_lacks(cap_lacks_c),
      .o_cap_left (cap_left_c)
  );

  pzl_meter_refill #(
      .ELAPSED_W(ELAPSED_W),
      .BURST_W  (BURST_W),
      .BYTES_W  (PKT_LEN_W),
      .MANT_W   (MANT_W),
      .EXP_W    (EXP_W)
  ) u_refill_p (
      .i_clk      (i_clk),
      .i_scaled   (scaled_p_p7_r),
      .i_mant     (row_p7_r.pir[MANT_W-1:0]),
      .i_burst    (row_p7_r.pbs),
      .i_bytes    (bytes_r[7]),
      .o_refill   (refill_p),
      .o_full     (full_p),
      .o_room     (room_p),
      .o_covers   (covers_p),
      .o_deficit  (deficit_p),
      .o_surplus  (surplus_p),
      .o_cap      (cap_p),
      .o_cap_lacks(cap_lacks_p),
      .o_cap_left (cap_left_p)
  );

  // old tokens, the slot just ahead taken from the loop itself
  logic [BUCKETS_W-1:0] loop_buckets;
  logic [BUCKETS_W-1:0] fixed_buckets;
  logic [BUCKETS_W-1:0] old_p7;
  logic [  TOKEN_W-1:0] tc_p8_r;
  logic [  TOKEN_W-1:0] tp_p8_r;

  assign fixed_buckets = {row_p8_r.tp, row_p8_r.tc};

  always_comb begin
    old_p7 = ({BUCKETS_W{loop_sel_p7_r}} & loop_buckets) |
        ({BUCKETS_W{fixed_sel_p7_r}} & fixed_buckets) |
        ({BUCKETS_W{p9_sel_p7_r}} & p9_buckets) |
        ({BUCKETS_W{base_sel_p7_r}} & base_p7_r);
  end

  always_ff @(posedge i_clk) begin
    row_p8_r           <= row_p7_r;
    {tp_p8_r, tc_p8_r} <= old_p7;
  end

  // token loop, position 8
  logic               lacks_c;
  logic [TOKEN_W-1:0] kept_c;
  logic [TOKEN_W-1:0] spent_c;
  logic               lacks_p;
  logic [TOKEN_W-1:0] kept_p;
  logic [TOKEN_W-1:0] spent_p;

  pzl_meter_bucket #(
      .TOKEN_W(TOKEN_W),
      .NEED_W (NEED_W)
  ) u_bucket_c (
      .i_tokens   (tc_p8_r),
      .i_refill   (refill_c),
      .i_full     (full_c),
      .i_room     (room_c),
      .i_covers   (covers_c),
      .i_deficit  (deficit_c),
      .i_surplus  (surplus_c),
      .i_cap      (cap_c),
      .i_cap_lacks(cap_lacks_c),
      .i_cap_left (cap_left_c),
      .o_lacks    (lacks_c),
      .o_kept     (kept_c),
      .o_spent    (spent_c)
  );

  pzl_meter_bucket #(
      .TOKEN_W(TOKEN_W),
      .NEED_W (NEED_W)
  ) u_bucket_p (
      .i_tokens   (tp_p8_r),
      .i_refill   (refill_p),
      .i_full     (full_p),
      .i_room     (room_p),
      .i_covers   (covers_p),
      .i_deficit  (deficit_p),
      .i_surplus  (surplus_p),
      .i_cap      (cap_p),
      .i_cap_lacks(cap_lacks_p),
      .i_cap_left (cap_left_p),
      .o_lacks    (lacks_p),
      .o_kept     (kept_p),
      .o_spent    (spent_p)
  );

  // color
  logic   pre_yellow;
  logic   pre_red;
  logic   red;
  logic   yellow;
  color_e color;

  assign pre_yellow = row_p8_r.aware && (pre_r[8] == 2'd1);
  assign pre_red    = row_p8_r.aware && pre_r[8][1];
  assign red        = pre_red || lacks_p;
  assign yellow     = !red && (pre_yellow || lacks_c);

  always_comb begin
    if (red) begin
      color = COLOR_RED;
    end else if (yellow) begin
      color = COLOR_YELLOW;
    end else begin
      color = COLOR_GREEN;
    end
  end

  assign loop_buckets[TOKEN_W-1:0]         = (red || yellow) ? kept_c : spent_c;
  assign loop_buckets[BUCKETS_W-1:TOKEN_W] = red ? kept_p : spent_p;

  // row written back at position 9
  meter_row_t row_p8;
  meter_row_t rdata_p8;
  color_e     color_p9_r;
  meter_row_t rdata_p9_r;

  always_comb begin
    row_p8 = row_p8_r;
    if (pkt_r[8]) begin
      {row_p8.tp, row_p8.tc} = loop_buckets;
    end
    if (clear_r[8]) begin
      row_p8 = '0;
    end
  end

  always_comb begin
    rdata_p8    = row_p8_r;
    rdata_p8.tc = tc_p8_r;
    rdata_p8.tp = tp_p8_r;
  end

  always_ff @(posedge i_clk) begin
    row_p9_r   <= row_p8;
    row_p10_r  <= row_p9_r;
    color_p9_r <= color;
    rdata_p9_r <= rdata_p8;
  end

  assign o_color_valid   = pkt_r[9];
  assign o_color         = color_p9_r;
  assign o_ctrl_rdata    = rdata_p9_r;
  assign o_color_p8      = color;
  assign o_ctrl_rdata_p8 = rdata_p8;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_pkt, i_ctrl_write, i_ctrl_read}
  ))
  else $error("pzl_meter: two requests in one clock");
  a_clear_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_clear |-> i_ctrl_read)
  else $error("pzl_meter: clear without read");
  a_header_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_read |-> $onehot0(head_sel))
  else $error("pzl_meter: header select not one-hot");
  a_token_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_r[7] |-> $onehot(
      {loop_sel_p7_r, fixed_sel_p7_r, p9_sel_p7_r, base_sel_p7_r}
  ))
  else $error("pzl_meter: token select not one-hot");
  a_race_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_read && writer_r[9] && (index_r[9] == req_row)) |=> !head_sel_p6_r[0])
  else $error("pzl_meter: a read that met the write of its row took the ram header");
  a_refill_terms :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_r[8] |-> ((full_c || ((refill_c < cap_c) && (room_c != '0))) &&
                    (full_p || ((refill_p < cap_p) && (room_p != '0))) &&
                    (covers_c || (deficit_c != '0)) && (covers_p || (deficit_p != '0))))
  else $error("pzl_meter: refill terms out of range");
  a_color_code :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_color_valid |-> (o_color != 2'd3))
  else $error("pzl_meter: color code 3");
  a_buckets_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pkt_r[9] |-> ((row_p9_r.tc <= {row_p9_r.cbs, METER_TOKEN_FRAC'(0)}) &&
                    (row_p9_r.tp <= {row_p9_r.pbs, METER_TOKEN_FRAC'(0)})))
  else $error("pzl_meter: bucket above its burst size after an update");
  a_known_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(writer_r[9]))
  else $error("pzl_meter: unknown write enable");
`endif

endmodule
