module pzl_clear_defer #(
    parameter int unsigned ROW_W = 11
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_read,
    input  logic [ROW_W-1:0] i_read_row,
    input  logic             i_clear,
    input  logic             i_write,
    input  logic [ROW_W-1:0] i_write_row,
    input  logic             i_hold,
    output logic             o_drain,
    output logic [ROW_W-1:0] o_drain_row,
    output logic             o_zero
);

  // A read-and-clear takes the port for its read, so its zero write waits for
  // the next clock that leaves the port free, and reads of that row return zero
  // until then. i_hold keeps that clock back while the shared write data is taken.
  logic             pending_r;
  logic [ROW_W-1:0] row_r;
  logic             zero_r;

  assign o_drain     = pending_r && !i_read && !i_write && !i_hold;
  assign o_drain_row = row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      row_r     <= '0;
      zero_r    <= 1'b0;
    end else begin
      zero_r <= i_read && pending_r && (row_r == i_read_row);
      if (i_read && i_clear) begin
        pending_r <= 1'b1;
        row_r     <= i_read_row;
      end else if (o_drain) begin
        pending_r <= 1'b0;
      end else if (i_write && pending_r && (row_r == i_write_row)) begin
        pending_r <= 1'b0;
      end
    end
  end

  assign o_zero = zero_r;

`ifndef SYNTHESIS
  a_one_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_read && i_clear && pending_r) |-> (row_r == i_read_row))
  else $error("pzl_clear_defer: second read-and-clear before the first was written");
  a_port_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_read && i_write))
  else $error("pzl_clear_defer: read and write in one clock");
`endif

endmodule
