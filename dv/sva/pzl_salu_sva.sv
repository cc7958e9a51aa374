module pzl_salu_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = SALU_ROWS,
    parameter int unsigned ROW_IDX_W = $clog2(ROWS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_pkt,
    input logic                  i_ctrl_write,
    input logic                  i_ctrl_read,
    input logic                  i_ctrl_clear,
    input logic [ ROW_IDX_W-1:0] i_ctrl_row,
    input logic [SALU_ROW_W-1:0] i_ctrl_wdata,
    input logic [SALU_ROW_W-1:0] o_ctrl_rdata,
    input logic [ ROW_IDX_W-1:0] loop_row,
    input logic [ ROW_IDX_W-1:0] request_row,
    input logic [SALU_ROW_W-1:0] row_in,
    input logic [SALU_ROW_W-1:0] row_new
);

  localparam int unsigned LAT = 2;

  // requests in slot order, one clock after they enter
  logic [ ROW_IDX_W-1:0] row_r;
  logic                  pkt_r;
  logic                  write_r;
  logic                  read_r;
  logic                  clear_r;
  logic [SALU_ROW_W-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r   <= 1'b0;
      write_r <= 1'b0;
      read_r  <= 1'b0;
    end else begin
      pkt_r   <= i_pkt;
      write_r <= i_ctrl_write;
      read_r  <= i_ctrl_read;
    end
    row_r   <= i_pkt ? request_row : i_ctrl_row;
    clear_r <= i_ctrl_clear;
    wdata_r <= i_ctrl_wdata;
  end

  // In-order model of every row. A row is learnt from its first access,
  // because the array starts from unknown contents.
  logic [      ROWS-1:0][SALU_ROW_W-1:0] model_r;
  logic [      ROWS-1:0]                 known_r;
  logic                                  access;
  logic                                  learnt;
  logic [SALU_ROW_W-1:0]                 row_old;
  logic [SALU_ROW_W-1:0]                 row_next;

  assign access  = pkt_r || write_r || read_r;
  assign learnt  = known_r[row_r];
  assign row_old = learnt ? model_r[row_r] : row_in;

  always_comb begin
    row_next = row_old;
    if (write_r) begin
      row_next = wdata_r;
    end else if (read_r && clear_r) begin
      row_next = '0;
    end else if (pkt_r) begin
      row_next = row_new;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (access) begin
      known_r[row_r] <= 1'b1;
    end
    if (access) begin
      model_r[row_r] <= row_next;
    end
  end

  // read data one clock later
  logic                  read_d_r;
  logic [SALU_ROW_W-1:0] read_expect_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_d_r <= 1'b0;
    end else begin
      read_d_r <= read_r;
    end
    read_expect_r <= row_old;
  end

  // a control write replaces the row, so its loop input is not read
  a_salu_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !access || (loop_row == row_r && (write_r || row_in == row_old)))
  else
    $error("pzl_salu_sva: row %0d entered the loop with a value other than in slot order", row_r);

  a_salu_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_r || (read_r && clear_r)) || row_new == row_next)
  else $error("pzl_salu_sva: control write or clear of row %0d not applied whole", row_r);

  a_salu_ctrl_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_d_r || o_ctrl_rdata == read_expect_r)
  else $error("pzl_salu_sva: control read returned other than the row in slot order");

endmodule

bind pzl_salu pzl_salu_sva #(
    .ROWS(ROWS)
) u_sva (
    .request_row(req_p5.row),
    .loop_row   (req_p6_r.row),
    .*
);
