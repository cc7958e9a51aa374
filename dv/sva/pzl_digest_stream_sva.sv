module pzl_digest_stream_sva
  import pzl_pkg::*;
#(
    parameter int unsigned REC_BYTES = 80,
    parameter int unsigned BEAT_W    = 3
) (
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_valid,
    input logic [  REC_BYTES-1:0][7:0] i_record,
    input logic [     BEAT_W-1:0]      i_last_beat,
    input logic [            3:0]      i_tail,
    input logic                        o_pop,
    input logic                        o_done,
    input logic                        o_axis_tvalid,
    input logic                        i_axis_tready,
    input logic [AXIS_DATA_W-1:0]      o_axis_tdata,
    input logic [AXIS_KEEP_W-1:0]      o_axis_tkeep,
    input logic                        o_axis_tlast,
    input logic [     BEAT_W-1:0]      stream_beat_r
);

  localparam int unsigned BEATS = (REC_BYTES + AXIS_KEEP_W - 1) / AXIS_KEEP_W;
  localparam int unsigned PAD_BYTES = BEATS * AXIS_KEEP_W;

  // model: the next beat of the record at the input, and the beat owed at the output
  logic [     BEAT_W-1:0]      beat_r;
  logic                        owed_r;
  logic [AXIS_DATA_W-1:0]      owed_data_r;
  logic [AXIS_KEEP_W-1:0]      owed_keep_r;
  logic                        owed_last_r;
  logic                        take;
  logic                        last;
  logic [  PAD_BYTES-1:0][7:0] padded;
  logic [AXIS_KEEP_W-1:0]      keep;

  assign take   = i_valid && (!o_axis_tvalid || i_axis_tready);
  assign last   = beat_r == i_last_beat;
  assign padded = (PAD_BYTES * 8)'(i_record);

  always_comb begin
    for (int k = 0; k < AXIS_KEEP_W; k++) begin
      keep[k] = !last || (k <= 32'(i_tail));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r <= '0;
      owed_r <= 1'b0;
    end else begin
      if (take) begin
        beat_r <= last ? '0 : beat_r + 1'b1;
      end
      if (take) begin
        owed_r <= 1'b1;
      end else if (o_axis_tvalid && i_axis_tready) begin
        owed_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      owed_data_r <= padded[32'(beat_r)*AXIS_KEEP_W+:AXIS_KEEP_W];
      owed_keep_r <= keep;
      owed_last_r <= last;
    end
  end

  a_axis_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !o_axis_tvalid)
  else $error("pzl_digest_stream_sva: tvalid in reset");

  a_axis_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || !$past(
      o_axis_tvalid && !i_axis_tready
  ) || (o_axis_tvalid && o_axis_tdata == $past(
      o_axis_tdata
  ) && o_axis_tkeep == $past(
      o_axis_tkeep
  ) && o_axis_tlast == $past(
      o_axis_tlast
  )))
  else $error("pzl_digest_stream_sva: beat dropped or changed while tready was low");

  a_axis_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid == owed_r && (!o_axis_tvalid || (o_axis_tdata == owed_data_r &&
      o_axis_tkeep == owed_keep_r && o_axis_tlast == owed_last_r)))
  else $error("pzl_digest_stream_sva: beat differs from the record");

  a_stream_pop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pop == (take && last))
  else $error("pzl_digest_stream_sva: record popped other than after its last beat");

  a_stream_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done == (o_axis_tvalid && i_axis_tready && o_axis_tlast))
  else $error("pzl_digest_stream_sva: record end not reported exactly once");

  a_stream_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stream_beat_r == beat_r)
  else $error("pzl_digest_stream_sva: beat counter differs from the model");

endmodule

bind pzl_digest_stream pzl_digest_stream_sva #(
    .REC_BYTES(REC_BYTES),
    .BEAT_W   (BEAT_W)
) u_sva (
    .stream_beat_r(beat_r),
    .*
);
