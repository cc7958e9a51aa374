module pzl_csr_axil_sva
  import pzl_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [AXIL_ADDR_W-1:0] i_axil_awaddr,
    input logic                   i_axil_awvalid,
    input logic                   o_axil_awready,
    input logic [AXIL_DATA_W-1:0] i_axil_wdata,
    input logic [            3:0] i_axil_wstrb,
    input logic                   i_axil_wvalid,
    input logic                   o_axil_wready,
    input logic [            1:0] o_axil_bresp,
    input logic                   o_axil_bvalid,
    input logic                   i_axil_bready,
    input logic [AXIL_ADDR_W-1:0] i_axil_araddr,
    input logic                   i_axil_arvalid,
    input logic                   o_axil_arready,
    input logic [AXIL_DATA_W-1:0] o_axil_rdata,
    input logic [            1:0] o_axil_rresp,
    input logic                   o_axil_rvalid,
    input logic                   i_axil_rready,
    input logic                   o_wr_valid,
    input logic [AXIL_ADDR_W-1:0] o_wr_addr,
    input logic [AXIL_DATA_W-1:0] o_wr_data,
    input logic [            3:0] o_wr_strb,
    input logic                   i_wr_done,
    input logic [            1:0] i_wr_resp,
    input logic                   o_rd_valid,
    input logic [AXIL_ADDR_W-1:0] o_rd_addr,
    input logic                   i_rd_done,
    input logic [AXIL_DATA_W-1:0] i_rd_data,
    input logic [            1:0] i_rd_resp,

    // slave state, for the invariants that make the proof inductive
    input logic                   awready_r,
    input logic                   wready_r,
    input logic                   aw_full_r,
    input logic                   w_full_r,
    input logic                   wr_wait_r,
    input logic                   bvalid_r,
    input logic [AXIL_ADDR_W-1:0] slave_awaddr_r,
    input logic [AXIL_DATA_W-1:0] slave_wdata_r,
    input logic [            3:0] slave_wstrb_r,
    input logic                   arready_r,
    input logic                   rd_wait_r,
    input logic                   rvalid_r,
    input logic [AXIL_ADDR_W-1:0] slave_araddr_r
);

  // handshakes seen at the ports
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic wr_end;
  logic rd_end;

  assign aw_take = i_axil_awvalid && o_axil_awready;
  assign w_take  = i_axil_wvalid && o_axil_wready;
  assign b_take  = o_axil_bvalid && i_axil_bready;
  assign ar_take = i_axil_arvalid && o_axil_arready;
  assign r_take  = o_axil_rvalid && i_axil_rready;
  assign wr_end  = o_wr_valid && i_wr_done;
  assign rd_end  = o_rd_valid && i_rd_done;

  // one-deep model of each channel, filled from the master's side
  logic                   aw_held_r;
  logic                   w_held_r;
  logic                   b_owed_r;
  logic [AXIL_ADDR_W-1:0] awaddr_r;
  logic [AXIL_DATA_W-1:0] wdata_r;
  logic [            3:0] wstrb_r;
  logic [            1:0] bresp_r;
  logic                   ar_held_r;
  logic                   r_owed_r;
  logic [AXIL_ADDR_W-1:0] araddr_r;
  logic [AXIL_DATA_W-1:0] rdata_r;
  logic [            1:0] rresp_r;

  logic                   aw_here;
  logic                   w_here;
  logic                   ar_here;
  logic [AXIL_ADDR_W-1:0] awaddr_expected;
  logic [AXIL_DATA_W-1:0] wdata_expected;
  logic [            3:0] wstrb_expected;
  logic [AXIL_ADDR_W-1:0] araddr_expected;

  assign aw_here         = aw_held_r || aw_take;
  assign w_here          = w_held_r || w_take;
  assign ar_here         = ar_held_r || ar_take;
  assign awaddr_expected = aw_held_r ? awaddr_r : i_axil_awaddr;
  assign wdata_expected  = w_held_r ? wdata_r : i_axil_wdata;
  assign wstrb_expected  = w_held_r ? wstrb_r : i_axil_wstrb;
  assign araddr_expected = ar_held_r ? araddr_r : i_axil_araddr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      b_owed_r  <= 1'b0;
      ar_held_r <= 1'b0;
      r_owed_r  <= 1'b0;
    end else begin
      aw_held_r <= aw_here && !wr_end;
      w_held_r  <= w_here && !wr_end;
      b_owed_r  <= wr_end || (b_owed_r && !b_take);
      ar_held_r <= ar_here && !rd_end;
      r_owed_r  <= rd_end || (r_owed_r && !r_take);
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
    if (wr_end) begin
      bresp_r <= i_wr_resp;
    end
    if (ar_take) begin
      araddr_r <= i_axil_araddr;
    end
    if (rd_end) begin
      rdata_r <= i_rd_data;
      rresp_r <= i_rd_resp;
    end
  end

  // Properties are single clocked expressions so that the formal tool reads
  // the same text; a next-clock check looks back with $past and skips the
  // first clock after reset.

  // nothing is ready or valid in reset
  a_axil_quiet_in_reset :
  assert property (@(posedge i_clk) i_rst_n || !(o_axil_awready || o_axil_wready ||
      o_axil_arready || o_axil_bvalid || o_axil_rvalid))
  else $error("pzl_csr_axil_sva: channel active in reset");

  // writes
  a_axil_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(aw_take && (aw_held_r || b_owed_r)) && !(w_take && (w_held_r || b_owed_r)))
  else $error("pzl_csr_axil_sva: second write accepted before the first was answered");

  a_axil_write_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_valid == (aw_here && w_here))
  else $error("pzl_csr_axil_sva: write request not raised exactly while both halves are held");

  a_axil_write_fields :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_wr_valid || (o_wr_addr == awaddr_expected && o_wr_data == wdata_expected &&
      o_wr_strb == wstrb_expected))
  else $error("pzl_csr_axil_sva: write request fields differ from the accepted transfer");

  a_axil_b_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_bvalid == b_owed_r && !(wr_end && b_owed_r))
  else $error("pzl_csr_axil_sva: write response not exactly one per completed write");

  a_axil_b_resp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_axil_bvalid || o_axil_bresp == bresp_r)
  else $error("pzl_csr_axil_sva: write response differs from the register block's answer");

  // reads
  a_axil_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(ar_take && (ar_held_r || r_owed_r)))
  else $error("pzl_csr_axil_sva: second read accepted before the first was answered");

  a_axil_read_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_valid == ar_here && (!o_rd_valid || o_rd_addr == araddr_expected))
  else $error("pzl_csr_axil_sva: read request differs from the accepted address");

  a_axil_r_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axil_rvalid == r_owed_r && !(rd_end && r_owed_r))
  else $error("pzl_csr_axil_sva: read response not exactly one per completed read");

  a_axil_r_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_axil_rvalid || (o_axil_rdata == rdata_r && o_axil_rresp == rresp_r))
  else $error("pzl_csr_axil_sva: read data differs from the register block's answer");

  // slave state against the model
  a_axil_write_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      aw_full_r == aw_held_r && w_full_r == w_held_r && bvalid_r == b_owed_r &&
      !((aw_held_r || w_held_r) && b_owed_r) &&
      wr_wait_r == (aw_held_r && w_held_r) && (!awready_r || !(aw_held_r || b_owed_r)) &&
      (!wready_r || !(w_held_r || b_owed_r)) && (!aw_held_r || slave_awaddr_r == awaddr_r) &&
      (!w_held_r || (slave_wdata_r == wdata_r && slave_wstrb_r == wstrb_r)))
  else $error("pzl_csr_axil_sva: write channel state differs from the model");

  a_axil_read_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rd_wait_r == ar_held_r && rvalid_r == r_owed_r && !(ar_held_r && r_owed_r) && (!arready_r || !(ar_held_r || r_owed_r)) &&
      (!ar_held_r || slave_araddr_r == araddr_r))
  else $error("pzl_csr_axil_sva: read channel state differs from the model");

endmodule

bind pzl_csr_axil pzl_csr_axil_sva u_sva (
    .slave_awaddr_r(awaddr_r),
    .slave_wdata_r (wdata_r),
    .slave_wstrb_r (wstrb_r),
    .slave_araddr_r(araddr_r),
    .*
);
