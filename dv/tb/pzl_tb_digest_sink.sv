module pzl_tb_digest_sink
  import pzl_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_tvalid,
    output logic                   o_tready,
    input  logic [AXIS_DATA_W-1:0] i_tdata,
    input  logic [AXIS_KEEP_W-1:0] i_tkeep,
    input  logic                   i_tlast
);

  int unsigned                    ready_pct = 100;
  digest_rec_t                    rec_q           [$];
  byte unsigned                   partial         [$];
  longint                         beats = 0;
  longint                         records = 0;
  int unsigned                    rule_errors = 0;

  logic                           wait_q;
  logic         [AXIS_DATA_W-1:0] data_q;
  logic         [AXIS_KEEP_W-1:0] keep_q;
  logic                           last_q;

  initial o_tready = 1'b0;

  function automatic bit keep_ok(logic [AXIS_KEEP_W-1:0] keep, logic last);
    if (!last) return keep == '1;
    if (keep == '0) return 1'b0;
    // low bits set, no hole
    return ((keep + 1'b1) & keep) == '0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (i_tvalid && tb.reset_checked()) tb_error("digest: tvalid high while i_rst_n low");
      wait_q <= 1'b0;
      partial.delete();
      o_tready <= ($urandom_range(99, 0) < ready_pct);
    end else begin
      // a beat offered and not taken must stay as it was
      if (wait_q && (!i_tvalid || i_tdata != data_q || i_tkeep != keep_q || i_tlast != last_q))
      begin
        rule_errors++;
        tb_error("digest: beat changed or withdrawn before tready");
      end
      wait_q <= i_tvalid && !o_tready;
      data_q <= i_tdata;
      keep_q <= i_tkeep;
      last_q <= i_tlast;

      if (i_tvalid && o_tready) begin
        beats++;
        if (!keep_ok(i_tkeep, i_tlast)) begin
          rule_errors++;
          tb_error($sformatf("digest: tkeep %h with tlast %0d", i_tkeep, i_tlast));
        end
        for (int k = 0; k < AXIS_KEEP_W; k++) begin
          if (i_tkeep[k]) partial.push_back(i_tdata[8*k+:8]);
        end
        if (i_tlast) begin
          digest_rec_t r;
          r.valid = 1'b1;
          r.bytes = partial;
          rec_q.push_back(r);
          partial.delete();
          records++;
        end
      end
      o_tready <= ($urandom_range(99, 0) < ready_pct);
    end
  end

endmodule
