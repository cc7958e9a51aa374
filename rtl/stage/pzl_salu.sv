module pzl_salu
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
#(
    parameter int unsigned ROWS = SALU_ROWS,
    localparam int unsigned ROW_IDX_W = $clog2(ROWS)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_pkt,
    input  salu_instr_t                  i_instr,
    input  logic        [          31:0] i_operand,
    input  logic        [ RES_IDX_W-1:0] i_index,
    input  logic                         i_ctrl_write,
    input  logic                         i_ctrl_read,
    input  logic                         i_ctrl_clear,
    input  logic        [ ROW_IDX_W-1:0] i_ctrl_row,
    input  logic        [SALU_ROW_W-1:0] i_ctrl_wdata,
    output logic                         o_pred,
    output logic                         o_out_valid,
    output cont_idx_t                    o_out_cont,
    output logic        [          31:0] o_out_value,
    output logic        [SALU_ROW_W-1:0] o_ctrl_rdata
);

  localparam int unsigned CELL_W = 64;
  localparam int unsigned NUM_CMP = 2;
  localparam int unsigned OFFSET_W = $clog2(SALU_ROW_W);
  localparam int unsigned BIT_ADDR_W = ROW_IDX_W + OFFSET_W;
  localparam int unsigned UNIT_SHIFT_W = 3;
  localparam int unsigned BYTE_SHIFT = 3;

  // everything the loop needs, decoded at position 5
  typedef struct packed {
    logic [ROW_IDX_W-1:0]                      row;
    cell_width_e                               width;
    logic [CELL_W-1:0]                         cell_mask;
    logic [CELL_W-1:0]                         hi_mask;
    logic [OFFSET_W-1:0]                       lo_offset;
    logic [OFFSET_W-1:0]                       hi_offset;
    logic [NUM_CMP-1:0][OFFSET_W-1:0]          left_offset;
    logic [NUM_CMP-1:0][CELL_W-1:0]            left_mask;
    logic [NUM_CMP-1:0][CELL_W-1:0]            right;
    logic [NUM_CMP-1:0][$bits(salu_cmp_e)-1:0] cmp_op;
    logic [3:0]                                lo_cond;
    logic [3:0]                                hi_cond;
    salu_upd_e                                 lo_op;
    salu_upd_e                                 hi_op;
    logic [CELL_W-1:0]                         lo_x;
    logic [CELL_W-1:0]                         hi_x;
    logic [SALU_ROW_W-1:0]                     lo_field;
    logic [SALU_ROW_W-1:0]                     hi_field;
    salu_out_e                                 out_sel;
    logic                                      out_write;
    cont_idx_t                                 out_cont;
    logic [SALU_ROW_W-1:0]                     ctrl_data;
  } request_t;

  function automatic logic [CELL_W-1:0] field_of(input logic [SALU_ROW_W-1:0] row,
                                                 input logic [OFFSET_W-1:0] offset,
                                                 input logic [CELL_W-1:0] mask);
    return CELL_W'(row >> offset) & mask;
  endfunction

  function automatic logic compare(input salu_cmp_e op, input logic [CELL_W-1:0] left,
                                   input logic [CELL_W-1:0] right);
    logic below;
    logic equal;
    below = left < right;
    equal = left == right;
    case (op)
      SCMP_FALSE: return 1'b0;
      SCMP_TRUE:  return 1'b1;
      SCMP_EQ:    return equal;
      SCMP_NE:    return !equal;
      SCMP_LT:    return below;
      SCMP_GE:    return !below;
      SCMP_GT:    return !below && !equal;
      default:    return below || equal;
    endcase
  endfunction

  // a cell is w-aligned in its row, so copies every w bits put it in place
  function automatic logic [SALU_ROW_W-1:0] replicate(input logic [CELL_W-1:0] value,
                                                      input cell_width_e width);
    case (width)
      CELL_8:  return {(SALU_ROW_W / 8) {value[7:0]}};
      CELL_16: return {(SALU_ROW_W / 16) {value[15:0]}};
      CELL_32: return {(SALU_ROW_W / 32) {value[31:0]}};
      default: return {(SALU_ROW_W / CELL_W) {value}};
    endcase
  endfunction

  // position 5: request decode
  salu_ctrl_t                    ctrl;
  logic                          request_p5;
  logic                          replace_p5;
  logic       [UNIT_SHIFT_W-1:0] unit_shift;
  logic       [  BIT_ADDR_W-1:0] bit_addr;
  logic       [    OFFSET_W-1:0] cell_bits;
  logic       [      CELL_W-1:0] cell_mask;
  logic       [      CELL_W-1:0] operand;
  logic       [      CELL_W-1:0] const0;
  logic       [      CELL_W-1:0] const1;
  request_t                      req_p5;

  assign ctrl = i_instr.ctrl;
  assign request_p5 = i_pkt || i_ctrl_write || i_ctrl_read;
  assign replace_p5 = i_ctrl_write || (i_ctrl_read && i_ctrl_clear);
  assign unit_shift = UNIT_SHIFT_W'(BYTE_SHIFT) + UNIT_SHIFT_W'(ctrl.width) +
      UNIT_SHIFT_W'(ctrl.paired);
  // bits shifted out past the array wrap the unit's row modulo 4096
  assign bit_addr = BIT_ADDR_W'(i_index) << unit_shift;
  assign cell_bits = OFFSET_W'(8) << ctrl.width;

  always_comb begin
    case (ctrl.width)
      CELL_8:  cell_mask = CELL_W'({8{1'b1}});
      CELL_16: cell_mask = CELL_W'({16{1'b1}});
      CELL_32: cell_mask = CELL_W'({32{1'b1}});
      default: cell_mask = '1;
    endcase
  end

  assign operand = CELL_W'(i_operand) & cell_mask;
  assign const0  = CELL_W'($signed(i_instr.const0)) & cell_mask;
  assign const1  = CELL_W'($signed(i_instr.const1)) & cell_mask;

  always_comb begin
    logic [NUM_CMP-1:0] cmp_hi;
    logic [NUM_CMP-1:0] cmp_phv;
    logic [NUM_CMP-1:0][CELL_W-1:0] cmp_const;

    cmp_hi           = {ctrl.cmp1_hi, ctrl.cmp0_hi};
    cmp_phv          = {ctrl.cmp1_phv, ctrl.cmp0_phv};
    cmp_const        = {const1, const0};

    req_p5.row       = i_pkt ? bit_addr[OFFSET_W+:ROW_IDX_W] : i_ctrl_row;
    req_p5.width     = ctrl.width;
    req_p5.cell_mask = cell_mask;
    req_p5.hi_mask   = ctrl.paired ? cell_mask : '0;
    req_p5.lo_offset = bit_addr[OFFSET_W-1:0];
    req_p5.hi_offset = bit_addr[OFFSET_W-1:0] + cell_bits;
    for (int c = 0; c < NUM_CMP; c++) begin
      req_p5.left_offset[c] = cmp_hi[c] ? req_p5.hi_offset : req_p5.lo_offset;
      req_p5.left_mask[c] = cmp_hi[c] ? req_p5.hi_mask : cell_mask;
      req_p5.right[c] = cmp_phv[c] ? operand : cmp_const[c];
    end
    req_p5.cmp_op = {ctrl.cmp1_op, ctrl.cmp0_op};
    req_p5.lo_cond = ctrl.lo_cond;
    req_p5.hi_cond = ctrl.hi_cond;
    req_p5.lo_op = ctrl.lo_op;
    // a single cell has no hi to update, and its new hi reads as zero
    req_p5.hi_op = ctrl.paired ? ctrl.hi_op : SUPD_KEEP;
    req_p5.lo_x = ctrl.lo_phv ? operand : const0;
    req_p5.hi_x = ctrl.hi_phv ? operand : const1;
    req_p5.lo_field = i_pkt ? SALU_ROW_W'(cell_mask) << req_p5.lo_offset : '0;
    req_p5.hi_field = i_pkt ? SALU_ROW_W'(req_p5.hi_mask) << req_p5.hi_offset : '0;
    req_p5.out_sel = ctrl.out_sel;
    req_p5.out_write = (ctrl.out_sel != SOUT_NONE) && (32'(i_instr.out_cont) < NUM_CONT);
    req_p5.out_cont = i_instr.out_cont;
    req_p5.ctrl_data = i_ctrl_write ? i_ctrl_wdata : '0;
  end

  // the operand select is applied by the stage
  logic unused_operand_sel;

  assign unused_operand_sel = ^i_instr.operand;

  // forwarding source of the loop input, chosen one clock ahead
  logic                     pkt_p6_r;
  logic                     read_p6_r;
  logic                     replace_p6_r;
  logic                     request_p6_r;
  logic                     near_hit_p6_r;
  logic                     far_hit_p6_r;
  request_t                 req_p6_r;
  logic                     request_p7_r;
  logic                     write_p7_r;
  logic     [ROW_IDX_W-1:0] row_p7_r;
  logic                     near_hit_p5;
  logic                     far_hit_p5;

  assign near_hit_p5 = request_p5 && request_p6_r && (req_p6_r.row == req_p5.row);
  assign far_hit_p5  = request_p5 && request_p7_r && (row_p7_r == req_p5.row);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_p6_r      <= 1'b0;
      read_p6_r     <= 1'b0;
      replace_p6_r  <= 1'b0;
      request_p6_r  <= 1'b0;
      near_hit_p6_r <= 1'b0;
      far_hit_p6_r  <= 1'b0;
    end else begin
      pkt_p6_r      <= i_pkt;
      read_p6_r     <= i_ctrl_read;
      replace_p6_r  <= replace_p5;
      request_p6_r  <= request_p5;
      near_hit_p6_r <= near_hit_p5;
      far_hit_p6_r  <= far_hit_p5;
    end
  end

  always_ff @(posedge i_clk) begin
    req_p6_r <= req_p5;
  end

  // register array, read at position 5 and written from the loop register at position 7
  logic [SALU_ROW_W-1:0] ram_rdata;
  logic [SALU_ROW_W-1:0] loop_row_r;

  pzl_ram_1r1w #(
      .WIDTH(SALU_ROW_W),
      .DEPTH(ROWS)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (i_pkt || i_ctrl_read),
      .i_raddr(req_p5.row),
      .o_rdata(ram_rdata),
      .i_we   (write_p7_r),
      .i_waddr(row_p7_r),
      .i_wdata(loop_row_r)
  );

  // position 6: loop input, the slot ahead, the one before it, or the ram
  logic [SALU_ROW_W-1:0] written_row_r;
  logic [SALU_ROW_W-1:0] older_row;
  logic [SALU_ROW_W-1:0] row_in;

  assign older_row = far_hit_p6_r ? written_row_r : ram_rdata;
  assign row_in    = near_hit_p6_r ? loop_row_r : older_row;

  // cells and comparator inputs
  logic [ CELL_W-1:0] lo;
  logic [ CELL_W-1:0] hi;
  logic [NUM_CMP-1:0] cmp;
  logic               cond_lo;
  logic               cond_hi;

  assign lo = field_of(row_in, req_p6_r.lo_offset, req_p6_r.cell_mask);
  assign hi = field_of(row_in, req_p6_r.hi_offset, req_p6_r.hi_mask);

  for (genvar c = 0; c < NUM_CMP; c++) begin : g_cmp
    logic [CELL_W-1:0] left;

    assign left   = field_of(row_in, req_p6_r.left_offset[c], req_p6_r.left_mask[c]);
    assign cmp[c] = compare(salu_cmp_e'(req_p6_r.cmp_op[c]), left, req_p6_r.right[c]);
  end

  assign cond_lo = req_p6_r.lo_cond[cmp];
  assign cond_hi = req_p6_r.hi_cond[cmp];

  // updates
  logic [CELL_W-1:0] lo_new;
  logic [CELL_W-1:0] hi_new;

  pzl_salu_cell #(
      .CELL_W(CELL_W)
  ) u_lo (
      .i_cell (lo),
      .i_x    (req_p6_r.lo_x),
      .i_mask (req_p6_r.cell_mask),
      .i_width(req_p6_r.width),
      .i_op   (req_p6_r.lo_op),
      .i_cond (cond_lo),
      .o_value(lo_new)
  );

  pzl_salu_cell #(
      .CELL_W(CELL_W)
  ) u_hi (
      .i_cell (hi),
      .i_x    (req_p6_r.hi_x),
      .i_mask (req_p6_r.cell_mask),
      .i_width(req_p6_r.width),
      .i_op   (req_p6_r.hi_op),
      .i_cond (cond_hi),
      .o_value(hi_new)
  );

  // row written back; a control write or clear replaces all of it
  logic [SALU_ROW_W-1:0] row_new;

  always_comb begin
    if (replace_p6_r) begin
      row_new = req_p6_r.ctrl_data;
    end else begin
      row_new = (row_in & ~(req_p6_r.lo_field | req_p6_r.hi_field)) |
          (replicate(lo_new, req_p6_r.width) & req_p6_r.lo_field) |
          (replicate(hi_new, req_p6_r.width) & req_p6_r.hi_field);
    end
  end

  // output value
  logic [CELL_W-1:0] value;

  always_comb begin
    case (req_p6_r.out_sel)
      SOUT_OLD_LO: value = lo;
      SOUT_OLD_HI: value = hi;
      SOUT_NEW_LO: value = lo_new;
      SOUT_NEW_HI: value = hi_new;
      SOUT_CMP0:   value = CELL_W'(cmp[0]);
      SOUT_CMP1:   value = CELL_W'(cmp[1]);
      SOUT_COND:   value = CELL_W'(cond_lo);
      default:     value = '0;
    endcase
  end

  // position 7 registers
  logic                       pred_r;
  logic                       out_valid_r;
  cont_idx_t                  out_cont_r;
  logic      [          31:0] out_value_r;
  logic      [SALU_ROW_W-1:0] ctrl_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_p7_r <= 1'b0;
      write_p7_r   <= 1'b0;
      pred_r       <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      request_p7_r <= request_p6_r;
      write_p7_r   <= pkt_p6_r || replace_p6_r;
      pred_r       <= pkt_p6_r && (value != '0);
      out_valid_r  <= pkt_p6_r && req_p6_r.out_write;
    end
  end

  always_ff @(posedge i_clk) begin
    row_p7_r <= req_p6_r.row;
    if (request_p6_r) begin
      loop_row_r <= row_new;
    end
    if (request_p7_r) begin
      written_row_r <= loop_row_r;
    end
    if (pkt_p6_r) begin
      out_cont_r  <= req_p6_r.out_cont;
      out_value_r <= value[31:0];
    end
    if (read_p6_r) begin
      ctrl_rdata_r <= row_in;
    end
  end

  assign o_pred       = pred_r;
  assign o_out_valid  = out_valid_r;
  assign o_out_cont   = out_cont_r;
  assign o_out_value  = out_value_r;
  assign o_ctrl_rdata = ctrl_rdata_r;

`ifndef SYNTHESIS
  a_one_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_pkt, i_ctrl_write, i_ctrl_read}
  ))
  else $error("pzl_salu: two requests in one clock");

  a_clear_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ctrl_clear |-> i_ctrl_read)
  else $error("pzl_salu: read-and-clear without a read");

  a_write_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_p7_r |-> $past(
      i_pkt || i_ctrl_write || (i_ctrl_read && i_ctrl_clear), 2
  ))
  else $error("pzl_salu: row written without a request");

  a_write_is_loop_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_p7_r |-> (loop_row_r === $past(
      row_new
  )) && (row_p7_r == $past(
      req_p5.row, 2
  )))
  else $error("pzl_salu: written row is not the row the loop computed");

  a_outside_unit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (request_p6_r && !replace_p6_r) |->
      ((row_new & ~(req_p6_r.lo_field | req_p6_r.hi_field)) ===
       (row_in & ~(req_p6_r.lo_field | req_p6_r.hi_field))))
  else $error("pzl_salu: bits outside the unit changed");

  a_hit_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (near_hit_p6_r || far_hit_p6_r) |->
      request_p6_r)
  else $error("pzl_salu: forwarding without a request");

  a_pred_needs_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_pred || o_out_valid) |-> $past(
      i_pkt, 2
  ))
  else $error("pzl_salu: output without a packet");
`endif

endmodule
