module pzl_csr_axil
  import pzl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-Lite slave
    input  logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input  logic                   i_axil_awvalid,
    output logic                   o_axil_awready,
    input  logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input  logic [            3:0] i_axil_wstrb,
    input  logic                   i_axil_wvalid,
    output logic                   o_axil_wready,
    output logic [            1:0] o_axil_bresp,
    output logic                   o_axil_bvalid,
    input  logic                   i_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input  logic                   i_axil_arvalid,
    output logic                   o_axil_arready,
    output logic [AXIL_DATA_W-1:0] o_axil_rdata,
    output logic [            1:0] o_axil_rresp,
    output logic                   o_axil_rvalid,
    input  logic                   i_axil_rready,

    // write request to the register block, held until done
    output logic                   o_wr_valid,
    output logic [AXIL_ADDR_W-1:0] o_wr_addr,
    output logic [AXIL_DATA_W-1:0] o_wr_data,
    output logic [            3:0] o_wr_strb,
    input  logic                   i_wr_done,
    input  logic [            1:0] i_wr_resp,

    // read request, held until done
    output logic                   o_rd_valid,
    output logic [AXIL_ADDR_W-1:0] o_rd_addr,
    input  logic                   i_rd_done,
    input  logic [AXIL_DATA_W-1:0] i_rd_data,
    input  logic [            1:0] i_rd_resp
);

  // write channel state
  logic                   awready_r;
  logic                   wready_r;
  logic                   aw_full_r;
  logic                   w_full_r;
  logic                   wr_wait_r;
  logic                   bvalid_r;
  logic [            1:0] bresp_r;
  logic [AXIL_ADDR_W-1:0] awaddr_r;
  logic [AXIL_DATA_W-1:0] wdata_r;
  logic [            3:0] wstrb_r;
  logic                   aw_take;
  logic                   w_take;
  logic                   wr_start;
  logic                   b_take;
  logic                   wr_busy_nxt;
  logic                   aw_full_nxt;
  logic                   w_full_nxt;

  // read channel state
  logic                   arready_r;
  logic                   rd_wait_r;
  logic                   rvalid_r;
  logic [            1:0] rresp_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [AXIL_ADDR_W-1:0] araddr_r;
  logic                   ar_take;
  logic                   r_take;
  logic                   rd_busy_nxt;

  // channel handshakes
  assign o_axil_awready = awready_r & i_rst_n;
  assign o_axil_wready = wready_r & i_rst_n;
  assign o_axil_arready = arready_r & i_rst_n;
  assign o_axil_bvalid = bvalid_r & i_rst_n;
  assign o_axil_rvalid = rvalid_r & i_rst_n;
  assign o_axil_bresp = bresp_r;
  assign o_axil_rresp = rresp_r;
  assign o_axil_rdata = rdata_r;

  assign aw_take = i_axil_awvalid & o_axil_awready;
  assign w_take = i_axil_wvalid & o_axil_wready;
  assign b_take = o_axil_bvalid & i_axil_bready;
  assign ar_take = i_axil_arvalid & o_axil_arready;
  assign r_take = o_axil_rvalid & i_axil_rready;

  // write request, straight from the channels in the clock both halves are present
  assign wr_start = (aw_full_r | aw_take) & (w_full_r | w_take) & !wr_wait_r;
  assign o_wr_valid = wr_start | wr_wait_r;
  assign o_wr_addr = aw_full_r ? awaddr_r : i_axil_awaddr;
  assign o_wr_data = w_full_r ? wdata_r : i_axil_wdata;
  assign o_wr_strb = w_full_r ? wstrb_r : i_axil_wstrb;

  // a new write is taken in the clock after its predecessor's response
  assign aw_full_nxt = (aw_full_r | aw_take) & !(o_wr_valid & i_wr_done);
  assign w_full_nxt = (w_full_r | w_take) & !(o_wr_valid & i_wr_done);
  assign wr_busy_nxt = (o_wr_valid & !i_wr_done) | (bvalid_r & !b_take) | (o_wr_valid & i_wr_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awready_r <= 1'b1;
      wready_r  <= 1'b1;
      aw_full_r <= 1'b0;
      w_full_r  <= 1'b0;
      wr_wait_r <= 1'b0;
      bvalid_r  <= 1'b0;
      bresp_r   <= '0;
    end else begin
      awready_r <= !aw_full_nxt & !wr_busy_nxt;
      wready_r  <= !w_full_nxt & !wr_busy_nxt;
      aw_full_r <= aw_full_nxt;
      w_full_r  <= w_full_nxt;
      wr_wait_r <= o_wr_valid & !i_wr_done;
      if (o_wr_valid && i_wr_done) begin
        bvalid_r <= 1'b1;
        bresp_r  <= i_wr_resp;
      end else if (b_take) begin
        bvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_take) begin
      awaddr_r <= i_axil_awaddr;
    end
    if (w_take) begin
      wdata_r <= i_axil_wdata;
      wstrb_r <= i_axil_wstrb;
    end
  end

  // read request
  assign o_rd_valid  = ar_take | rd_wait_r;
  assign o_rd_addr   = rd_wait_r ? araddr_r : i_axil_araddr;
  assign rd_busy_nxt = (o_rd_valid) | (rvalid_r & !r_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arready_r <= 1'b1;
      rd_wait_r <= 1'b0;
      rvalid_r  <= 1'b0;
      rresp_r   <= '0;
    end else begin
      arready_r <= !rd_busy_nxt;
      rd_wait_r <= o_rd_valid & !i_rd_done;
      if (o_rd_valid && i_rd_done) begin
        rvalid_r <= 1'b1;
        rresp_r  <= i_rd_resp;
      end else if (r_take) begin
        rvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_take) begin
      araddr_r <= i_axil_araddr;
    end
    if (o_rd_valid && i_rd_done) begin
      rdata_r <= i_rd_data;
    end
  end

`ifndef SYNTHESIS
  a_bvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid && !i_axil_bready |=> o_axil_bvalid && $stable(
      o_axil_bresp
  ))
  else $error("pzl_csr_axil: write response dropped before bready");

  a_rvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid && !i_axil_rready |=> o_axil_rvalid && $stable(
      o_axil_rresp
  ) && $stable(
      o_axil_rdata
  ))
  else $error("pzl_csr_axil: read response changed before rready");

  a_awvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_awvalid && !o_axil_awready |=> i_axil_awvalid && $stable(
      i_axil_awaddr
  ))
  else $error("pzl_csr_axil: master dropped or changed awaddr before awready");

  a_wvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_wvalid && !o_axil_wready |=> i_axil_wvalid && $stable(
      i_axil_wdata
  ) && $stable(
      i_axil_wstrb
  ))
  else $error("pzl_csr_axil: master dropped or changed wdata before wready");

  a_arvalid_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_axil_arvalid && !o_axil_arready |=> i_axil_arvalid && $stable(
      i_axil_araddr
  ))
  else $error("pzl_csr_axil: master dropped or changed araddr before arready");

  a_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_wait_r || o_axil_bvalid) |-> !o_axil_awready && !o_axil_wready)
  else $error("pzl_csr_axil: second write taken while one is in flight");

  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (rd_wait_r || o_axil_rvalid) |-> !o_axil_arready)
  else $error("pzl_csr_axil: second read taken while one is in flight");

  a_no_response_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid |-> !bvalid_r)
  else $error("pzl_csr_axil: write request with a response still pending");
`endif

endmodule
