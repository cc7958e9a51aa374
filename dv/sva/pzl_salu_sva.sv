module pzl_salu_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = SALU_ROWS,
    parameter int unsigned ROW_IDX_W = $clog2(ROWS),
    parameter int unsigned CELL_W = 64,
    parameter int unsigned BYTE_IDX_W = $clog2(SALU_ROW_W / 8)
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
    input logic [ ROW_IDX_W-1:0] request_row,
    input logic [ ROW_IDX_W-1:0] loop_row,
    input logic [BYTE_IDX_W-1:0] loop_lo_byte,
    input logic [BYTE_IDX_W-1:0] loop_hi_byte,
    input logic                  loop_paired,
    input logic [    CELL_W-1:0] loop_mask,
    input logic [SALU_ROW_W-1:0] row_in,
    input logic [  2*CELL_W-1:0] cells,
    input logic [SALU_ROW_W-1:0] row_write
);

  // cell at a byte offset of the row, wrapping past its end
  function automatic logic [CELL_W-1:0] cell_at(input logic [SALU_ROW_W-1:0] row,
                                                input logic [BYTE_IDX_W-1:0] offset,
                                                input logic [CELL_W-1:0] mask);
    logic [2*SALU_ROW_W-1:0] twice;
    twice = {row, row} >> (8 * offset);
    return twice[CELL_W-1:0] & mask;
  endfunction

  // requests in slot order at position 6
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

  // The loop's row and cells are taken at position 6 and compared a clock
  // later, when the slot ahead has reached the model.
  logic [ ROW_IDX_W-1:0] row_q;
  logic                  pkt_q;
  logic                  write_q;
  logic                  read_q;
  logic                  clear_q;
  logic                  row_match_q;
  logic [SALU_ROW_W-1:0] wdata_q;
  logic [SALU_ROW_W-1:0] row_in_q;
  logic [  2*CELL_W-1:0] cells_q;
  logic [BYTE_IDX_W-1:0] lo_byte_q;
  logic [BYTE_IDX_W-1:0] hi_byte_q;
  logic                  paired_q;
  logic [    CELL_W-1:0] mask_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_q   <= 1'b0;
      write_q <= 1'b0;
      read_q  <= 1'b0;
    end else begin
      pkt_q   <= pkt_r;
      write_q <= write_r;
      read_q  <= read_r;
    end
    row_q       <= row_r;
    clear_q     <= clear_r;
    row_match_q <= loop_row == row_r;
    wdata_q     <= wdata_r;
    row_in_q    <= row_in;
    cells_q     <= cells;
    lo_byte_q   <= loop_lo_byte;
    hi_byte_q   <= loop_hi_byte;
    paired_q    <= loop_paired;
    mask_q      <= loop_mask;
  end

  // In-order model of every row. A row is learnt from its first access,
  // because the array starts from unknown contents.
  logic [      ROWS-1:0][SALU_ROW_W-1:0] model_r;
  logic [      ROWS-1:0]                 known_r;
  logic                                  access;
  logic [SALU_ROW_W-1:0]                 row_old;
  logic [SALU_ROW_W-1:0]                 row_next;
  logic [  2*CELL_W-1:0]                 cells_old;
  logic [SALU_ROW_W-1:0]                 unit_field;

  assign access = pkt_q || write_q || read_q;
  assign row_old = known_r[row_q] ? model_r[row_q] : row_in_q;

  // a single cell has no hi, which reads as zero
  assign cells_old = {
    paired_q ? cell_at(row_old, hi_byte_q, mask_q) : CELL_W'(0), cell_at(row_old, lo_byte_q, mask_q)
  };
  assign unit_field = (SALU_ROW_W'(mask_q) << (8 * lo_byte_q)) |
      (paired_q ? SALU_ROW_W'(mask_q) << (8 * hi_byte_q) : '0);

  always_comb begin
    row_next = row_old;
    if (write_q) begin
      row_next = wdata_q;
    end else if (read_q && clear_q) begin
      row_next = '0;
    end else if (pkt_q) begin
      row_next = row_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (access) begin
      known_r[row_q] <= 1'b1;
    end
    if (access) begin
      model_r[row_q] <= row_next;
    end
  end

  // a control write replaces the row, so its loop input is not read
  a_salu_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !access || (row_match_q && (write_q || row_in_q == row_old)))
  else
    $error("pzl_salu_sva: row %0d entered the loop with a value other than in slot order", row_q);

  a_salu_cells :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pkt_q || cells_q == cells_old)
  else $error("pzl_salu_sva: cells of row %0d taken other than in slot order", row_q);

  a_salu_unit_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !pkt_q || (row_write & ~unit_field) == (row_old & ~unit_field))
  else $error("pzl_salu_sva: packet changed row %0d outside its cells", row_q);

  a_salu_replace :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_q || (read_q && clear_q)) || row_write == row_next)
  else $error("pzl_salu_sva: control write or clear of row %0d not applied whole", row_q);

  a_salu_ctrl_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_q || o_ctrl_rdata == row_old)
  else $error("pzl_salu_sva: control read returned other than the row in slot order");

endmodule

bind pzl_salu pzl_salu_sva #(
    .ROWS(ROWS)
) u_sva (
    .request_row (req_p5.row),
    .loop_row    (req_p6_r.row),
    .loop_lo_byte(req_p6_r.lo_byte),
    .loop_hi_byte(req_p6_r.hi_byte),
    .loop_paired (req_p6_r.paired),
    .loop_mask   (req_p6_r.cell_mask),
    .*
);
