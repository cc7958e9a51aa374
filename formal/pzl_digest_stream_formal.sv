module pzl_digest_stream_formal
  import pzl_pkg::*;
#(
    parameter int unsigned REC_BYTES = 40,
    parameter int unsigned BEAT_W    = 2
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_valid,
    input logic [REC_BYTES-1:0][7:0] i_record,
    input logic [   BEAT_W-1:0]      i_last_beat,
    input logic [          3:0]      i_tail,
    input logic                      i_axis_tready
);

  localparam int unsigned BEATS = (REC_BYTES + AXIS_KEEP_W - 1) / AXIS_KEEP_W;

  logic                   o_pop;
  logic                   o_done;
  logic                   o_axis_tvalid;
  logic [AXIS_DATA_W-1:0] o_axis_tdata;
  logic [AXIS_KEEP_W-1:0] o_axis_tkeep;
  logic                   o_axis_tlast;

  pzl_digest_stream #(
      .REC_BYTES(REC_BYTES),
      .BEAT_W   (BEAT_W)
  ) u_dut (
      .*
  );

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (32'(i_last_beat) < BEATS);
  end

  // the FIFO head stays until it is popped
  always_ff @(posedge i_clk) begin
    if (!first_r && $past(i_rst_n) && i_rst_n && $past(i_valid && !o_pop)) begin
      assume (i_valid && i_record == $past(i_record) && i_last_beat == $past(i_last_beat) &&
              i_tail == $past(i_tail));
    end
  end

endmodule
