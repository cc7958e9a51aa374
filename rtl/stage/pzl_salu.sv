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
  localparam int unsigned ROW_BYTES = SALU_ROW_W / 8;
  localparam int unsigned CELL_BYTES = CELL_W / 8;
  localparam int unsigned BYTE_IDX_W = $clog2(ROW_BYTES);
  localparam int unsigned CELL_BYTE_W = $clog2(CELL_BYTES);
  // lo and hi side by side, the loop's unit of forwarding
  localparam int unsigned UNIT_BYTES = 2 * CELL_BYTES;
  localparam int unsigned UNIT_W = 2 * CELL_W;

  typedef logic [UNIT_BYTES-1:0][UNIT_BYTES-1:0] overlay_t;

  // everything the loop needs, decoded at position 5
  typedef struct packed {
    logic [ROW_IDX_W-1:0]                      row;
    cell_width_e                               width;
    logic                                      paired;
    logic [CELL_W-1:0]                         cell_mask;
    logic [BYTE_IDX_W-1:0]                     lo_byte;
    logic [BYTE_IDX_W-1:0]                     hi_byte;
    logic [ROW_BYTES-1:0]                      lo_pick;
    logic [ROW_BYTES-1:0]                      hi_pick;
    logic [NUM_CMP-1:0]                        cmp_hi;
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

  // what the row merge after the loop needs
  typedef struct packed {
    cell_width_e           width;
    logic                  replace;
    logic [SALU_ROW_W-1:0] lo_field;
    logic [SALU_ROW_W-1:0] hi_field;
    logic [SALU_ROW_W-1:0] ctrl_data;
  } merge_t;

  // cell at a one-hot byte position of the row, masked to its width
  function automatic logic [CELL_W-1:0] extract(input logic [SALU_ROW_W-1:0] row,
                                                input logic [ROW_BYTES-1:0] pick,
                                                input logic [CELL_W-1:0] mask);
    logic [ ROW_BYTES-1:0][7:0] bytes;
    logic [CELL_BYTES-1:0][7:0] picked;
    bytes  = row;
    picked = '0;
    for (int j = 0; j < CELL_BYTES; j++) begin
      for (int o = 0; o < ROW_BYTES; o++) begin
        picked[j] |= {8{pick[o]}} & bytes[(o+j)%ROW_BYTES];
      end
    end
    return picked & mask;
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
  logic       [  BYTE_IDX_W-1:0] cell_bytes;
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
  assign cell_bytes = BYTE_IDX_W'(1) << ctrl.width;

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
    logic [NUM_CMP-1:0] cmp_phv;
    logic [NUM_CMP-1:0][CELL_W-1:0] cmp_const;

    cmp_phv          = {ctrl.cmp1_phv, ctrl.cmp0_phv};
    cmp_const        = {const1, const0};

    req_p5.row       = i_pkt ? bit_addr[OFFSET_W+:ROW_IDX_W] : i_ctrl_row;
    req_p5.width     = ctrl.width;
    req_p5.paired    = ctrl.paired;
    req_p5.cell_mask = cell_mask;
    req_p5.lo_byte   = bit_addr[BYTE_SHIFT+:BYTE_IDX_W];
    req_p5.hi_byte   = req_p5.lo_byte + cell_bytes;
    req_p5.lo_pick   = ROW_BYTES'(1) << req_p5.lo_byte;
    // a single cell has no hi, so nothing is picked and it reads as zero
    req_p5.hi_pick   = ctrl.paired ? ROW_BYTES'(1) << req_p5.hi_byte : '0;
    req_p5.cmp_hi    = {ctrl.cmp1_hi, ctrl.cmp0_hi};
    for (int c = 0; c < NUM_CMP; c++) begin
      req_p5.right[c] = cmp_phv[c] ? operand : cmp_const[c];
    end
    req_p5.cmp_op = {ctrl.cmp1_op, ctrl.cmp0_op};
    req_p5.lo_cond = ctrl.lo_cond;
    req_p5.hi_cond = ctrl.hi_cond;
    req_p5.lo_op = ctrl.lo_op;
    // and its new hi reads as zero too
    req_p5.hi_op = ctrl.paired ? ctrl.hi_op : SUPD_KEEP;
    req_p5.lo_x = ctrl.lo_phv ? operand : const0;
    req_p5.hi_x = ctrl.hi_phv ? operand : const1;
    req_p5.lo_field = i_pkt ? SALU_ROW_W'(cell_mask) << bit_addr[OFFSET_W-1:0] : '0;
    req_p5.hi_field = (i_pkt && ctrl.paired) ?
        SALU_ROW_W'(cell_mask) << (bit_addr[OFFSET_W-1:0] + (OFFSET_W'(8) << ctrl.width)) : '0;
    req_p5.out_sel = ctrl.out_sel;
    req_p5.out_write = (ctrl.out_sel != SOUT_NONE) && (32'(i_instr.out_cont) < NUM_CONT);
    req_p5.out_cont = i_instr.out_cont;
    // the one replacement value of the slot: the write data, or zero for a read-and-clear
    req_p5.ctrl_data = i_ctrl_write ? i_ctrl_wdata : '0;
  end

  // the operand select is applied by the stage
  logic unused_operand_sel;

  assign unused_operand_sel = ^i_instr.operand;

  // slot flags
  logic                     pkt_p6_r;
  logic                     read_p6_r;
  logic                     replace_p6_r;
  logic                     request_p6_r;
  logic                     near_hit_p6_r;
  logic                     far_hit_p6_r;
  logic                     pkt_p7_r;
  logic                     request_p7_r;
  logic                     write_p7_r;
  request_t                 req_p6_r;
  merge_t                   merge_p7_r;
  logic     [ROW_IDX_W-1:0] row_p7_r;
  logic                     near_hit_p5;
  logic                     far_hit_p5;

  assign near_hit_p5 = request_p5 && request_p6_r && (req_p6_r.row == req_p5.row);
  assign far_hit_p5  = request_p5 && request_p7_r && (row_p7_r == req_p5.row) && !near_hit_p5;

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
    req_p6_r             <= req_p5;
    row_p7_r             <= req_p6_r.row;
    merge_p7_r.width     <= req_p6_r.width;
    merge_p7_r.replace   <= replace_p6_r;
    merge_p7_r.lo_field  <= req_p6_r.lo_field;
    merge_p7_r.hi_field  <= req_p6_r.hi_field;
    merge_p7_r.ctrl_data <= req_p6_r.ctrl_data;
  end

  // register array, read at position 5 and written from the row merge at position 7
  logic [SALU_ROW_W-1:0] ram_rdata;
  logic [SALU_ROW_W-1:0] row_write;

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
      .i_wdata(row_write)
  );

  // position 6: whole row before the slot, from the slot ahead, the one before it, or the ram
  logic [SALU_ROW_W-1:0] written_row_r;
  logic [SALU_ROW_W-1:0] row_in;

  always_comb begin
    if (near_hit_p6_r) begin
      row_in = row_write;
    end else if (far_hit_p6_r) begin
      row_in = written_row_r;
    end else begin
      row_in = ram_rdata;
    end
  end

  // Row of the next slot's cells, chosen a clock ahead by its hit. The bytes that
  // the slot ahead updates come from the loop registers instead.
  logic     [SALU_ROW_W-1:0] base_row;
  logic     [SALU_ROW_W-1:0] base_row_r;
  logic                      forwarded_p6_r;
  overlay_t                  overlay;
  overlay_t                  overlay_r;

  assign base_row = !near_hit_p5 ? row_write : replace_p6_r ? req_p6_r.ctrl_data : row_in;

  always_comb begin
    logic [BYTE_IDX_W-1:0] at;
    logic [BYTE_IDX_W-1:0] from_lo;
    logic [BYTE_IDX_W-1:0] from_hi;
    logic                  live;

    overlay = '0;
    for (int j = 0; j < UNIT_BYTES; j++) begin
      live    = (BYTE_IDX_W'(j % CELL_BYTES) < cell_bytes) && ((j < CELL_BYTES) || ctrl.paired);
      at      = ((j < CELL_BYTES) ? req_p5.lo_byte : req_p5.hi_byte) + BYTE_IDX_W'(j % CELL_BYTES);
      from_lo = at - req_p6_r.lo_byte;
      from_hi = at - req_p6_r.hi_byte;
      if (i_pkt && pkt_p6_r && near_hit_p5 && live) begin
        if (from_lo < (BYTE_IDX_W'(1) << req_p6_r.width)) begin
          overlay[j][{1'b0, from_lo[CELL_BYTE_W-1:0]}] = 1'b1;
        end else if (req_p6_r.paired && (from_hi < (BYTE_IDX_W'(1) << req_p6_r.width))) begin
          overlay[j][{1'b1, from_hi[CELL_BYTE_W-1:0]}] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forwarded_p6_r <= 1'b0;
      overlay_r      <= '0;
    end else begin
      forwarded_p6_r <= near_hit_p5 || far_hit_p5;
      overlay_r      <= overlay;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pkt) begin
      base_row_r <= base_row;
    end
  end

  // Position 6 is the loop clock. From the loop registers it holds the byte
  // select, one level of compare or add and the update selects. The ram data
  // takes the extract instead and joins at the last select before the arithmetic.
  logic [CELL_W-1:0] lo_new_r;
  logic [CELL_W-1:0] hi_new_r;
  logic [UNIT_W-1:0] loop_cells;
  logic [UNIT_W-1:0] ram_cells;
  logic [UNIT_W-1:0] cells;
  logic [CELL_W-1:0] lo;
  logic [CELL_W-1:0] hi;

  always_comb begin
    logic [UNIT_BYTES-1:0][7:0] base;
    logic [UNIT_BYTES-1:0][7:0] fresh;
    logic [UNIT_BYTES-1:0][7:0] result;

    base = {
      extract(base_row_r, req_p6_r.hi_pick, req_p6_r.cell_mask),
      extract(base_row_r, req_p6_r.lo_pick, req_p6_r.cell_mask)
    };
    fresh = {hi_new_r, lo_new_r};
    for (int j = 0; j < UNIT_BYTES; j++) begin
      result[j] = (|overlay_r[j]) ? '0 : base[j];
      for (int k = 0; k < UNIT_BYTES; k++) begin
        result[j] |= {8{overlay_r[j][k]}} & fresh[k];
      end
    end
    loop_cells = result;
  end

  assign ram_cells = {
    extract(ram_rdata, req_p6_r.hi_pick, req_p6_r.cell_mask),
    extract(ram_rdata, req_p6_r.lo_pick, req_p6_r.cell_mask)
  };
  assign cells = forwarded_p6_r ? loop_cells : ram_cells;
  assign lo = cells[CELL_W-1:0];
  assign hi = cells[UNIT_W-1:CELL_W];

  // comparators
  logic [NUM_CMP-1:0] cmp;
  logic               cond_lo;
  logic               cond_hi;

  for (genvar c = 0; c < NUM_CMP; c++) begin : g_cmp
    logic [CELL_W-1:0] left;

    assign left   = req_p6_r.cmp_hi[c] ? hi : lo;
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

  always_ff @(posedge i_clk) begin
    if (pkt_p6_r) begin
      lo_new_r <= lo_new;
      hi_new_r <= hi_new;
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

  // position 7: new cells merged into the row, or the row replaced by a control slot
  logic [SALU_ROW_W-1:0] prior_p7_r;

  always_ff @(posedge i_clk) begin
    if (request_p6_r) begin
      prior_p7_r <= row_in;
    end
    if (request_p7_r) begin
      written_row_r <= row_write;
    end
  end

  always_comb begin
    if (merge_p7_r.replace) begin
      row_write = merge_p7_r.ctrl_data;
    end else begin
      row_write = (prior_p7_r & ~(merge_p7_r.lo_field | merge_p7_r.hi_field)) |
          (replicate(lo_new_r, merge_p7_r.width) & merge_p7_r.lo_field) |
          (replicate(hi_new_r, merge_p7_r.width) & merge_p7_r.hi_field);
    end
  end

  // position 7 registers
  logic                       pred_r;
  logic                       out_valid_r;
  cont_idx_t                  out_cont_r;
  logic      [          31:0] out_value_r;
  logic      [SALU_ROW_W-1:0] ctrl_rdata_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pkt_p7_r     <= 1'b0;
      request_p7_r <= 1'b0;
      write_p7_r   <= 1'b0;
      pred_r       <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      pkt_p7_r     <= pkt_p6_r;
      request_p7_r <= request_p6_r;
      write_p7_r   <= pkt_p6_r || replace_p6_r;
      pred_r       <= pkt_p6_r && (value != '0);
      out_valid_r  <= pkt_p6_r && req_p6_r.out_write;
    end
  end

  always_ff @(posedge i_clk) begin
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
  // the ram's write port one clock back, kept apart from the hit logic
  logic                  shadow_we_r;
  logic [ ROW_IDX_W-1:0] shadow_waddr_r;
  logic [SALU_ROW_W-1:0] shadow_wdata_r;
  logic [SALU_ROW_W-1:0] shadow_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_we_r <= 1'b0;
    end else begin
      shadow_we_r <= write_p7_r;
    end
    shadow_waddr_r <= row_p7_r;
    shadow_wdata_r <= row_write;
  end

  always_comb begin
    if (write_p7_r && (row_p7_r == req_p6_r.row)) begin
      shadow_row = row_write;
    end else if (shadow_we_r && (shadow_waddr_r == req_p6_r.row)) begin
      shadow_row = shadow_wdata_r;
    end else begin
      shadow_row = ram_rdata;
    end
  end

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

  a_row_is_last_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pkt_p6_r || read_p6_r) |->
      (row_in === shadow_row))
  else $error("pzl_salu: row before the slot differs from the last write of that row");

  a_cells_from_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pkt_p6_r |-> (cells === {extract(
      row_in, req_p6_r.hi_pick, req_p6_r.cell_mask
  ), extract(
      row_in, req_p6_r.lo_pick, req_p6_r.cell_mask
  )}))
  else $error("pzl_salu: forwarded cells differ from the row the ram would return");

  a_overlay_after_packet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|overlay_r) |->
      (pkt_p6_r && pkt_p7_r && near_hit_p6_r))
  else $error("pzl_salu: cell bytes taken from a slot that updated no cell");

  for (genvar j = 0; j < UNIT_BYTES; j++) begin : g_overlay_check
    a_one_source :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(overlay_r[j]))
    else $error("pzl_salu: cell byte %0d taken from two bytes", j);
  end

  a_outside_unit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (request_p7_r && !merge_p7_r.replace)
      |-> ((row_write & ~(merge_p7_r.lo_field | merge_p7_r.hi_field)) ===
           (prior_p7_r & ~(merge_p7_r.lo_field | merge_p7_r.hi_field))))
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
