module pzl_tb_axil
  import pzl_pkg::*;
  import pzl_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    output logic [AXIL_ADDR_W-1:0] o_awaddr,
    output logic                   o_awvalid,
    input  logic                   i_awready,
    output logic [AXIL_DATA_W-1:0] o_wdata,
    output logic [            3:0] o_wstrb,
    output logic                   o_wvalid,
    input  logic                   i_wready,
    input  logic [            1:0] i_bresp,
    input  logic                   i_bvalid,
    output logic                   o_bready,
    output logic [AXIL_ADDR_W-1:0] o_araddr,
    output logic                   o_arvalid,
    input  logic                   i_arready,
    input  logic [AXIL_DATA_W-1:0] i_rdata,
    input  logic [            1:0] i_rresp,
    input  logic                   i_rvalid,
    output logic                   o_rready
);

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // largest random delay before a valid or a ready, 0 for back-to-back
  int unsigned max_delay = 0;
  int unsigned ready_pct = 100;

  bit          write_busy = 1'b0;
  bit          read_busy = 1'b0;
  longint      writes = 0;
  longint      reads = 0;

  initial begin
    o_awaddr  = '0;
    o_awvalid = 1'b0;
    o_wdata   = '0;
    o_wstrb   = '0;
    o_wvalid  = 1'b0;
    o_bready  = 1'b0;
    o_araddr  = '0;
    o_arvalid = 1'b0;
    o_rready  = 1'b0;
  end

  task automatic idle_clocks(int unsigned n);
    repeat (n) @(posedge i_clk);
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    while (write_busy) @(posedge i_clk);
    write_busy = 1'b1;

    // address and data channels run independently
    fork
      begin
        idle_clocks($urandom_range(max_delay, 0));
        o_awaddr  <= addr;
        o_awvalid <= 1'b1;
        do @(posedge i_clk); while (!i_awready);
        o_awvalid <= 1'b0;
        o_awaddr  <= AXIL_ADDR_W'($urandom);
      end
      begin
        idle_clocks($urandom_range(max_delay, 0));
        o_wdata  <= data;
        o_wstrb  <= strb;
        o_wvalid <= 1'b1;
        do @(posedge i_clk); while (!i_wready);
        o_wvalid <= 1'b0;
        o_wdata  <= $urandom;
      end
    join

    // response with random ready
    do begin
      o_bready <= ($urandom_range(99, 0) < ready_pct);
      @(posedge i_clk);
    end while (!(i_bvalid && o_bready));
    resp = i_bresp;
    o_bready <= 1'b0;
    writes++;
    write_busy = 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    while (read_busy) @(posedge i_clk);
    read_busy = 1'b1;
    idle_clocks($urandom_range(max_delay, 0));
    o_araddr  <= addr;
    o_arvalid <= 1'b1;
    do @(posedge i_clk); while (!i_arready);
    o_arvalid <= 1'b0;
    do begin
      o_rready <= ($urandom_range(99, 0) < ready_pct);
      @(posedge i_clk);
    end while (!(i_rvalid && o_rready));
    data = i_rdata;
    resp = i_rresp;
    o_rready <= 1'b0;
    reads++;
    read_busy = 1'b0;
  endtask

  // slave-side rules
  logic [ 1:0] bresp_q;
  logic        bwait_q;
  logic [ 1:0] rresp_q;
  logic [31:0] rdata_q;
  logic        rwait_q;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if ((i_awready || i_wready || i_arready || i_bvalid || i_rvalid) && tb.reset_checked())
        tb_error("axil: a channel ready or valid while i_rst_n low");
      bwait_q <= 1'b0;
      rwait_q <= 1'b0;
    end else begin
      if (bwait_q && (!i_bvalid || i_bresp != bresp_q))
        tb_error("axil: write response changed before bready");
      if (rwait_q && (!i_rvalid || i_rresp != rresp_q || i_rdata != rdata_q))
        tb_error("axil: read response changed before rready");
      bwait_q <= i_bvalid && !o_bready;
      bresp_q <= i_bresp;
      rwait_q <= i_rvalid && !o_rready;
      rresp_q <= i_rresp;
      rdata_q <= i_rdata;
    end
  end

endmodule
