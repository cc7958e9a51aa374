module tb_pzl_ram_1rw #(
    parameter int unsigned WIDTH  = 100,
    parameter int unsigned DEPTH  = 300,
    parameter int unsigned CYCLES = 20000
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned HOT_ADDRS = 4;

  logic                     clk;
  logic                     en;
  logic                     we;
  logic        [ADDR_W-1:0] addr;
  logic        [ WIDTH-1:0] wdata;
  logic        [ WIDTH-1:0] rdata;

  logic        [ WIDTH-1:0] model         [DEPTH];
  logic        [ WIDTH-1:0] expected;
  logic                     have_read;
  int unsigned              errors;
  logic                     expect_macros;
  int unsigned              reads;

  pzl_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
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

  task automatic drive(input logic en_value, input logic we_value,
                       input logic [ADDR_W-1:0] addr_value, input logic [WIDTH-1:0] wdata_value);
    en    <= en_value;
    we    <= we_value;
    addr  <= addr_value;
    wdata <= wdata_value;
    @(posedge clk);
    #1;
    if (en_value && we_value) begin
      model[addr_value] = wdata_value;
    end
    if (en_value && !we_value) begin
      expected  = model[addr_value];
      have_read = 1'b1;
      reads++;
    end
    check_output();
  endtask

  initial begin
    errors    = 0;
    reads     = 0;
    have_read = 1'b0;
    en        = 1'b0;
    we        = 1'b0;
    addr      = '0;
    wdata     = '0;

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
      drive(1'b1, 1'b1, ADDR_W'(row), random_word());
    end

    // read back every row
    for (int unsigned row = 0; row < DEPTH; row++) begin
      drive(1'b1, 1'b0, ADDR_W'(row), random_word());
    end

    // random traffic, with idle cycles to check the held word
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      drive($urandom_range(3) != 0, $urandom_range(1) == 0, random_addr(), random_word());
    end

    drive(1'b0, 1'b0, '0, '0);
    if (errors != 0 || reads < DEPTH) begin
      $fatal(1, "FAIL: %0d mismatches in %0d reads", errors, reads);
    end
    $display("%0d reads checked", reads);
    $display("PASS");
    $finish;
  end

endmodule
