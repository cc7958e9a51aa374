package pzl_model_stage_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;

  // latency parts in clocks
  localparam int unsigned LAT_INGRESS = 2;
  localparam int unsigned LAT_PARSER_SHALLOW = 18;
  localparam int unsigned LAT_PARSER_DEEP = 38;
  localparam int unsigned LAT_STAGE0 = 9;
  localparam int unsigned LAT_DEPARSER = 8;

  function automatic int unsigned dependency_clocks(bit [1:0] setting);
    case (setting)
      2'd1: return 3;
      2'd2: return 1;
      default: return 9;
    endcase
  endfunction

  // ternary entry words: value, mask, {valid, res_idx, ad_addr, action}, {next_en, next_table}
  localparam int unsigned TERN_FIELDS_LSB = 2 * TERN_W;
  localparam int unsigned TERN_NEXT_LSB = TERN_FIELDS_LSB + 32;
  localparam int unsigned TERN_PAIR_FIELDS_LSB = 4 * TERN_W;
  localparam int unsigned TERN_PAIR_NEXT_LSB = TERN_PAIR_FIELDS_LSB + 32;

  function automatic bit tern_fields_valid(bit [31:0] fields);
    return fields[31];
  endfunction

  function automatic bit tern_half_match(bit valid, bit [TERN_W-1:0] value, bit [TERN_W-1:0] mask,
                                         bit [TERN_W-1:0] half);
    return valid && ((half ^ value) & mask) == '0;
  endfunction

  function automatic bit tern_chained(bit [5:0] len);
    return len > TERN_HALF_BYTES;
  endfunction

  // ternary region as start to stop - 1, in entries or in pairs
  function automatic void tern_region(input bit [5:0] len, input bit [7:0] first,
                                      input bit [7:0] count, output int unsigned start,
                                      output int unsigned stop, output bit clipped);
    int unsigned total;
    total   = tern_chained(len) ? TERN_PAIRS : TERN_ENTRIES;
    clipped = 0;
    if (count == 0) begin
      start = 0;
      stop  = total;
      return;
    end
    start = first;
    stop  = int'(first) + int'(count);
    if (stop > total) begin
      clipped = 1;
      stop = total;
    end
    if (start > stop) start = stop;
  endfunction

  // gateway

  function automatic bit gw_compare(bit [2:0] op, bit [31:0] a, bit [31:0] b, bit [31:0] mask,
                                    bit a_valid);
    case (op)
      3'd0: return (a & mask) == (b & mask);
      3'd1: return (a & mask) != (b & mask);
      3'd2: return (a & mask) < (b & mask);
      3'd3: return (a & mask) > (b & mask);
      3'd4: return a_valid;
      3'd6: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // stateful alu

  function automatic bit [63:0] cell_mask(int unsigned width);
    return (width >= 64) ? 64'hFFFF_FFFF_FFFF_FFFF : ((64'h1 << width) - 1);
  endfunction

  function automatic int unsigned cell_width(bit [1:0] width_code);
    return 8 << width_code;
  endfunction

  function automatic salu_instr_t salu_decode(bit [31:0] ctrl, bit [31:0] const0, bit [31:0] const1,
                                              bit [31:0] oper);
    salu_instr_t instr;
    instr = '0;
    instr.ctrl.width = cell_width_e'(ctrl[1:0]);
    instr.ctrl.paired = ctrl[2];
    instr.ctrl.cmp0_op = salu_cmp_e'(ctrl[5:3]);
    instr.ctrl.cmp0_hi = ctrl[6];
    instr.ctrl.cmp0_phv = ctrl[7];
    instr.ctrl.cmp1_op = salu_cmp_e'(ctrl[10:8]);
    instr.ctrl.cmp1_hi = ctrl[11];
    instr.ctrl.cmp1_phv = ctrl[12];
    instr.ctrl.lo_op = salu_upd_e'(ctrl[15:13]);
    instr.ctrl.lo_phv = ctrl[16];
    instr.ctrl.hi_op = salu_upd_e'(ctrl[19:17]);
    instr.ctrl.hi_phv = ctrl[20];
    instr.ctrl.out_sel = salu_out_e'(ctrl[23:21]);
    instr.ctrl.lo_cond = ctrl[27:24];
    instr.ctrl.hi_cond = ctrl[31:28];
    instr.const0 = const0;
    instr.const1 = const1;
    instr.operand = oper[7:0];
    instr.out_cont = oper[15:8];
    return instr;
  endfunction

  // row and bit offset of unit n
  function automatic void salu_place(bit [1:0] width_code, bit paired, int unsigned unit,
                                     output int unsigned row, output int unsigned offset);
    longint unsigned position;
    int unsigned unit_bits;
    unit_bits = cell_width(width_code) * (paired ? 2 : 1);
    position = longint'(unit) * unit_bits;
    row = int'((position / SALU_ROW_W) % SALU_ROWS);
    offset = int'(position % SALU_ROW_W);
  endfunction

  function automatic bit salu_compare(bit [2:0] op, bit [63:0] left, bit [63:0] right);
    case (op)
      3'd0: return 1'b0;
      3'd1: return 1'b1;
      3'd2: return left == right;
      3'd3: return left != right;
      3'd4: return left < right;
      3'd5: return left >= right;
      3'd6: return left > right;
      default: return left <= right;
    endcase
  endfunction

  function automatic bit [63:0] salu_update(bit [2:0] op, int unsigned width, bit [63:0] current,
                                            bit [63:0] x);
    bit [63:0] mask;
    bit [64:0] sum;
    bit [63:0] result;
    mask = cell_mask(width);
    current &= mask;
    x &= mask;
    case (op)
      3'd1: result = x;
      3'd2: result = current + x;
      3'd3: result = current - x;
      3'd4: begin
        sum = {1'b0, current} + {1'b0, x};
        result = (sum > {1'b0, mask}) ? mask : sum[63:0];
      end
      3'd5: result = (current < x) ? 64'h0 : current - x;
      3'd6: result = x - current;
      default: result = current;
    endcase
    return result & mask;
  endfunction

  // one read-modify-write of a unit; has_value is clear when the output is none
  function automatic void salu_execute(input salu_instr_t instr, input bit [31:0] operand,
                                       input bit [SALU_ROW_W-1:0] row_in, input int unsigned offset,
                                       output bit [SALU_ROW_W-1:0] row_out, output bit [63:0] value,
                                       output bit has_value);
    int unsigned width;
    bit [63:0] mask;
    bit [63:0] lo;
    bit [63:0] hi;
    bit [63:0] p;
    bit [63:0] c0;
    bit [63:0] c1;
    bit [63:0] new_lo;
    bit [63:0] new_hi;
    bit cmp0;
    bit cmp1;
    bit cond_lo;
    bit cond_hi;
    int unsigned select;
    bit [SALU_ROW_W-1:0] field;

    width = cell_width(instr.ctrl.width);
    mask = cell_mask(width);
    lo = 64'(row_in >> offset) & mask;
    hi = instr.ctrl.paired ? (64'(row_in >> (offset + width)) & mask) : 64'h0;
    p = 64'(operand) & mask;
    c0 = {{32{instr.const0[31]}}, instr.const0} & mask;
    c1 = {{32{instr.const1[31]}}, instr.const1} & mask;

    cmp0 = salu_compare(instr.ctrl.cmp0_op, instr.ctrl.cmp0_hi ? hi : lo,
                        instr.ctrl.cmp0_phv ? p : c0);
    cmp1 = salu_compare(instr.ctrl.cmp1_op, instr.ctrl.cmp1_hi ? hi : lo,
                        instr.ctrl.cmp1_phv ? p : c1);
    select = 2 * cmp1 + cmp0;
    cond_lo = instr.ctrl.lo_cond[select];
    cond_hi = instr.ctrl.hi_cond[select];

    new_lo = cond_lo ? salu_update(instr.ctrl.lo_op, width, lo, instr.ctrl.lo_phv ? p : c0) : lo;
    new_hi = hi;
    if (instr.ctrl.paired && cond_hi)
      new_hi = salu_update(instr.ctrl.hi_op, width, hi, instr.ctrl.hi_phv ? p : c1);

    row_out = row_in;
    field   = SALU_ROW_W'(mask) << offset;
    row_out = (row_out & ~field) | (SALU_ROW_W'(new_lo) << offset);
    if (instr.ctrl.paired) begin
      field   = SALU_ROW_W'(mask) << (offset + width);
      row_out = (row_out & ~field) | (SALU_ROW_W'(new_hi) << (offset + width));
    end

    has_value = 1'b1;
    case (instr.ctrl.out_sel)
      3'd1: value = lo;
      3'd2: value = hi;
      3'd3: value = new_lo;
      3'd4: value = new_hi;
      3'd5: value = 64'(cmp0);
      3'd6: value = 64'(cmp1);
      3'd7: value = 64'(cond_lo);
      default: begin
        value = 64'h0;
        has_value = 1'b0;
      end
    endcase
  endfunction

  // predicate bit of a SALU output
  function automatic bit salu_pred(bit has_value, bit [63:0] value, bit [1:0] width_code);
    return has_value && (value & cell_mask(cell_width(width_code))) != 0;
  endfunction

  // counters

  function automatic bit [COUNTER_ROW_W-1:0] counter_update(bit [COUNTER_ROW_W-1:0] row,
                                                            bit [PKT_LEN_W-1:0] length);
    bit [63:0] packets;
    bit [63:0] bytes;
    packets = row[63:0] + 64'd1;
    bytes   = row[127:64] + 64'(length);
    return {bytes, packets};
  endfunction

  // two-rate three-color meter, buckets in units of 2^-16 byte

  localparam longint unsigned ELAPSED_LIMIT = (longint'(1) << 24) - 1;

  function automatic longint unsigned meter_refill(longint unsigned elapsed, bit [15:0] rate);
    return (elapsed * longint'(rate[11:0])) << rate[15:12];
  endfunction

  function automatic void meter_execute(
      input bit [METER_ROW_W-1:0] row_in, input bit [47:0] now, input bit [PKT_LEN_W-1:0] length,
      input bit [1:0] pre_bits, output bit [METER_ROW_W-1:0] row_out, output bit [1:0] color);
    longint unsigned tc;
    longint unsigned tp;
    longint unsigned cap_c;
    longint unsigned cap_p;
    longint unsigned elapsed;
    longint unsigned size;
    bit [47:0] gap;
    bit [1:0] pre;

    gap = now - row_in[127:80];
    elapsed = gap[47] ? 0 : longint'(gap);
    if (elapsed > ELAPSED_LIMIT) elapsed = ELAPSED_LIMIT;

    cap_c = longint'(row_in[183:160]) << 16;
    cap_p = longint'(row_in[207:184]) << 16;
    tc = longint'(row_in[39:0]) + meter_refill(elapsed, row_in[143:128]);
    tp = longint'(row_in[79:40]) + meter_refill(elapsed, row_in[159:144]);
    if (tc > cap_c) tc = cap_c;
    if (tp > cap_p) tp = cap_p;

    size = longint'(length) << 16;
    pre  = row_in[208] ? pre_bits : 2'd0;
    if (pre >= 2 || tp < size) begin
      color = COLOR_RED;
    end else if (pre == 1 || tc < size) begin
      color = COLOR_YELLOW;
      tp -= size;
    end else begin
      color = COLOR_GREEN;
      tc -= size;
      tp -= size;
    end

    row_out = row_in;
    row_out[39:0] = tc[39:0];
    row_out[79:40] = tp[39:0];
    row_out[127:80] = now;
  endfunction

endpackage
