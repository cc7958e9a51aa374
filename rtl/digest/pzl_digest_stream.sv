module pzl_digest_stream
  import pzl_pkg::*;
#(
    parameter int unsigned REC_BYTES = 80,
    parameter int unsigned BEAT_W    = 3
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic [  REC_BYTES-1:0][7:0] i_record,
    input  logic [     BEAT_W-1:0]      i_last_beat,
    input  logic [            3:0]      i_tail,
    output logic                        o_pop,
    output logic                        o_done,
    output logic                        o_axis_tvalid,
    input  logic                        i_axis_tready,
    output logic [AXIS_DATA_W-1:0]      o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0]      o_axis_tkeep,
    output logic                        o_axis_tlast
);

  localparam int unsigned BEATS = (REC_BYTES + AXIS_KEEP_W - 1) / AXIS_KEEP_W;

  logic [     BEAT_W-1:0] beat_r;
  logic                   load;
  logic                   tvalid_r;
  logic                   last;
  logic [AXIS_DATA_W-1:0] beat_data;
  logic [AXIS_KEEP_W-1:0] tail_keep;

  // the output register takes a beat when empty or being taken
  assign load   = !tvalid_r || i_axis_tready;
  assign last   = (beat_r == i_last_beat);
  assign o_pop  = load && i_valid && last;
  assign o_done = o_axis_tvalid && i_axis_tready && o_axis_tlast;

  always_comb begin
    beat_data = '0;
    for (int b = 0; b < BEATS; b++) begin
      if (beat_r == BEAT_W'(b)) begin
        for (int k = 0; k < AXIS_KEEP_W; k++) begin
          if (AXIS_KEEP_W * b + k < REC_BYTES) begin
            beat_data[8*k+:8] = i_record[AXIS_KEEP_W*b+k];
          end
        end
      end
    end
  end

  always_comb begin
    for (int k = 0; k < AXIS_KEEP_W; k++) begin
      tail_keep[k] = (4'(k) <= i_tail);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r   <= '0;
      tvalid_r <= 1'b0;
    end else if (load) begin
      tvalid_r <= i_valid;
      if (i_valid) begin
        beat_r <= last ? '0 : beat_r + 1'b1;
      end
    end
  end

  // no transfer is offered while the block is in reset
  assign o_axis_tvalid = tvalid_r & i_rst_n;

  always_ff @(posedge i_clk) begin
    if (load && i_valid) begin
      o_axis_tdata <= beat_data;
      o_axis_tkeep <= last ? tail_keep : '1;
      o_axis_tlast <= last;
    end
  end

`ifndef SYNTHESIS
  a_axis_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_axis_tvalid && !i_axis_tready) |=> (o_axis_tvalid && $stable(
      o_axis_tdata
  ) && $stable(
      o_axis_tkeep
  ) && $stable(
      o_axis_tlast
  )))
  else $error("pzl_digest_stream: beat changed while stalled");

  a_keep_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axis_tvalid |-> (o_axis_tkeep[0] && ((o_axis_tkeep & (o_axis_tkeep + 1'b1)) == '0)
      && (o_axis_tlast || (&o_axis_tkeep))))
  else $error("pzl_digest_stream: tkeep %h not a low run", o_axis_tkeep);

  a_beat_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> (32'(i_last_beat) < BEATS) && (beat_r <= i_last_beat))
  else $error("pzl_digest_stream: beat %0d past record end %0d", beat_r, i_last_beat);
`endif

endmodule
