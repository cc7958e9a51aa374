module pzl_key_xbar
  import pzl_phv_pkg::*;
#(
    parameter int unsigned KEY_BYTES = 16
) (
    input  logic                                       i_clk,
    input  logic [   PHV_BITS-1:0]                     i_phv_data,
    input  logic [  KEY_BYTES-1:0][PHV_BYTE_IDX_W-1:0] i_sel,
    input  logic [  KEY_BYTES-1:0]                     i_byte_en,
    output logic [KEY_BYTES*8-1:0]                     o_key
);

  // first clock picks a byte in every group, second picks the group
  localparam int unsigned GROUPS = 8;
  localparam int unsigned GROUP_BYTES = PHV_BYTES / GROUPS;
  localparam int unsigned LOW_W = $clog2(GROUP_BYTES);
  localparam int unsigned HIGH_W = PHV_BYTE_IDX_W - LOW_W;

  logic [GROUPS-1:0][GROUP_BYTES-1:0][7:0] groups;
  logic [KEY_BYTES-1:0][GROUPS-1:0][7:0] cand_r;
  logic [KEY_BYTES-1:0][HIGH_W-1:0] high_r;
  logic [KEY_BYTES-1:0] byte_en_r;
  logic [KEY_BYTES-1:0][7:0] key_r;

  assign groups = i_phv_data;

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < KEY_BYTES; j++) begin
      for (int g = 0; g < GROUPS; g++) begin
        cand_r[j][g] <= groups[g][i_sel[j][LOW_W-1:0]];
      end
      high_r[j]    <= i_sel[j][PHV_BYTE_IDX_W-1:LOW_W];
      byte_en_r[j] <= i_byte_en[j];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int j = 0; j < KEY_BYTES; j++) begin
      key_r[j] <= byte_en_r[j] ? cand_r[j][high_r[j]] : 8'd0;
    end
  end

  assign o_key = key_r;

endmodule
