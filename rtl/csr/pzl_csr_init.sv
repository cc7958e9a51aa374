module pzl_csr_init
  import pzl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    output logic                   o_valid,
    output logic [CTRL_ADDR_W-1:0] o_row,
    input  logic                   i_take,
    output logic                   o_done
);

  localparam int unsigned ROW_W = $clog2(INIT_ROWS);
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(INIT_ROWS - 1);

  logic [ROW_W-1:0] row_r;
  logic             done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r  <= '0;
      done_r <= 1'b0;
    end else if (i_take && !done_r) begin
      row_r <= row_r + 1'b1;
      if (row_r == LAST_ROW) begin
        done_r <= 1'b1;
      end
    end
  end

  assign o_valid = !done_r;
  assign o_row   = CTRL_ADDR_W'(row_r);
  assign o_done  = done_r;

`ifndef SYNTHESIS
  a_take_while_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_valid)
  else $error("pzl_csr_init: init slot taken after initialization");
`endif

endmodule
