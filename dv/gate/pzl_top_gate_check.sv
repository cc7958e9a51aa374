module pzl_top_gate_check
  import pzl_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_hdr_ready,
    input logic i_tm_valid,
    input logic i_axil_awready,
    input logic i_axil_wready,
    input logic i_axil_bvalid,
    input logic i_axil_arready,
    input logic i_axil_rvalid,
    input logic i_axis_tvalid,
    input logic i_irq
);

  localparam int unsigned REPORT_LIMIT = 10;

  // data outputs count only under their valid, so they are left out
  logic [8:0] control;
  assign control = {
    i_hdr_ready,
    i_tm_valid,
    i_axil_awready,
    i_axil_wready,
    i_axil_bvalid,
    i_axil_arready,
    i_axil_rvalid,
    i_axis_tvalid,
    i_irq
  };

  bit     reset_seen = 1'b0;
  bit     armed = 1'b0;
  longint checked = 0;
  longint unknown = 0;

  always @(posedge i_clk) begin
    if (i_rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // sampled mid-clock, from the first clock after the first reset to the end of the test
  always @(negedge i_clk) begin
    if (reset_seen && i_rst_n === 1'b1) armed = 1'b1;
    if (armed) begin
      checked++;
      if ($isunknown(control)) begin
        unknown++;
        if (unknown <= REPORT_LIMIT) begin
          tb_error($sformatf(
                   "gate: control output unknown at %0t: hdr_ready %b tm_valid %b awready %b wready %b bvalid %b arready %b rvalid %b tvalid %b irq %b",
                   $time,
                   i_hdr_ready,
                   i_tm_valid,
                   i_axil_awready,
                   i_axil_wready,
                   i_axil_bvalid,
                   i_axil_arready,
                   i_axil_rvalid,
                   i_axis_tvalid,
                   i_irq
                   ));
        end
      end
    end
  end

  final begin
    $display("gate: control outputs checked in %0d clocks after reset, unknown in %0d", checked,
             unknown);
    if (checked == 0) $error("gate: no clock after reset was checked");
  end

endmodule

bind tb pzl_top_gate_check u_gate_check (
    .i_clk         (clk),
    .i_rst_n       (rst_n),
    .i_hdr_ready   (hdr_ready),
    .i_tm_valid    (tm_valid),
    .i_axil_awready(axil_awready),
    .i_axil_wready (axil_wready),
    .i_axil_bvalid (axil_bvalid),
    .i_axil_arready(axil_arready),
    .i_axil_rvalid (axil_rvalid),
    .i_axis_tvalid (axis_tvalid),
    .i_irq         (irq)
);
