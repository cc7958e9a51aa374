module pzl_counter
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter  int unsigned ROWS  = COUNTER_ROWS,
    localparam int unsigned IDX_W = $clog2(ROWS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // request, position 5
    input logic                     i_pkt,
    input logic [        IDX_W-1:0] i_index,
    input logic [    PKT_LEN_W-1:0] i_bytes,
    input logic                     i_ctrl_write,
    input logic                     i_ctrl_read,
    input logic                     i_ctrl_clear,
    input logic [        IDX_W-1:0] i_ctrl_row,
    input logic [COUNTER_ROW_W-1:0] i_ctrl_wdata,

    // position 7
    output logic [COUNTER_ROW_W-1:0] o_ctrl_rdata
);

  localparam int unsigned COUNT_W = COUNTER_ROW_W / 2;

  typedef struct packed {
    logic [COUNT_W-1:0] bytes;
    logic [COUNT_W-1:0] packets;
  } pair_t;

  // sources of the old pair at position 6, nearest slot first
  localparam int unsigned SRC_SUM = 0;
  localparam int unsigned SRC_STATIC = 1;
  localparam int unsigned SRC_P8 = 2;
  localparam int unsigned SRC_P9 = 3;
  localparam int unsigned SRC_RAM = 4;
  localparam int unsigned SOURCES = 5;

  // request decode
  logic             req_read;
  logic             req_writer;
  logic [IDX_W-1:0] req_row;

  assign req_read   = i_pkt || i_ctrl_read;
  assign req_writer = i_pkt || i_ctrl_write || i_ctrl_clear;
  assign req_row    = i_pkt ? i_index : i_ctrl_row;

  // slot registers, flags under reset
  logic                  pkt_p6_r;
  logic                  write_p6_r;
  logic                  writer_p6_r;
  logic                  pkt_p7_r;
  logic                  writer_p7_r;
  logic                  writer_p8_r;
  logic  [    IDX_W-1:0] row_p6_r;
  logic  [    IDX_W-1:0] row_p7_r;
  logic  [    IDX_W-1:0] row_p8_r;
  logic  [PKT_LEN_W-1:0] bytes_p6_r;
  logic  [PKT_LEN_W-1:0] bytes_p7_r;
  pair_t                 wdata_p6_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_p6_r    <= 1'b0;
      write_p6_r  <= 1'b0;
      writer_p6_r <= 1'b0;
      pkt_p7_r    <= 1'b0;
      writer_p7_r <= 1'b0;
      writer_p8_r <= 1'b0;
    end else begin
      pkt_p6_r    <= i_pkt;
      write_p6_r  <= i_ctrl_write;
      writer_p6_r <= req_writer;
      pkt_p7_r    <= pkt_p6_r;
      writer_p7_r <= writer_p6_r;
      writer_p8_r <= writer_p7_r;
    end
  end

  always_ff @(posedge i_clk) begin
    row_p6_r   <= req_row;
    row_p7_r   <= row_p6_r;
    row_p8_r   <= row_p7_r;
    bytes_p6_r <= i_bytes;
    bytes_p7_r <= bytes_p6_r;
    if (i_ctrl_write) begin
      wdata_p6_r <= i_ctrl_wdata;
    end
  end

  // source select, decided at the request from the slots ahead
  logic [        3:1] ahead;
  logic [SOURCES-1:0] source;
  logic [SOURCES-1:0] source_p6_r;

  assign ahead[1] = writer_p6_r && (row_p6_r == req_row);
  assign ahead[2] = writer_p7_r && (row_p7_r == req_row);
  assign ahead[3] = writer_p8_r && (row_p8_r == req_row);

  always_comb begin
    source             = '0;
    source[SRC_SUM]    = ahead[1] && pkt_p6_r;
    source[SRC_STATIC] = ahead[1] && !pkt_p6_r;
    source[SRC_P8]     = !ahead[1] && ahead[2];
    source[SRC_P9]     = !ahead[1] && !ahead[2] && ahead[3];
    source[SRC_RAM]    = !(|ahead);
  end

  always_ff @(posedge i_clk) begin
    source_p6_r <= source;
  end

  // ram, read at position 5 and written at position 8
  pair_t ram_rdata;
  pair_t new_p8_r;

  pzl_ram_1r1w #(
      .WIDTH(COUNTER_ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (req_read),
      .i_raddr(req_row),
      .o_rdata(ram_rdata),
      .i_we   (writer_p8_r),
      .i_waddr(row_p8_r),
      .i_wdata(new_p8_r)
  );

  // old pair, forwarded from the three slots whose writes the read missed
  pair_t sum_p7;
  pair_t static_p7_r;
  pair_t new_p9_r;
  pair_t old_p6;
  pair_t old_p7_r;

  always_comb begin
    old_p6 = ({COUNTER_ROW_W{source_p6_r[SRC_SUM]}} & sum_p7) |
        ({COUNTER_ROW_W{source_p6_r[SRC_STATIC]}} & static_p7_r) |
        ({COUNTER_ROW_W{source_p6_r[SRC_P8]}} & new_p8_r) |
        ({COUNTER_ROW_W{source_p6_r[SRC_P9]}} & new_p9_r) |
        ({COUNTER_ROW_W{source_p6_r[SRC_RAM]}} & ram_rdata);
  end

  // a write replaces the pair and a clear leaves zero
  always_ff @(posedge i_clk) begin
    old_p7_r    <= old_p6;
    static_p7_r <= write_p6_r ? wdata_p6_r : '0;
  end

  // update, the only add in the loop
  assign sum_p7.packets = old_p7_r.packets + COUNT_W'(1);
  assign sum_p7.bytes   = old_p7_r.bytes + COUNT_W'(bytes_p7_r);

  always_ff @(posedge i_clk) begin
    new_p8_r <= pkt_p7_r ? sum_p7 : static_p7_r;
    new_p9_r <= new_p8_r;
  end

  assign o_ctrl_rdata = old_p7_r;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_pkt, i_ctrl_write, i_ctrl_read}
  ))
  else $error("pzl_counter: two requests in one clock");
  a_clear_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_clear |-> i_ctrl_read)
  else $error("pzl_counter: clear without read");
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_read |-> $onehot(source))
  else $error("pzl_counter: forwarding select not one-hot");
  a_race_forwarded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_read && writer_p8_r && (row_p8_r == req_row)) |=> !source_p6_r[SRC_RAM])
  else $error("pzl_counter: a read that met the write of its row took the ram data");
  a_known_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(writer_p8_r))
  else $error("pzl_counter: unknown write enable");
`endif

endmodule
