// Formal stand-in for the token update, paired with the refill stand-in.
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

  assign o_lacks = i_tokens[0] ^ i_covers;
  assign o_kept  = i_tokens ^ i_refill;
  assign o_spent = i_tokens ^ i_surplus;

endmodule
