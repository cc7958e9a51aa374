module pzl_fifo #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned PTR_W   = $clog2(DEPTH),
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic               o_valid,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // the head sits in the memory's read register, so a pop and the read of
  // the next entry happen in the same clock
  logic [  PTR_W-1:0] write_ptr_r;
  logic [  PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] unread_r;
  logic               head_valid_r;
  logic               read_en;

  assign read_en = (unread_r != '0) && (!head_valid_r || i_pop);

  pzl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (read_en),
      .i_raddr(read_ptr_r),
      .o_rdata(o_data),
      .i_we   (i_push),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      count_r      <= '0;
      unread_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= (32'(write_ptr_r) == DEPTH - 1) ? '0 : write_ptr_r + 1'b1;
      end
      if (read_en) begin
        read_ptr_r <= (32'(read_ptr_r) == DEPTH - 1) ? '0 : read_ptr_r + 1'b1;
      end
      count_r  <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      unread_r <= unread_r + COUNT_W'(i_push) - COUNT_W'(read_en);
      if (read_en) begin
        head_valid_r <= 1'b1;
      end else if (i_pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  assign o_full  = (32'(count_r) == DEPTH);
  assign o_valid = head_valid_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("pzl_fifo: push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid)
  else $error("pzl_fifo: pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH)
  else $error("pzl_fifo: count %0d above depth", count_r);

  a_unread_le_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unread_r + COUNT_W'(head_valid_r) == count_r)
  else $error("pzl_fifo: entry accounting broken");

  a_head_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_pop) |=> $stable(o_data))
  else $error("pzl_fifo: head changed before pop");
`endif

endmodule
