module pzl_egress_top
  import pzl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // header from the traffic manager
    input  logic                       i_hdr_valid,
    output logic                       o_hdr_ready,
    input  logic       [ HDR_BITS-1:0] i_hdr_data,
    input  logic       [HDR_LEN_W-1:0] i_hdr_byte_count,
    input  logic       [   PORT_W-1:0] i_hdr_port,
    input  logic       [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input  logic       [     TS_W-1:0] i_hdr_timestamp,
    input  logic       [META_BITS-1:0] i_hdr_meta,
    input  logic       [  QUEUE_W-1:0] i_hdr_queue,
    input  copy_kind_e                 i_hdr_copy,
    input  logic       [    RID_W-1:0] i_hdr_rid,
    input  logic       [ QDEPTH_W-1:0] i_hdr_enq_depth,
    input  logic       [ QDEPTH_W-1:0] i_hdr_deq_depth,
    input  logic       [     TS_W-1:0] i_hdr_enq_timestamp,

    // transmit side
    output logic                 o_tx_valid,
    output logic [ HDR_BITS-1:0] o_tx_hdr,
    output logic [HDR_LEN_W-1:0] o_tx_hdr_len,
    output logic [META_BITS-1:0] o_tx_meta,
    input  logic                 i_tx_credit,

    // control port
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

    // digest stream
    output logic                   o_axis_tvalid,
    input  logic                   i_axis_tready,
    output logic [AXIS_DATA_W-1:0] o_axis_tdata,
    output logic [AXIS_KEEP_W-1:0] o_axis_tkeep,
    output logic                   o_axis_tlast,

    output logic o_irq
);

  tm_deq_t deq;

  always_comb begin
    deq.meta          = tm_meta_t'(i_hdr_meta);
    deq.queue_id      = i_hdr_queue;
    deq.copy          = i_hdr_copy;
    deq.rid           = i_hdr_rid;
    deq.enq_depth     = i_hdr_enq_depth;
    deq.deq_depth     = i_hdr_deq_depth;
    deq.enq_timestamp = i_hdr_enq_timestamp;
  end

  pzl_core #(
      .DIRECTION(DIR_EGRESS)
  ) u_core (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_hdr_valid     (i_hdr_valid),
      .o_hdr_ready     (o_hdr_ready),
      .i_hdr_data      (i_hdr_data),
      .i_hdr_byte_count(i_hdr_byte_count),
      .i_hdr_port      (i_hdr_port),
      .i_hdr_pkt_len   (i_hdr_pkt_len),
      .i_hdr_timestamp (i_hdr_timestamp),
      .i_hdr_deq       (deq),
      .o_out_valid     (o_tx_valid),
      .o_out_hdr       (o_tx_hdr),
      .o_out_hdr_len   (o_tx_hdr_len),
      .o_out_meta      (o_tx_meta),
      .i_out_credit    (i_tx_credit),
      .i_axil_awaddr   (i_axil_awaddr),
      .i_axil_awvalid  (i_axil_awvalid),
      .o_axil_awready  (o_axil_awready),
      .i_axil_wdata    (i_axil_wdata),
      .i_axil_wstrb    (i_axil_wstrb),
      .i_axil_wvalid   (i_axil_wvalid),
      .o_axil_wready   (o_axil_wready),
      .o_axil_bresp    (o_axil_bresp),
      .o_axil_bvalid   (o_axil_bvalid),
      .i_axil_bready   (i_axil_bready),
      .i_axil_araddr   (i_axil_araddr),
      .i_axil_arvalid  (i_axil_arvalid),
      .o_axil_arready  (o_axil_arready),
      .o_axil_rdata    (o_axil_rdata),
      .o_axil_rresp    (o_axil_rresp),
      .o_axil_rvalid   (o_axil_rvalid),
      .i_axil_rready   (i_axil_rready),
      .o_axis_tvalid   (o_axis_tvalid),
      .i_axis_tready   (i_axis_tready),
      .o_axis_tdata    (o_axis_tdata),
      .o_axis_tkeep    (o_axis_tkeep),
      .o_axis_tlast    (o_axis_tlast),
      .o_irq           (o_irq)
  );

endmodule
