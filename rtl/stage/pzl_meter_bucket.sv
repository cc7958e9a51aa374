module pzl_meter_bucket #(
    parameter int unsigned TOKEN_W = 40,
    parameter int unsigned NEED_W  = 30
) (
    input logic [TOKEN_W-1:0] i_tokens,
    input logic [TOKEN_W-1:0] i_refill,
    input logic               i_full,
    input logic [TOKEN_W-1:0] i_room,
    input logic               i_covers,
    input logic [ NEED_W-1:0] i_deficit,
    input logic [TOKEN_W-1:0] i_surplus,
    input logic [TOKEN_W-1:0] i_cap,
    input logic               i_cap_lacks,
    input logic [TOKEN_W-1:0] i_cap_left,

    output logic               o_lacks,
    output logic [TOKEN_W-1:0] o_kept,
    output logic [TOKEN_W-1:0] o_spent
);

  logic               capped;
  logic               sum_lacks;
  logic [TOKEN_W-1:0] sum;
  logic [TOKEN_W-1:0] sum_spent;

  // one compare or add each, in parallel
  assign capped    = i_full || (i_tokens >= i_room);
  assign sum_lacks = !i_covers && (i_tokens < TOKEN_W'(i_deficit));
  assign sum       = i_tokens + i_refill;
  assign sum_spent = i_tokens + i_surplus;

  assign o_lacks   = capped ? i_cap_lacks : sum_lacks;
  assign o_kept    = capped ? i_cap : sum;
  assign o_spent   = capped ? i_cap_left : sum_spent;

endmodule
