module pzl_csr_ring
  import pzl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // read side
    input  logic                   i_rd_req,
    input  logic [RING_ADDR_W-1:0] i_rd_addr,
    output logic                   o_rd_grant,
    output logic                   o_rd_done,

    // write side
    input  logic                   i_wr_req,
    input  logic [RING_ADDR_W-1:0] i_wr_addr,
    input  logic [           31:0] i_wr_data,
    output logic                   o_wr_grant,
    output logic                   o_wr_done,

    // result of the finished transaction
    output logic        o_ack,
    output logic [31:0] o_data,

    output ring_t o_ring,
    input  ring_t i_ring
);

  logic busy_r;
  logic owner_write_r;
  logic [RING_ADDR_W-1:0] addr_r;
  ring_t send_r;
  logic ret;

  // one transaction on the ring at a time, reads first
  assign o_rd_grant = i_rd_req & !busy_r;
  assign o_wr_grant = i_wr_req & !busy_r & !i_rd_req;
  assign ret        = busy_r & i_ring.valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r        <= 1'b0;
      owner_write_r <= 1'b0;
      addr_r        <= '0;
      send_r        <= '0;
    end else begin
      send_r <= '0;
      if (o_rd_grant) begin
        busy_r        <= 1'b1;
        owner_write_r <= 1'b0;
        send_r.valid  <= 1'b1;
        send_r.write  <= 1'b0;
        send_r.addr   <= i_rd_addr;
        addr_r        <= i_rd_addr;
      end else if (o_wr_grant) begin
        busy_r        <= 1'b1;
        owner_write_r <= 1'b1;
        send_r.valid  <= 1'b1;
        send_r.write  <= 1'b1;
        send_r.addr   <= i_wr_addr;
        addr_r        <= i_wr_addr;
        send_r.data   <= i_wr_data;
      end else if (ret) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_ring    = send_r;
  assign o_rd_done = ret & !owner_write_r;
  assign o_wr_done = ret & owner_write_r;
  assign o_ack     = i_ring.ack;
  assign o_data    = i_ring.data;

`ifndef SYNTHESIS
  // transactions on the ring
  logic [1:0] on_ring_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      on_ring_r <= '0;
    end else begin
      on_ring_r <= on_ring_r + 2'(o_ring.valid) - 2'(ret);
    end
  end

  a_one_transaction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) on_ring_r <= 2'd1)
  else $error("pzl_csr_ring: second transaction sent while one is on the ring");

  a_no_stray_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ring.valid |-> busy_r)
  else $error("pzl_csr_ring: ring returned a transaction that was not sent");

  a_return_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ret |-> (i_ring.write == owner_write_r) && (i_ring.addr == addr_r))
  else $error("pzl_csr_ring: returned transaction of the wrong kind");
`endif

endmodule
