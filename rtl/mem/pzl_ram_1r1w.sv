module pzl_ram_1r1w #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned TILE_DEPTH = 128;
  localparam int unsigned TILE_WIDTH = 64;

`ifdef PZL_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ON && ((WIDTH * DEPTH) > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W+ROW_W-1:0] raddr_ext;
    logic [TILE_ADDR_W+ROW_W-1:0] waddr_ext;
    logic [            ROW_W-1:0] rrow;
    logic [            ROW_W-1:0] rrow_r;
    logic [            ROW_W-1:0] wrow;
    logic [            PAD_W-1:0] wdata_pad;
    logic [            PAD_W-1:0] rdata_row [1<<ROW_W];

    assign raddr_ext = (TILE_ADDR_W + ROW_W)'(i_raddr);
    assign waddr_ext = (TILE_ADDR_W + ROW_W)'(i_waddr);
    assign rrow      = (ROWS > 1) ? raddr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wrow      = (ROWS > 1) ? waddr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_W'(i_wdata);

    // remember the row read for the output select
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        rrow_r <= rrow;
      end
    end

    assign o_rdata = rdata_row[rrow_r][WIDTH-1:0];

    // rows past the last macro read as zero
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_spare_row
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ren;
      logic wen;

      assign ren = i_re && (32'(rrow) == r);
      assign wen = i_we && (32'(wrow) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (i_clk),
            .ren_in   (ren),
            .raddr_in (raddr_ext[TILE_ADDR_W-1:0]),
            .rdata_out(rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH]),
            .wclk     (i_clk),
            .wen_in   (wen),
            .waddr_in (waddr_ext[TILE_ADDR_W-1:0]),
            .wdata_in (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
            .wmask_in ('1)
        );
      end
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem_r[DEPTH];

    // a read of the address being written returns the old row
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
      end
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end
  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH))
  else $error("pzl_ram_1r1w: read address %0d out of range", i_raddr);
  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH))
  else $error("pzl_ram_1r1w: write address %0d out of range", i_waddr);
`endif

endmodule
