module pzl_csr
  import pzl_pkg::*;
#(
    parameter logic [31:0] ID = pzl_cfg_pkg::ID_VALUE
) (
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

    output logic o_irq,

    // config ring
    output ring_t o_ring,
    input  ring_t i_ring,

    // settings
    output logic       o_enable,
    output logic       o_deep,
    output logic [3:0] o_first_table,
    output logic       o_init_done,
    output logic       o_setting_hold,

    // control slots
    output logic      o_ctrl_req_valid,
    output ctrl_req_t o_ctrl_req,
    input  logic      i_ctrl_req_ready,
    input  logic      i_ctrl_ret_valid,
    input  ctrl_req_t i_ctrl_ret,

    // pipeline status
    input logic                i_slot_admit,
    input logic                i_hdr_ready,
    input logic                i_slot_retired,
    input logic [CREDIT_W-1:0] i_credits,
    input logic                i_credit_overflow,
    input logic                i_bad_hdr,
    input logic                i_digest_drop,
    input logic                i_pkt_in,
    input logic                i_pkt_out
);

  localparam int unsigned STAGING_IDX_W = $clog2(STAGING_WORDS);

  // front end requests
  logic                     wr_valid;
  // address bits 1:0 are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  AXIL_ADDR_W-1:0] wr_byte_addr;
  logic [  AXIL_ADDR_W-1:0] rd_byte_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [  AXIL_ADDR_W-1:0] wr_addr;
  logic [  AXIL_DATA_W-1:0] wr_data;
  logic [              3:0] wr_strb;
  logic                     wr_done;
  logic [              1:0] wr_resp;
  logic                     rd_valid;
  logic [  AXIL_ADDR_W-1:0] rd_addr;
  logic                     rd_done;
  logic [  AXIL_DATA_W-1:0] rd_data;
  logic [              1:0] rd_resp;

  // ring master
  logic                     ring_rd_req;
  logic                     ring_rd_grant;
  logic                     ring_rd_done;
  logic                     ring_wr_req;
  logic                     ring_wr_grant;
  logic                     ring_wr_done;
  logic                     ring_ack;
  logic [             31:0] ring_data;

  // command block
  logic                     cmd_we;
  logic                     cmd_addr_we;
  logic                     staging_we;
  logic [STAGING_IDX_W-1:0] staging_idx;
  logic [STAGING_IDX_W-1:0] staging_rd_idx;
  logic [             31:0] staging_rdata;
  logic [             31:0] cmd;
  logic [  CTRL_ADDR_W-1:0] cmd_addr;
  logic                     cmd_busy;
  logic                     cmd_unclaimed;
  logic                     err_unclaimed;
  logic                     flip_pending;
  logic [   NUM_STAGES-1:0] flip_mask;

  // initialization
  logic                     init_valid;
  logic [  CTRL_ADDR_W-1:0] init_row;
  logic                     init_take;
  logic                     init_done;

  assign wr_addr = {wr_byte_addr[AXIL_ADDR_W-1:2], 2'b00};
  assign rd_addr = {rd_byte_addr[AXIL_ADDR_W-1:2], 2'b00};

  pzl_csr_axil u_axil (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_axil_awaddr (i_axil_awaddr),
      .i_axil_awvalid(i_axil_awvalid),
      .o_axil_awready(o_axil_awready),
      .i_axil_wdata  (i_axil_wdata),
      .i_axil_wstrb  (i_axil_wstrb),
      .i_axil_wvalid (i_axil_wvalid),
      .o_axil_wready (o_axil_wready),
      .o_axil_bresp  (o_axil_bresp),
      .o_axil_bvalid (o_axil_bvalid),
      .i_axil_bready (i_axil_bready),
      .i_axil_araddr (i_axil_araddr),
      .i_axil_arvalid(i_axil_arvalid),
      .o_axil_arready(o_axil_arready),
      .o_axil_rdata  (o_axil_rdata),
      .o_axil_rresp  (o_axil_rresp),
      .o_axil_rvalid (o_axil_rvalid),
      .i_axil_rready (i_axil_rready),
      .o_wr_valid    (wr_valid),
      .o_wr_addr     (wr_byte_addr),
      .o_wr_data     (wr_data),
      .o_wr_strb     (wr_strb),
      .i_wr_done     (wr_done),
      .i_wr_resp     (wr_resp),
      .o_rd_valid    (rd_valid),
      .o_rd_addr     (rd_byte_addr),
      .i_rd_done     (rd_done),
      .i_rd_data     (rd_data),
      .i_rd_resp     (rd_resp)
  );

  pzl_csr_regs #(
      .ID(ID)
  ) u_regs (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_wr_valid       (wr_valid),
      .i_wr_addr        (wr_addr),
      .i_wr_data        (wr_data),
      .i_wr_strb        (wr_strb),
      .o_wr_done        (wr_done),
      .o_wr_resp        (wr_resp),
      .i_rd_valid       (rd_valid),
      .i_rd_addr        (rd_addr),
      .o_rd_done        (rd_done),
      .o_rd_data        (rd_data),
      .o_rd_resp        (rd_resp),
      .o_ring_rd_req    (ring_rd_req),
      .i_ring_rd_grant  (ring_rd_grant),
      .i_ring_rd_done   (ring_rd_done),
      .o_ring_wr_req    (ring_wr_req),
      .i_ring_wr_grant  (ring_wr_grant),
      .i_ring_wr_done   (ring_wr_done),
      .i_ring_ack       (ring_ack),
      .i_ring_data      (ring_data),
      .o_cmd_we         (cmd_we),
      .o_cmd_addr_we    (cmd_addr_we),
      .o_staging_we     (staging_we),
      .o_staging_idx    (staging_idx),
      .o_staging_rd_idx (staging_rd_idx),
      .i_staging_rdata  (staging_rdata),
      .i_cmd            (cmd),
      .i_cmd_addr       (cmd_addr),
      .i_cmd_busy       (cmd_busy),
      .i_cmd_unclaimed  (cmd_unclaimed),
      .i_err_unclaimed  (err_unclaimed),
      .i_flip_pending   (flip_pending),
      .i_flip_mask      (flip_mask),
      .i_init_done      (init_done),
      .i_ctrl_req_valid (o_ctrl_req_valid),
      .i_slot_admit     (i_slot_admit),
      .i_hdr_ready      (i_hdr_ready),
      .i_slot_retired   (i_slot_retired),
      .i_credits        (i_credits),
      .i_credit_overflow(i_credit_overflow),
      .i_bad_hdr        (i_bad_hdr),
      .i_digest_drop    (i_digest_drop),
      .i_pkt_in         (i_pkt_in),
      .i_pkt_out        (i_pkt_out),
      .o_enable         (o_enable),
      .o_deep           (o_deep),
      .o_first_table    (o_first_table),
      .o_setting_hold   (o_setting_hold),
      .o_irq            (o_irq)
  );

  pzl_csr_ring u_ring (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_rd_req  (ring_rd_req),
      .i_rd_addr (rd_addr),
      .o_rd_grant(ring_rd_grant),
      .o_rd_done (ring_rd_done),
      .i_wr_req  (ring_wr_req),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .o_wr_grant(ring_wr_grant),
      .o_wr_done (ring_wr_done),
      .o_ack     (ring_ack),
      .o_data    (ring_data),
      .o_ring    (o_ring),
      .i_ring    (i_ring)
  );

  pzl_csr_cmd u_cmd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cmd_we        (cmd_we),
      .i_cmd_addr_we   (cmd_addr_we),
      .i_staging_we    (staging_we),
      .i_staging_idx   (staging_idx),
      .i_wdata         (wr_data),
      .i_staging_rd_idx(staging_rd_idx),
      .o_staging_rdata (staging_rdata),
      .o_cmd           (cmd),
      .o_cmd_addr      (cmd_addr),
      .o_busy          (cmd_busy),
      .o_unclaimed     (cmd_unclaimed),
      .o_err_unclaimed (err_unclaimed),
      .o_flip_pending  (flip_pending),
      .o_flip_mask     (flip_mask),
      .i_init_valid    (init_valid),
      .i_init_row      (init_row),
      .o_init_take     (init_take),
      .o_ctrl_req_valid(o_ctrl_req_valid),
      .o_ctrl_req      (o_ctrl_req),
      .i_ctrl_req_ready(i_ctrl_req_ready),
      .i_ctrl_ret_valid(i_ctrl_ret_valid),
      .i_ctrl_ret      (i_ctrl_ret)
  );

  pzl_csr_init u_init (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .o_valid(init_valid),
      .o_row  (init_row),
      .i_take (init_take),
      .o_done (init_done)
  );

  assign o_init_done = init_done;

endmodule
