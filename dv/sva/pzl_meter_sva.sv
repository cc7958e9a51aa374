module pzl_meter_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS  = METER_ROWS,
    parameter int unsigned IDX_W = $clog2(ROWS)
) (
    input logic                   i_clk,
    input logic                   i_rst_n,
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
    input logic                   o_color_valid,
    input logic [            1:0] o_color,
    input logic [METER_ROW_W-1:0] o_ctrl_rdata
);

  localparam int unsigned LAT = 4;
  localparam int unsigned TOKEN_W = 40;
  localparam int unsigned RATE_W = 16;
  localparam int unsigned MANT_W = 12;
  localparam int unsigned ELAPSED_W = 24;
  localparam int unsigned WIDE_W = 64;

  // requests, delayed to the clock their result is shown
  logic       [LAT-1:0]                pkt_r;
  logic       [LAT-1:0]                write_r;
  logic       [LAT-1:0]                read_r;
  logic       [LAT-1:0]                clear_r;
  logic       [LAT-1:0][    IDX_W-1:0] row_r;
  logic       [LAT-1:0][     TS_W-1:0] now_r;
  logic       [LAT-1:0][PKT_LEN_W-1:0] bytes_r;
  logic       [LAT-1:0][          1:0] pre_r;
  meter_row_t [LAT-1:0]                wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r   <= '0;
      write_r <= '0;
      read_r  <= '0;
    end else begin
      pkt_r   <= {pkt_r[LAT-2:0], i_pkt};
      write_r <= {write_r[LAT-2:0], i_ctrl_write};
      read_r  <= {read_r[LAT-2:0], i_ctrl_read};
    end
    clear_r <= {clear_r[LAT-2:0], i_ctrl_clear};
    row_r   <= {row_r[LAT-2:0], i_pkt ? i_index : i_ctrl_row};
    now_r   <= {now_r[LAT-2:0], i_now};
    bytes_r <= {bytes_r[LAT-2:0], i_bytes};
    pre_r   <= {pre_r[LAT-2:0], i_pre_color};
    wdata_r <= {wdata_r[LAT-2:0], i_ctrl_wdata};
  end

  // Token update of one bucket: the bucket after its refill and cap, that less
  // the packet's bytes, and whether it lacks them. The formal job swaps the
  // refill product and the token arithmetic for a symbolic update of the rate,
  // burst, bytes and old tokens, and this function for its match.
  function automatic logic [2*TOKEN_W:0] bucket_of(
      input logic [TOKEN_W-1:0] tokens, input logic [ELAPSED_W-1:0] elapsed,
      input logic [RATE_W-1:0] rate, input logic [23:0] burst, input logic [PKT_LEN_W-1:0] bytes);
`ifdef PZL_METER_SYMBOLIC
    logic [TOKEN_W-1:0] refill;
    refill = TOKEN_W'({burst, rate[MANT_W-1:0]});
    bucket_of = {tokens[0] ^ (^bytes), tokens ^ refill, tokens ^ refill ^ TOKEN_W'(bytes)};
`else
    logic [ WIDE_W-1:0] sum;
    logic [TOKEN_W-1:0] cap;
    logic [TOKEN_W-1:0] need;
    logic [TOKEN_W-1:0] kept;
    cap = {burst, 16'd0};
    need = {10'd0, bytes, 16'd0};
    sum  = WIDE_W'(tokens) +
        ((WIDE_W'(elapsed) * WIDE_W'(rate[MANT_W-1:0])) << rate[RATE_W-1:MANT_W]);
    kept = (sum >= WIDE_W'(cap)) ? cap : sum[TOKEN_W-1:0];
    bucket_of = {kept < need, kept, kept - need};
`endif
  endfunction

  // In-order model of every row. A row is followed from its first control
  // write on, because the array starts from unknown contents.
  meter_row_t [     ROWS-1:0] model_r;
  logic       [     ROWS-1:0] known_r;
  logic       [    IDX_W-1:0] row;
  logic                       learnt;
  meter_row_t                 row_old;
  meter_row_t                 row_new;
  logic       [     TS_W-1:0] since;
  logic       [ELAPSED_W-1:0] elapsed;
  logic                       lacks_c;
  logic       [  TOKEN_W-1:0] kept_c;
  logic       [  TOKEN_W-1:0] spent_c;
  logic                       lacks_p;
  logic       [  TOKEN_W-1:0] kept_p;
  logic       [  TOKEN_W-1:0] spent_p;
  logic                       red;
  logic                       yellow;
  logic       [          1:0] color;

  assign row    = row_r[LAT-1];
  assign learnt = known_r[row];

  always_comb begin
    row_old = model_r[row];

    // refill and cap
    since   = now_r[LAT-1] - row_old.last;
    if (since[TS_W-1]) begin
      elapsed = '0;
    end else if (|since[TS_W-2:ELAPSED_W]) begin
      elapsed = '1;
    end else begin
      elapsed = since[ELAPSED_W-1:0];
    end
    {lacks_c, kept_c, spent_c} =
        bucket_of(row_old.tc, elapsed, row_old.cir, row_old.cbs, bytes_r[LAT-1]);
    {lacks_p, kept_p, spent_p} =
        bucket_of(row_old.tp, elapsed, row_old.pir, row_old.pbs, bytes_r[LAT-1]);

    // color
    red = (row_old.aware && pre_r[LAT-1][1]) || lacks_p;
    yellow = !red && ((row_old.aware && (pre_r[LAT-1] == 2'd1)) || lacks_c);
    color = red ? 2'd2 : (yellow ? 2'd1 : 2'd0);

    row_new = row_old;
    if (write_r[LAT-1]) begin
      row_new = wdata_r[LAT-1];
    end else if (read_r[LAT-1] && clear_r[LAT-1]) begin
      row_new = '0;
    end else if (pkt_r[LAT-1]) begin
      row_new.tc   = (red || yellow) ? kept_c : spent_c;
      row_new.tp   = red ? kept_p : spent_p;
      row_new.last = now_r[LAT-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (write_r[LAT-1]) begin
      known_r[row] <= 1'b1;
    end
    if (pkt_r[LAT-1] || read_r[LAT-1] || write_r[LAT-1]) begin
      model_r[row] <= row_new;
    end
  end

  a_meter_read_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(read_r[LAT-1] && learnt) || o_ctrl_rdata == model_r[row])
  else $error("pzl_meter_sva: row %0d read other than in slot order", row);

  a_meter_color_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pkt_r[LAT-1] && learnt) || (o_color_valid && o_color == color))
  else $error("pzl_meter_sva: row %0d colored other than in slot order", row);

endmodule

bind pzl_meter pzl_meter_sva #(.ROWS(ROWS)) u_sva (.*);
