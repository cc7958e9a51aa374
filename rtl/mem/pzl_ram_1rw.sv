module pzl_ram_1rw #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  // macro kinds
  localparam int unsigned KIND_2048X39 = 0;
  localparam int unsigned KIND_256X256 = 1;
  localparam int unsigned KIND_256X32 = 2;
  localparam int unsigned KIND_128X64 = 3;
  localparam int unsigned NUM_KINDS = 4;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      KIND_2048X39: return 2048;
      KIND_256X256: return 256;
      KIND_256X32:  return 256;
      KIND_128X64:  return 128;
      default:      return 1;
    endcase
  endfunction

  function automatic int unsigned kind_width(int unsigned kind);
    case (kind)
      KIND_2048X39: return 39;
      KIND_256X256: return 256;
      KIND_256X32:  return 32;
      KIND_128X64:  return 64;
      default:      return 1;
    endcase
  endfunction

  // macro footprint in 0.01 um2, from the LEF sizes
  function automatic int unsigned kind_area(int unsigned kind);
    case (kind)
      KIND_2048X39: return 338698;
      KIND_256X256: return 279300;
      KIND_256X32:  return 35112;
      KIND_128X64:  return 36115;
      default:      return 0;
    endcase
  endfunction

  function automatic int unsigned tiled_area(int unsigned kind);
    int unsigned rows;
    int unsigned cols;
    rows = (DEPTH + kind_depth(kind) - 1) / kind_depth(kind);
    cols = (WIDTH + kind_width(kind) - 1) / kind_width(kind);
    return rows * cols * kind_area(kind);
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best;
    best = 0;
    for (int unsigned kind = 1; kind < NUM_KINDS; kind++) begin
      if (tiled_area(kind) < tiled_area(best)) best = kind;
    end
    return best;
  endfunction

`ifdef PZL_RAM_MACROS
  localparam bit MACROS_ON = 1'b1;
`else
  localparam bit MACROS_ON = 1'b0;
`endif
  localparam bit USE_MACROS = MACROS_ON && ((WIDTH * DEPTH) > FLOP_MAX_BITS);

  if (USE_MACROS) begin : g_macro
    localparam int unsigned KIND = best_kind();
    localparam int unsigned TILE_DEPTH = kind_depth(KIND);
    localparam int unsigned TILE_WIDTH = kind_width(KIND);
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLS * TILE_WIDTH;

    logic [TILE_ADDR_W+ROW_W-1:0] addr_ext;
    logic [      TILE_ADDR_W-1:0] tile_addr;
    logic [            ROW_W-1:0] row;
    logic [            ROW_W-1:0] row_r;
    logic [            PAD_W-1:0] wdata_pad;
    logic [            PAD_W-1:0] rdata_row [1<<ROW_W];

    assign addr_ext  = (TILE_ADDR_W + ROW_W)'(i_addr);
    assign tile_addr = addr_ext[TILE_ADDR_W-1:0];
    assign row       = (ROWS > 1) ? addr_ext[TILE_ADDR_W+:ROW_W] : '0;
    assign wdata_pad = PAD_W'(i_wdata);

    // remember the row read for the output select
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        row_r <= row;
      end
    end

    assign o_rdata = rdata_row[row_r][WIDTH-1:0];

    // rows past the last macro read as zero
    for (genvar r = ROWS; r < (1 << ROW_W); r++) begin : g_spare_row
      assign rdata_row[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (32'(row) == r);

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          KIND_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          KIND_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          KIND_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
          default:
          begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wdata_pad[c*TILE_WIDTH+:TILE_WIDTH]),
                .rd_out (rdata_row[r][c*TILE_WIDTH+:TILE_WIDTH])
            );
          end
        endcase
      end
    end
  end else begin : g_flop
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH))
  else $error("pzl_ram_1rw: address %0d out of range", i_addr);
`endif

endmodule
