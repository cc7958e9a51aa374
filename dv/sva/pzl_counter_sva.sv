module pzl_counter_sva
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS  = COUNTER_ROWS,
    parameter int unsigned IDX_W = $clog2(ROWS)
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_pkt,
    input logic [        IDX_W-1:0] i_index,
    input logic [    PKT_LEN_W-1:0] i_bytes,
    input logic                     i_ctrl_write,
    input logic                     i_ctrl_read,
    input logic                     i_ctrl_clear,
    input logic [        IDX_W-1:0] i_ctrl_row,
    input logic [COUNTER_ROW_W-1:0] i_ctrl_wdata,
    input logic [COUNTER_ROW_W-1:0] o_ctrl_rdata
);

  localparam int unsigned COUNT_W = COUNTER_ROW_W / 2;
  localparam int unsigned LAT = 2;

  // requests, delayed to the clock their old pair is shown
  logic [LAT-1:0]                    pkt_r;
  logic [LAT-1:0]                    write_r;
  logic [LAT-1:0]                    read_r;
  logic [LAT-1:0]                    clear_r;
  logic [LAT-1:0][        IDX_W-1:0] row_r;
  logic [LAT-1:0][    PKT_LEN_W-1:0] bytes_r;
  logic [LAT-1:0][COUNTER_ROW_W-1:0] wdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_r   <= '0;
      write_r <= '0;
      read_r  <= '0;
    end else begin
      pkt_r   <= {pkt_r[LAT-2:0], i_pkt};
      write_r <= {write_r[LAT-2:0], i_ctrl_write};
      read_r  <= {read_r[LAT-2:0], i_ctrl_read};
    end
    clear_r <= {clear_r[LAT-2:0], i_ctrl_clear};
    row_r   <= {row_r[LAT-2:0], i_pkt ? i_index : i_ctrl_row};
    bytes_r <= {bytes_r[LAT-2:0], i_bytes};
    wdata_r <= {wdata_r[LAT-2:0], i_ctrl_wdata};
  end

  // In-order model of every pair. A pair is learnt from its first read,
  // because the array starts from unknown contents.
  logic [         ROWS-1:0][COUNTER_ROW_W-1:0] model_r;
  logic [         ROWS-1:0]                    known_r;
  logic [        IDX_W-1:0]                    row;
  logic                                        reads;
  logic                                        access;
  logic                                        learnt;
  logic [COUNTER_ROW_W-1:0]                    pair_old;
  logic [COUNTER_ROW_W-1:0]                    pair_new;

  assign row    = row_r[LAT-1];
  assign reads  = pkt_r[LAT-1] || read_r[LAT-1];
  assign access = reads || write_r[LAT-1];
  assign learnt = known_r[row];

  always_comb begin
    pair_old = learnt ? model_r[row] : o_ctrl_rdata;
    pair_new = pair_old;
    if (write_r[LAT-1]) begin
      pair_new = wdata_r[LAT-1];
    end else if (read_r[LAT-1] && clear_r[LAT-1]) begin
      pair_new = '0;
    end else if (pkt_r[LAT-1]) begin
      pair_new[COUNT_W-1:0] = pair_old[COUNT_W-1:0] + 1'b1;
      pair_new[COUNTER_ROW_W-1:COUNT_W] = pair_old[COUNTER_ROW_W-1:COUNT_W] +
          COUNT_W'(bytes_r[LAT-1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r <= '0;
    end else if (reads || write_r[LAT-1]) begin
      known_r[row] <= 1'b1;
    end
    if (access) begin
      model_r[row] <= pair_new;
    end
  end

  a_counter_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(reads && learnt) || o_ctrl_rdata == model_r[row])
  else $error("pzl_counter_sva: pair %0d read other than in slot order", row);

endmodule

bind pzl_counter pzl_counter_sva #(.ROWS(ROWS)) u_sva (.*);
