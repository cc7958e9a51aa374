module pzl_ingress_formal
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
#(
    parameter direction_e DIRECTION = DIR_INGRESS
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_hdr_valid,
    input logic      [ HDR_BITS-1:0] i_hdr_data,
    input logic      [HDR_LEN_W-1:0] i_hdr_byte_count,
    input logic      [   PORT_W-1:0] i_hdr_port,
    input logic      [PKT_LEN_W-1:0] i_hdr_pkt_len,
    input logic      [     TS_W-1:0] i_hdr_timestamp,
    input tm_deq_t                   i_hdr_deq,
    input logic                      i_tm_credit,
    input logic                      i_enable,
    input logic                      i_init_done,
    input logic      [          3:0] i_first_table,
    input logic                      i_ctrl_req_valid,
    input ctrl_req_t                 i_ctrl_req,
    input logic                      i_claim,
    input logic                      i_setting_hold
);

  logic                      o_hdr_ready;
  logic                      o_ctrl_req_ready;
  logic       [CREDIT_W-1:0] o_credits;
  logic                      o_credit_overflow;
  logic                      o_bad_hdr;
  logic                      o_pkt_in;
  logic                      o_admit;
  parser_in_t                o_parser_in;

  pzl_ingress #(.DIRECTION(DIRECTION)) u_dut (.*);

  // reset in the first clock
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

  // the command block holds a request until it is taken
  always_ff @(posedge i_clk) begin
    if (!first_r && $past(i_rst_n) && i_rst_n && $past(i_ctrl_req_valid && !o_ctrl_req_ready)) begin
      assume (i_ctrl_req_valid && i_ctrl_req == $past(i_ctrl_req));
    end
  end

endmodule
