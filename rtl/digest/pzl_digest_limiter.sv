module pzl_digest_limiter
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned RATE_W      = 24,
    parameter int unsigned BURST_W     = 16,
    parameter int unsigned RATE_RESET  = TOKEN_ONE,
    parameter int unsigned BURST_RESET = 16
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [ RATE_W-1:0] i_rate,
    input  logic [BURST_W-1:0] i_burst,
    input  logic               i_arrive,
    input  logic               i_room,
    output logic               o_accept,
    output logic               o_drop_token,
    output logic               o_drop_full
);

  localparam int unsigned TOKEN_W = 16;
  localparam int unsigned BUCKET_W = BURST_W + TOKEN_W;
  localparam int unsigned WIDE_W = BUCKET_W + 2;
  localparam logic [BUCKET_W-1:0] CAP_RESET = BUCKET_W'(BURST_RESET) << TOKEN_W;
  localparam logic signed [WIDE_W-1:0] LIMIT_RESET = WIDE_W'(CAP_RESET) - WIDE_W'(RATE_RESET);

  // settings, two clocks so that every path holds a single add
  logic        [BUCKET_W-1:0] cap_b_r;
  logic        [  RATE_W-1:0] rate_b_r;
  logic signed [  WIDE_W-1:0] limit_b_r;
  logic        [BUCKET_W-1:0] cap_r;
  logic        [  RATE_W-1:0] rate_r;
  logic signed [  WIDE_W-1:0] limit_keep_r;
  logic signed [  WIDE_W-1:0] limit_take_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_b_r      <= CAP_RESET;
      rate_b_r     <= RATE_W'(RATE_RESET);
      limit_b_r    <= LIMIT_RESET;
      cap_r        <= CAP_RESET;
      rate_r       <= RATE_W'(RATE_RESET);
      limit_keep_r <= LIMIT_RESET;
      limit_take_r <= LIMIT_RESET + WIDE_W'(TOKEN_ONE);
    end else begin
      cap_b_r      <= {i_burst, TOKEN_W'(0)};
      rate_b_r     <= i_rate;
      limit_b_r    <= $signed(WIDE_W'({i_burst, TOKEN_W'(0)})) - $signed(WIDE_W'(i_rate));
      cap_r        <= cap_b_r;
      rate_r       <= rate_b_r;
      limit_keep_r <= limit_b_r;
      limit_take_r <= limit_b_r + WIDE_W'(TOKEN_ONE);
    end
  end

  // bucket
  logic [BUCKET_W-1:0] bucket_r;
  logic [BUCKET_W-1:0] bucket_nxt;
  logic                has_token;
  logic [BUCKET_W-1:0] sum_keep;
  logic [BUCKET_W-1:0] sum_take;
  logic                over_keep;
  logic                over_take;

  assign has_token = (bucket_r[BUCKET_W-1:TOKEN_W] != '0);
  assign o_accept = i_arrive && has_token && i_room;
  assign o_drop_token = i_arrive && !has_token;
  assign o_drop_full = i_arrive && has_token && !i_room;

  // the cap compares run beside the adds against precomputed limits, and a
  // sum is used only when it is below the cap, so it needs no carry out
  assign sum_keep = bucket_r + BUCKET_W'(rate_r);
  assign sum_take = bucket_r + BUCKET_W'(rate_r) - BUCKET_W'(TOKEN_ONE);
  assign over_keep = $signed(WIDE_W'(bucket_r)) > limit_keep_r;
  assign over_take = $signed(WIDE_W'(bucket_r)) > limit_take_r;

  always_comb begin
    if (o_accept) begin
      bucket_nxt = over_take ? cap_r : sum_take;
    end else begin
      bucket_nxt = over_keep ? cap_r : sum_keep;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bucket_r <= '0;
    end else begin
      bucket_r <= bucket_nxt;
    end
  end

`ifndef SYNTHESIS
  a_bucket_capped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> (bucket_r <= $past(
      cap_r
  )))
  else $error("pzl_digest_limiter: bucket %0d above cap %0d", bucket_r, cap_r);

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_arrive |-> $onehot(
      {o_accept, o_drop_token, o_drop_full}
  ))
  else $error("pzl_digest_limiter: record without exactly one outcome");
`endif

endmodule
