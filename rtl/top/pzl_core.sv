module pzl_core
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic i_clk,
    input logic i_rst_n,

    // header slice in
    input  logic                    i_hdr_valid,
    output logic                    o_hdr_ready,
    input  logic    [ HDR_BITS-1:0] i_hdr_data,
    input  logic    [HDR_LEN_W-1:0] i_hdr_byte_count,
    input  logic    [   PORT_W-1:0] i_hdr_port,
    input  logic    [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input  logic    [     TS_W-1:0] i_hdr_timestamp,
    input  tm_deq_t                 i_hdr_deq,

    // packets out
    output logic                 o_out_valid,
    output logic [ HDR_BITS-1:0] o_out_hdr,
    output logic [HDR_LEN_W-1:0] o_out_hdr_len,
    output logic [META_BITS-1:0] o_out_meta,
    input  logic                 i_out_credit,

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

  localparam logic [31:0] ID = (DIRECTION == DIR_EGRESS) ? pzl_cfg_pkg::ID_EGRESS_VALUE :
      pzl_cfg_pkg::ID_VALUE;

  // control plane signals
  logic                      enable;
  logic                      deep;
  logic       [         3:0] first_table;
  logic                      init_done;
  logic                      setting_hold;
  logic                      ctrl_req_valid;
  ctrl_req_t                 ctrl_req;
  logic                      ctrl_req_ready;
  logic                      ctrl_ret_valid;
  ctrl_req_t                 ctrl_ret;
  logic       [CREDIT_W-1:0] credits;
  logic                      credit_overflow;
  logic                      bad_hdr;
  logic                      pkt_in;
  logic                      slot_admit;
  logic                      pkt_out;
  logic                      slot_retired;
  logic                      digest_drop;

  // datapath
  parser_in_t                parser_in;
  logic                      claim;
  slot_t                     parser_out;
  stage_bus_t                stage_bus       [NUM_STAGES+1];
  logic                      digest_valid;
  phv_t                      digest_phv;

  // config ring, csr -> parser -> stages -> deparser -> digest -> csr
  ring_t                     ring            [NUM_STAGES+4];

  pzl_csr #(
      .ID(ID)
  ) u_csr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_axil_awaddr    (i_axil_awaddr),
      .i_axil_awvalid   (i_axil_awvalid),
      .o_axil_awready   (o_axil_awready),
      .i_axil_wdata     (i_axil_wdata),
      .i_axil_wstrb     (i_axil_wstrb),
      .i_axil_wvalid    (i_axil_wvalid),
      .o_axil_wready    (o_axil_wready),
      .o_axil_bresp     (o_axil_bresp),
      .o_axil_bvalid    (o_axil_bvalid),
      .i_axil_bready    (i_axil_bready),
      .i_axil_araddr    (i_axil_araddr),
      .i_axil_arvalid   (i_axil_arvalid),
      .o_axil_arready   (o_axil_arready),
      .o_axil_rdata     (o_axil_rdata),
      .o_axil_rresp     (o_axil_rresp),
      .o_axil_rvalid    (o_axil_rvalid),
      .i_axil_rready    (i_axil_rready),
      .o_irq            (o_irq),
      .o_ring           (ring[0]),
      .i_ring           (ring[NUM_STAGES+3]),
      .o_enable         (enable),
      .o_deep           (deep),
      .o_first_table    (first_table),
      .o_init_done      (init_done),
      .o_setting_hold   (setting_hold),
      .o_ctrl_req_valid (ctrl_req_valid),
      .o_ctrl_req       (ctrl_req),
      .i_ctrl_req_ready (ctrl_req_ready),
      .i_ctrl_ret_valid (ctrl_ret_valid),
      .i_ctrl_ret       (ctrl_ret),
      .i_slot_admit     (slot_admit),
      .i_hdr_ready      (o_hdr_ready),
      .i_slot_retired   (slot_retired),
      .i_credits        (credits),
      .i_credit_overflow(credit_overflow),
      .i_bad_hdr        (bad_hdr),
      .i_digest_drop    (digest_drop),
      .i_pkt_in         (pkt_in),
      .i_pkt_out        (pkt_out)
  );

  pzl_ingress #(
      .DIRECTION(DIRECTION)
  ) u_ingress (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_hdr_valid      (i_hdr_valid),
      .o_hdr_ready      (o_hdr_ready),
      .i_hdr_data       (i_hdr_data),
      .i_hdr_byte_count (i_hdr_byte_count),
      .i_hdr_port       (i_hdr_port),
      .i_hdr_pkt_len    (i_hdr_pkt_len),
      .i_hdr_timestamp  (i_hdr_timestamp),
      .i_hdr_deq        (i_hdr_deq),
      .i_tm_credit      (i_out_credit),
      .i_enable         (enable),
      .i_init_done      (init_done),
      .i_setting_hold   (setting_hold),
      .i_first_table    (first_table),
      .i_claim          (claim),
      .i_ctrl_req_valid (ctrl_req_valid),
      .i_ctrl_req       (ctrl_req),
      .o_ctrl_req_ready (ctrl_req_ready),
      .o_parser_in      (parser_in),
      .o_credits        (credits),
      .o_credit_overflow(credit_overflow),
      .o_bad_hdr        (bad_hdr),
      .o_pkt_in         (pkt_in),
      .o_admit          (slot_admit)
  );

  pzl_parser u_parser (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_in   (parser_in),
      .i_deep (deep),
      .o_claim(claim),
      .o_slot (parser_out),
      .i_ring (ring[0]),
      .o_ring (ring[1])
  );

  // stage 0 sees the parser output on every tap
  assign stage_bus[0].out      = parser_out;
  assign stage_bus[0].match_d1 = parser_out;
  assign stage_bus[0].match_d3 = parser_out;
  assign stage_bus[0].act_d1   = parser_out;
  assign stage_bus[0].next_d6  = parser_out.next_table;
  assign stage_bus[0].next_d8  = parser_out.next_table;

  // stage 0 is a build of its own; stages 1 to 11 share one, told apart by the tied index
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    localparam logic [STAGE_IDX_W-1:0] INDEX = STAGE_IDX_W'(s);

    pzl_stage #(
        .FIRST_STAGE(s == 0)
    ) u_stage (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_stage_id(INDEX),
        .i_prev    (stage_bus[s]),
        .o_next    (stage_bus[s+1]),
        .i_ring    (ring[s+1]),
        .o_ring    (ring[s+2])
    );
  end

  pzl_deparser u_deparser (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_slot          (stage_bus[NUM_STAGES].out),
      .o_tm_valid      (o_out_valid),
      .o_tm_hdr        (o_out_hdr),
      .o_tm_hdr_len    (o_out_hdr_len),
      .o_tm_meta       (o_out_meta),
      .o_ctrl_ret_valid(ctrl_ret_valid),
      .o_ctrl_ret      (ctrl_ret),
      .o_digest_valid  (digest_valid),
      .o_digest_phv    (digest_phv),
      .o_retire        (slot_retired),
      .o_pkt_out       (pkt_out),
      .i_ring          (ring[NUM_STAGES+1]),
      .o_ring          (ring[NUM_STAGES+2])
  );

  pzl_digest u_digest (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (digest_valid),
      .i_phv        (digest_phv),
      .o_axis_tvalid(o_axis_tvalid),
      .i_axis_tready(i_axis_tready),
      .o_axis_tdata (o_axis_tdata),
      .o_axis_tkeep (o_axis_tkeep),
      .o_axis_tlast (o_axis_tlast),
      .o_drop       (digest_drop),
      .i_ring       (ring[NUM_STAGES+2]),
      .o_ring       (ring[NUM_STAGES+3])
  );

endmodule
