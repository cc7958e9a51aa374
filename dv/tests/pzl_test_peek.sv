// The testbench cannot name signals inside a separately built block, so in a Verilator build
// each stateful RAM keeps a copy of its rows on the C side for the end-of-test comparison.
// The copy is taken in full at time 0 and then row by row after each write. The simulator
// reads the rows by name and never compiles this file.
module pzl_test_peek #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr
);

  localparam int unsigned COPY_W = 256;

  import "DPI-C" function int pzl_peek_unit(
    input int stage,
    input int unit,
    input int rows
  );
  import "DPI-C" function int pzl_peek_put(
    input int              stage,
    input int              unit,
    input int              row,
    input bit [COPY_W-1:0] value
  );

  localparam string UNIT_NAMES[4] = '{".u_salu0.", ".u_salu1.", ".u_counter.", ".u_meter."};

  int                stage = -1;
  int                unit = -1;
  logic              copy_pending = 1'b0;
  logic [ADDR_W-1:0] copy_row;

  function automatic int find(string text, string part, int from = 0);
    for (int i = from; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return i;
    end
    return -1;
  endfunction

  function automatic void copy(int row);
    if (pzl_peek_put(stage, unit, row, COPY_W'(pzl_ram_1r1w.g_flop.mem_r[row])) == 0)
      $error("peek: stage %0d unit %0d row %0d outside the copy", stage, unit, row);
  endfunction

  // stage and unit from the instance path, which runs through the top's g_stage[k]
  initial begin
    string path;
    int    at;
    path = $sformatf("%m");
    at   = find(path, "g_stage[");
    if (at >= 0 && find(path, ".u_ram.u_peek") >= 0) begin
      int close;
      close = find(path, "]", at);
      foreach (UNIT_NAMES[u]) if (find(path, UNIT_NAMES[u], at) >= 0) unit = u;
      if (unit >= 0) stage = path.substr(at + 8, close - 1).atoi();
      // the egress block of the system bench keeps its copies at stages 16 and up
      if (unit >= 0 && find(path, "u_egress_block.") >= 0) stage += 16;
    end

    // the start state, random in a Verilator run
    if (unit >= 0) begin
      if (WIDTH > COPY_W || pzl_peek_unit(stage, unit, DEPTH) == 0)
        $error(
            "peek: %m cannot be copied (stage %0d unit %0d, %0d x %0d)", stage, unit, DEPTH, WIDTH
        );
      for (int r = 0; r < DEPTH; r++) copy(r);
    end
  end

  // The row written at one edge is copied at the next, from the array itself, so the copy
  // follows what the RAM holds rather than what it was given.
  always @(posedge i_clk) begin
    if (copy_pending) copy(int'(copy_row));
    copy_pending <= unit >= 0 && i_we;
    copy_row     <= i_waddr;
  end

endmodule

bind pzl_ram_1r1w pzl_test_peek #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_peek (
    .i_clk  (i_clk),
    .i_we   (i_we),
    .i_waddr(i_waddr)
);
