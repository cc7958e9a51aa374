module tb_pzl_ram_1r1w #(
    parameter int unsigned WIDTH  = 100,
    parameter int unsigned DEPTH  = 300,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ADDRS = 4;

  logic                     clk;
  logic                     re;
  logic        [ADDR_W-1:0] raddr;
  logic        [ WIDTH-1:0] rdata;
  logic                     we;
  logic        [ADDR_W-1:0] waddr;
  logic        [ WIDTH-1:0] wdata;

  logic        [ WIDTH-1:0] model         [DEPTH];
  logic        [ WIDTH-1:0] expected;
  logic                     have_read;
  int unsigned              errors;
  logic                     expect_macros;
  int unsigned              reads;
  int unsigned              collisions;

  pzl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(3) == 0) return ADDR_W'($urandom_range(HOT_ADDRS - 1));
    return ADDR_W'($urandom_range(DEPTH - 1));
  endfunction

  // compare the word read last cycle, or the held word
  task automatic check_output();
    if (have_read && (rdata !== expected)) begin
      errors++;
      if (errors <= 10) begin
        $error("read data mismatch at %0t", $time);
      end
    end
  endtask

  task automatic drive(input logic re_value, input logic [ADDR_W-1:0] raddr_value,
                       input logic we_value, input logic [ADDR_W-1:0] waddr_value,
                       input logic [WIDTH-1:0] wdata_value);
    re    <= re_value;
    raddr <= raddr_value;
    we    <= we_value;
    waddr <= waddr_value;
    wdata <= wdata_value;
    @(posedge clk);
    #1;

    // the read sees the row as it was before this cycle's write
    if (re_value) begin
      expected  = model[raddr_value];
      have_read = 1'b1;
      reads++;
      if (we_value && raddr_value == waddr_value) collisions++;
    end
    if (we_value) begin
      model[waddr_value] = wdata_value;
    end
    check_output();
  endtask

  initial begin
    logic [ADDR_W-1:0] write_addr;

    errors     = 0;
    reads      = 0;
    collisions = 0;
    have_read  = 1'b0;
    re         = 1'b0;
    raddr      = '0;
    we         = 1'b0;
    waddr      = '0;
    wdata      = '0;

    // the macro build tiles every array of more than 4,096 bits
`ifdef PZL_RAM_MACROS
    expect_macros = (WIDTH * DEPTH) > 4096;
`else
    expect_macros = 1'b0;
`endif
    $display("%0d x %0d array, macros %0d", DEPTH, WIDTH, u_dut.USE_MACROS);
    if (u_dut.USE_MACROS != expect_macros) begin
      $fatal(1, "FAIL: macros %0d, expected %0d", u_dut.USE_MACROS, expect_macros);
    end

    repeat (2) @(posedge clk);
    #1;

    // fill every row
    for (int unsigned row = 0; row < DEPTH; row++) begin
      drive(1'b0, '0, 1'b1, ADDR_W'(row), random_word());
    end

    // random traffic, a quarter of it reading the row being written
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      write_addr = random_addr();
      drive($urandom_range(3) != 0, ($urandom_range(3) == 0) ? write_addr : random_addr(),
            $urandom_range(1) == 0, write_addr, random_word());
    end

    drive(1'b0, '0, 1'b0, '0, '0);
    if (errors != 0 || collisions == 0) begin
      $fatal(1, "FAIL: %0d mismatches in %0d reads, %0d read-write collisions", errors, reads,
             collisions);
    end
    $display("%0d reads checked, %0d of them colliding with a write", reads, collisions);
    $display("PASS");
    $finish;
  end

endmodule
