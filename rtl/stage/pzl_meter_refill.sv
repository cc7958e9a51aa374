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

    // refill clock
    input logic [SCALED_W-1:0] i_scaled,
    input logic [  MANT_W-1:0] i_mant,
    input logic [ BURST_W-1:0] i_burst,
    input logic [ BYTES_W-1:0] i_bytes,

    // token loop clock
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

  localparam int unsigned REFILL_W = SCALED_W + MANT_W;

  logic [REFILL_W-1:0] refill;
  logic [ TOKEN_W-1:0] cap;
  logic [  NEED_W-1:0] need;

  assign refill = REFILL_W'(i_scaled) * REFILL_W'(i_mant);
  assign cap    = {i_burst, METER_TOKEN_FRAC'(0)};
  assign need   = {i_bytes, METER_TOKEN_FRAC'(0)};

  // terms that let the loop compare and add the tokens only once
  always_ff @(posedge i_clk) begin
    o_refill    <= refill[TOKEN_W-1:0];
    o_full      <= refill >= REFILL_W'(cap);
    o_room      <= cap - refill[TOKEN_W-1:0];
    o_covers    <= refill >= REFILL_W'(need);
    o_deficit   <= need - refill[NEED_W-1:0];
    o_surplus   <= refill[TOKEN_W-1:0] - TOKEN_W'(need);
    o_cap       <= cap;
    o_cap_lacks <= cap < TOKEN_W'(need);
    o_cap_left  <= cap - TOKEN_W'(need);
  end

endmodule
