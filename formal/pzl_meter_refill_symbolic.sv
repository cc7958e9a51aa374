// Formal stand-in for the refill terms. The refill is a symbolic function of the
// rate mantissa and burst in place of the product of the elapsed time, and the
// checker matches it under PZL_METER_SYMBOLIC.
module pzl_meter_refill
  import pzl_cfg_pkg::*;
#(
    parameter  int unsigned ELAPSED_W = 24,
    parameter  int unsigned BURST_W   = 24,
    parameter  int unsigned BYTES_W   = 14,
    parameter  int unsigned MANT_W    = 12,
    parameter  int unsigned EXP_W     = 4,
    localparam int unsigned SCALED_W  = ELAPSED_W + (1 << EXP_W) - 1,
    localparam int unsigned TOKEN_W   = BURST_W + METER_TOKEN_FRAC,
    localparam int unsigned NEED_W    = BYTES_W + METER_TOKEN_FRAC
) (
    input logic i_clk,

    input logic [SCALED_W-1:0] i_scaled,
    input logic [  MANT_W-1:0] i_mant,
    input logic [ BURST_W-1:0] i_burst,
    input logic [ BYTES_W-1:0] i_bytes,

    output logic [TOKEN_W-1:0] o_refill,
    output logic               o_full,
    output logic [TOKEN_W-1:0] o_room,
    output logic               o_covers,
    output logic [ NEED_W-1:0] o_deficit,
    output logic [TOKEN_W-1:0] o_surplus,
    output logic [TOKEN_W-1:0] o_cap,
    output logic               o_cap_lacks,
    output logic [TOKEN_W-1:0] o_cap_left
);

  logic [TOKEN_W-1:0] refill;

  assign refill = TOKEN_W'({i_burst, i_mant});

  always_ff @(posedge i_clk) begin
    o_refill    <= refill;
    o_full      <= 1'b0;
    o_room      <= '0;
    o_covers    <= ^i_bytes;
    o_deficit   <= '0;
    o_surplus   <= refill ^ TOKEN_W'(i_bytes);
    o_cap       <= '0;
    o_cap_lacks <= 1'b0;
    o_cap_left  <= '0;
  end

endmodule
