module pzl_tb_tm
  import pzl_pkg::*;
  import pzl_tb_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  longint                 i_cycle,
    input  logic                   i_tm_valid,
    input  logic   [ HDR_BITS-1:0] i_tm_hdr,
    input  logic   [HDR_LEN_W-1:0] i_tm_hdr_len,
    input  logic   [META_BITS-1:0] i_tm_meta,
    output logic                   o_tm_credit
);

  // header places in the TM, each worth one credit
  int unsigned places = 256;
  int unsigned free_places = 0;
  longint      release_due           [$];

  // credit return shaping
  bit          grant_enable = 1'b0;
  int unsigned credit_pct = 100;
  int unsigned hold_min = 0;
  int unsigned hold_max = 0;

  // counts since the last reset of the block
  longint      granted = 0;
  longint      received = 0;
  longint      received_total = 0;
  int unsigned over_credit = 0;

  tm_rx_t      rx_q                  [$];

  // output gap measurement
  bit          count_gaps = 1'b0;
  longint      first_out = -1;
  longint      last_out = -1;
  longint      out_count = 0;

  bit          in_reset = 1'b0;

  // a credit in the first clock after reset, set before reset is released
  bit          release_credit = 1'b0;

  // one credit beyond the places, driven in the clock after edge extra_credit_at
  longint      extra_credit_at = -1;

  initial o_tm_credit = 1'b0;

  function automatic void set_places(int unsigned n);
    places      = n;
    free_places = n;
    release_due.delete();
  endfunction

  function automatic void clear_stats();
    first_out = -1;
    last_out  = -1;
    out_count = 0;
  endfunction

  function automatic longint outstanding();
    return granted - received;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      // the block lost its credits and the headers in flight, so their places are free again
      if (i_tm_valid && tb.reset_checked())
        tb_error($sformatf("tm: o_tm_valid high while i_rst_n low (cycle %0d)", i_cycle));
      if (!in_reset) begin
        in_reset = 1'b1;
        granted  = 0;
        received = 0;
      end
      free_places = places - release_due.size();
      if (release_credit && free_places != 0) begin
        o_tm_credit <= 1'b1;
        free_places--;
        granted++;
        release_credit = 1'b0;
      end else begin
        o_tm_credit <= 1'b0;
      end
    end else begin
      in_reset = 1'b0;
      if (i_tm_valid) begin
        tm_rx_t r;
        received++;
        received_total++;
        if (received > granted) begin
          over_credit++;
          tb_error($sformatf(
                   "tm: packet %0d received with only %0d credits granted (cycle %0d)",
                   received,
                   granted,
                   i_cycle
                   ));
        end
        r.hdr     = i_tm_hdr;
        r.hdr_len = i_tm_hdr_len;
        r.meta    = i_tm_meta;
        r.cycle   = i_cycle;
        rx_q.push_back(r);
        begin
          longint due;
          due = i_cycle + longint'($urandom_range(hold_max, hold_min));
          if (release_due.size() != 0 && due < release_due[$]) due = release_due[$];
          release_due.push_back(due);
        end
        if (count_gaps) begin
          if (first_out < 0) first_out = i_cycle;
          last_out = i_cycle;
          out_count++;
        end
      end

      // places freed by the TM
      while (release_due.size() != 0 && release_due[0] <= i_cycle) begin
        void'(release_due.pop_front());
        free_places++;
      end

      // one credit per clock
      if (i_cycle == extra_credit_at) begin
        o_tm_credit <= 1'b1;
        granted++;
      end else if (grant_enable && free_places != 0 && $urandom_range(99, 0) < credit_pct) begin
        o_tm_credit <= 1'b1;
        free_places--;
        granted++;
      end else begin
        o_tm_credit <= 1'b0;
      end
    end
  end

endmodule
