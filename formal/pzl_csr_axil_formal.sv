module pzl_csr_axil_formal
  import pzl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_awvalid,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_wvalid,
    input logic                   i_axil_bready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic                   i_axil_arvalid,
    input logic                   i_axil_rready,
    input logic                   i_wr_done,
    input logic [            1:0] i_wr_resp,
    input logic                   i_rd_done,
    input logic [AXIL_DATA_W-1:0] i_rd_data,
    input logic [            1:0] i_rd_resp
);

  logic                   o_axil_awready;
  logic                   o_axil_wready;
  logic [            1:0] o_axil_bresp;
  logic                   o_axil_bvalid;
  logic                   o_axil_arready;
  logic [AXIL_DATA_W-1:0] o_axil_rdata;
  logic [            1:0] o_axil_rresp;
  logic                   o_axil_rvalid;
  logic                   o_wr_valid;
  logic [AXIL_ADDR_W-1:0] o_wr_addr;
  logic [AXIL_DATA_W-1:0] o_wr_data;
  logic [            3:0] o_wr_strb;
  logic                   o_rd_valid;
  logic [AXIL_ADDR_W-1:0] o_rd_addr;

  pzl_csr_axil u_dut (.*);

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // master keeps each offer until it is taken
  always_ff @(posedge i_clk) begin
    if (!first_r && $past(i_rst_n) && i_rst_n) begin
      if ($past(i_axil_awvalid && !o_axil_awready)) begin
        assume (i_axil_awvalid && i_axil_awaddr == $past(i_axil_awaddr));
      end
      if ($past(i_axil_wvalid && !o_axil_wready)) begin
        assume (i_axil_wvalid && i_axil_wdata == $past(i_axil_wdata) &&
                i_axil_wstrb == $past(i_axil_wstrb));
      end
      if ($past(i_axil_arvalid && !o_axil_arready)) begin
        assume (i_axil_arvalid && i_axil_araddr == $past(i_axil_araddr));
      end
    end
  end

endmodule
