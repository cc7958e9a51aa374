module pzl_fifo_sva #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic [  WIDTH-1:0] i_data,
    input logic               o_full,
    input logic               i_pop,
    input logic               o_valid,
    input logic [  WIDTH-1:0] o_data,
    input logic [COUNT_W-1:0] o_count
);

  // The proof follows one entry chosen by the solver. In simulation the next
  // push after the followed entry leaves is taken, so the entries are sampled.
  logic pick;
`ifdef FORMAL
  (* anyseq *) logic pick_any;
  assign pick = pick_any;
`else
  assign pick = 1'b1;
`endif

  // model: occupancy and the followed entry's place
  logic [COUNT_W-1:0] count_r;
  logic               followed_r;
  logic [  WIDTH-1:0] followed_data_r;
  logic [COUNT_W-1:0] ahead_r;
  logic               follow;
  logic               leaving;

  assign follow  = !followed_r && pick && i_push;
  assign leaving = followed_r && i_pop && (ahead_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      followed_r <= 1'b0;
      ahead_r    <= '0;
    end else begin
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      if (follow) begin
        followed_r <= 1'b1;
        ahead_r    <= count_r - COUNT_W'(i_pop);
      end else if (leaving) begin
        followed_r <= 1'b0;
      end else if (followed_r && i_pop) begin
        ahead_r <= ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (follow) begin
      followed_data_r <= i_data;
    end
  end

  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_count == count_r && o_full == (32'(count_r) == DEPTH))
  else $error("pzl_fifo_sva: count %0d, model %0d", o_count, count_r);

  a_fifo_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_valid || count_r != '0)
  else $error("pzl_fifo_sva: head valid in an empty FIFO");

  // an entry stored before the last edge and not popped at it is at the head
  a_fifo_head_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$past(
      i_rst_n
  ) || $past(
      count_r
  ) == COUNT_W'($past(
      i_pop
  )) || o_valid)
  else $error("pzl_fifo_sva: stored entry not presented at the head");

  a_fifo_followed_inside :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !followed_r || ahead_r < count_r)
  else $error("pzl_fifo_sva: followed entry lost");

  a_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !leaving || o_data == followed_data_r)
  else $error("pzl_fifo_sva: entry left out of order or changed");

endmodule

bind pzl_fifo pzl_fifo_sva #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_sva (.*);
