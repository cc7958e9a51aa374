module pzl_test_prog_match
  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;
  import pzl_tb_pkg::*;
();

  typedef bit [PHV_BITS-1:0] phv_bits_t;
  typedef bit [NUM_CONT-1:0] phv_valid_t;
  typedef int unsigned sel_list_t[$];

  // containers emitted in a fixed layout, each behind the always valid parser error container
  int unsigned observe_list[$];

  // software copy of the ternary entries written since reset
  tern_entry_t tern_shadow[NUM_STAGES][TERN_ENTRIES];

  function automatic void forget();
    for (int k = 0; k < NUM_STAGES; k++) begin
      for (int i = 0; i < TERN_ENTRIES; i++) tern_shadow[k][i] = '0;
    end
    observe_list.delete();
  endfunction

  initial forget();

  // deparser program

  task automatic load_observe(input int unsigned conts[$]);
    /*verilator no_inline_task*/
    int unsigned bytes = 0;
    observe_list = conts;
    foreach (conts[i]) begin
      tb.u_drv.wr(DEPARSER_BASE + 20'(DREG_EMIT) + 20'(4 * i), {
                  1'b1, 15'd0, 8'(C_PARSE_ERR), 8'(conts[i])});
      bytes += cont_bytes(cont_idx_t'(conts[i]));
    end
    tb.u_drv.check(bytes <= HDR_BYTES, "observed containers do not fit the header");
  endtask

  function automatic bit observed(input bit [HDR_BITS-1:0] hdr, input int unsigned cont,
                                  output bit [31:0] value);
    int unsigned offset = 0;
    value = '0;
    foreach (observe_list[i]) begin
      int unsigned width = cont_bytes(cont_idx_t'(observe_list[i]));
      if (observe_list[i] == cont) begin
        value = 32'(get_field(hdr, offset, width));
        return 1'b1;
      end
      offset += width;
    end
    return 1'b0;
  endfunction

  // plain IPv4 flows through the parse graph of pzl_test_prog

  function automatic pkt_desc_t plain_flow();
    pkt_desc_t d;
    d = tb.u_test.u_prog.base_desc();
    d.vlans = 0;
    d.ethertype = 16'h0800;
    d.ip_version = 4'd4;
    d.dst_ip = {8'd10, 8'($urandom_range(3, 0)), 16'($urandom)};
    d.src_ip = {8'd192, 8'd168, 8'($urandom_range(3, 0)), 8'($urandom)};
    d.sport = 16'(1000 + $urandom_range(3, 0));
    d.dport = 16'(2000 + $urandom_range(3, 0));
    d.proto = ($urandom_range(99, 0) < 80) ? 8'd17 : 8'd6;
    d.ttl = 8'($urandom_range(255, 1));
    d.pkt_len = $urandom_range(1518, 64);
    return d;
  endfunction

  function automatic void put_cont(ref phv_bits_t data, input int unsigned cont,
                                   input bit [31:0] value);
    int unsigned base = cont_byte_base(cont_idx_t'(cont));
    for (int unsigned b = 0; b < cont_bytes(cont_idx_t'(cont)); b++)
    data[8*(base+b)+:8] = value[8*b+:8];
  endfunction

  function automatic bit [31:0] get_cont(phv_bits_t data, int unsigned cont);
    bit [31:0] value = '0;
    int unsigned base;
    if (cont >= NUM_CONT) return value;
    base = cont_byte_base(cont_idx_t'(cont));
    for (int unsigned b = 0; b < cont_bytes(cont_idx_t'(cont)); b++)
    value[8*b+:8] = data[8*(base+b)+:8];
    return value;
  endfunction

  // containers of a plain flow after the parser, and their valid bits
  function automatic void parsed_phv(input pkt_desc_t d, output phv_bits_t data,
                                     output phv_valid_t valid);
    data  = '0;
    valid = '0;
    put_cont(data, H_BASE + 0, 32'(d.dst_mac[47:32]));
    put_cont(data, H_BASE + 1, 32'(d.dst_mac[31:16]));
    put_cont(data, H_BASE + 2, 32'(d.dst_mac[15:0]));
    put_cont(data, H_BASE + 3, 32'(d.src_mac[47:32]));
    put_cont(data, H_BASE + 4, 32'(d.src_mac[31:16]));
    put_cont(data, H_BASE + 5, 32'(d.src_mac[15:0]));
    put_cont(data, H_BASE + 6, 32'(d.ethertype));
    put_cont(data, W_BASE + 0, {d.ip_version, 4'd5, 8'h00, 16'(d.pkt_len - 14)});
    put_cont(data, W_BASE + 1, 32'h1234_4000);
    put_cont(data, B_BASE + 0, 32'(d.ttl));
    put_cont(data, B_BASE + 1, 32'(d.proto));
    put_cont(data, H_BASE + 7, 32'h0000_BEEF);
    put_cont(data, W_BASE + 2, d.src_ip);
    put_cont(data, W_BASE + 3, d.dst_ip);
    for (int i = 0; i <= 7; i++) valid[H_BASE+i] = 1'b1;
    valid[W_BASE+0] = 1'b1;
    valid[W_BASE+1] = 1'b1;
    valid[B_BASE+0] = 1'b1;
    valid[B_BASE+1] = 1'b1;
    valid[W_BASE+2] = 1'b1;
    valid[W_BASE+3] = 1'b1;
    if (d.proto == 8'd17) begin
      put_cont(data, H_BASE + 8, 32'(d.sport));
      put_cont(data, H_BASE + 9, 32'(d.dport));
      put_cont(data, H_BASE + 10, 32'(d.pkt_len - 34));
      for (int i = 8; i <= 11; i++) valid[H_BASE+i] = 1'b1;
    end
    put_cont(data, C_PKT_LEN, 32'(d.pkt_len));
    valid[C_PKT_LEN] = 1'b1;
  endfunction

  function automatic bit [TERN_KEY_W-1:0] key_of(phv_bits_t data, sel_list_t sel, int unsigned len);
    bit [TERN_KEY_W-1:0] key = '0;
    int unsigned n = (len > TERN_KEY_BYTES) ? TERN_KEY_BYTES : len;
    for (int unsigned j = 0; j < n; j++) key[8*j+:8] = data[8*sel[j]+:8];
    return key;
  endfunction

  // the PHV bytes of a container, most significant first
  function automatic sel_list_t bytes_of(int unsigned cont);
    sel_list_t s;
    for (int k = int'(cont_bytes(cont_idx_t'(cont))) - 1; k >= 0; k--)
    s.push_back(phv_byte(cont, k));
    return s;
  endfunction

  function automatic sel_list_t bytes_of_list(int unsigned conts[$]);
    sel_list_t s;
    foreach (conts[i]) s = {s, bytes_of(conts[i])};
    return s;
  endfunction

  // stage registers; a banked write is left out when the shadow bank already holds the value

  task automatic stage_put(input int unsigned stage, input logic [11:0] offset,
                           input logic [31:0] data);
    /*verilator no_inline_task*/
    bit shadow;
    logic [31:0] held;
    shadow = !tb.u_drv.bank_active(stage);
    held   = '0;
    if (tb.u_drv.stage_reg_shadow[stage][shadow].exists(int'(offset)))
      held = tb.u_drv.stage_reg_shadow[stage][shadow][int'(offset)];
    if (offset < SREG_BANKED_END && held == data) return;
    tb.u_drv.stage_write(stage, offset, data);
  endtask

  task automatic stage_setup(input int unsigned stage, input bit enable, input match_kind_e kind,
                             input int unsigned hit_next, input int unsigned miss_next,
                             input int unsigned miss_action, input int unsigned miss_ad,
                             input int unsigned miss_res);
    /*verilator no_inline_task*/
    stage_put(stage, SREG_TABLE_CTRL, {29'd0, kind, enable});
    stage_put(stage, SREG_NEXT_TABLE, {24'd0, 4'(miss_next), 4'(hit_next)});
    stage_put(stage, SREG_MISS_ACTION, {12'd0, 12'(miss_ad), 3'd0, 5'(miss_action)});
    stage_put(stage, SREG_MISS_RESOURCE, 32'(miss_res));
  endtask

  task automatic tern_select(input int unsigned stage, input sel_list_t sel,
                             input int unsigned len);
    /*verilator no_inline_task*/
    stage_put(stage, SREG_TERN_KEY, 32'(len));
    for (int j = 0; j < sel.size() && j < TERN_KEY_BYTES; j++)
      stage_put(stage, SREG_TERN_KEY_SEL + 12'(4 * j), 32'(sel[j]));
  endtask

  task automatic exact_select(input int unsigned stage, input sel_list_t sel,
                              input int unsigned len, input bit [31:0] seed0,
                              input bit [31:0] seed1);
    /*verilator no_inline_task*/
    stage_put(stage, SREG_EXACT_KEY, 32'(len));
    for (int j = 0; j < sel.size() && j < EXACT_KEY_BYTES; j++)
      stage_put(stage, SREG_EXACT_KEY_SEL + 12'(4 * j), 32'(sel[j]));
    stage_put(stage, SREG_HASH_SEED0, seed0);
    stage_put(stage, SREG_HASH_SEED1, seed1);
    stage_put(stage, SREG_WAY0_ROWS, 32'h0000_07FF);
    stage_put(stage, SREG_WAY1_ROWS, 32'h0000_07FF);
  endtask

  task automatic action_map(input int unsigned stage, input action_map_t map[NUM_ACTIONS]);
    /*verilator no_inline_task*/
    for (int m = 0; m < NUM_ACTIONS / 4; m++) begin
      stage_put(stage, SREG_ACTION_MAP + 12'(4 * m), {map[4*m+3], map[4*m+2], map[4*m+1], map[4*m]
                });
    end
  endtask

  task automatic gateway(input int unsigned stage, input gw_cfg_t gw);
    /*verilator no_inline_task*/
    stage_put(stage, SREG_GW_CTRL, {24'd0, gw.skip_next, 3'd0, gw.enable});
    stage_put(stage, SREG_GW_TABLE, gw.table_bits);
    for (int c = 0; c < GW_CMPS; c++) begin
      stage_put(stage, SREG_GW_CMP + 12'(16 * c), {
                12'd0, gw.cmp[c].b_cont, gw.cmp[c].op, gw.cmp[c].b_sel, gw.cmp[c].a_sel});
      stage_put(stage, SREG_GW_CMP + 12'(16 * c + 4), gw.cmp[c].mask);
      stage_put(stage, SREG_GW_CMP + 12'(16 * c + 8), gw.cmp[c].constant);
    end
  endtask

  // action data whose every field names its stage, row and field
  function automatic bit [31:0] tag_value(int unsigned stage, int unsigned row, int unsigned field);
    return {4'(stage), 12'(row), 4'(field % 8), 12'hA5C};
  endfunction

  task automatic ad_tags(input int unsigned stage, input int unsigned row);
    /*verilator no_inline_task*/
    logic [AD_W-1:0] data;
    for (int f = 0; f < AD_W / 32; f++) data[32*f+:32] = tag_value(stage, row, f);
    tb.u_drv.ad_write(stage, row, data);
  endtask

  // action a of the stage writes field a of its action-data row into the container
  task automatic tag_instr(input int unsigned stage, input int unsigned action,
                           input int unsigned cont);
    /*verilator no_inline_task*/
    vliw_slot_t slots[NUM_CONT];
    foreach (slots[i]) slots[i] = '0;
    slots[cont] = vslot(VOP_SET, BSRC_ACTION_DATA, 0, 0, 5'(action));
    tb.u_drv.instr_write(stage, action, slots);
  endtask

  // ternary entries

  task automatic tern_write(input int unsigned stage, input int unsigned index,
                            input tern_entry_t e);
    /*verilator no_inline_task*/
    tb.u_drv.table_write(stage, TBL_TCAM, 16'(index), CTRL_DATA_BITS'(e), 12);
    tern_shadow[stage][index] = e;
  endtask

  task automatic tern_pair_write(input int unsigned stage, input int unsigned pair,
                                 input tern_pair_t p);
    /*verilator no_inline_task*/
    tern_entry_t e;
    tb.u_drv.table_write(stage, TBL_TCAM_PAIR, 16'(pair), CTRL_DATA_BITS'(p), 22);
    e.act = p.act;
    e.mask = p.lo_mask;
    e.value = p.lo_value;
    tern_shadow[stage][2*pair] = e;
    e.mask = p.hi_mask;
    e.value = p.hi_value;
    tern_shadow[stage][2*pair+1] = e;
  endtask

  task automatic tern_read_check(input int unsigned stage, input int unsigned index,
                                 input bit clear = 1'b0);
    /*verilator no_inline_task*/
    logic [CTRL_DATA_BITS-1:0] data;
    logic [CTRL_DATA_BITS-1:0] expected;
    tb.u_drv.table_read(stage, TBL_TCAM, 16'(index), 12, clear, data);
    expected = CTRL_DATA_BITS'(tern_shadow[stage][index]);
    tb.u_drv.check(data[12*32-1:0] == expected[12*32-1:0], $sformatf(
                   "ternary read stage %0d entry %0d differs from the entry written", stage, index
                   ));
    if (clear) tern_shadow[stage][index] = '0;
  endtask

  task automatic tern_pair_read_check(input int unsigned stage, input int unsigned pair);
    /*verilator no_inline_task*/
    logic [CTRL_DATA_BITS-1:0] data;
    logic [CTRL_DATA_BITS-1:0] expected;
    tern_pair_t pair_data;
    tern_entry_t lo;
    tern_entry_t hi;
    tb.u_drv.table_read(stage, TBL_TCAM_PAIR, 16'(pair), 22, 1'b0, data);
    lo = tern_shadow[stage][2*pair];
    hi = tern_shadow[stage][2*pair+1];
    pair_data.lo_value = lo.value;
    pair_data.lo_mask = lo.mask;
    pair_data.hi_value = hi.value;
    pair_data.hi_mask = hi.mask;
    pair_data.act = lo.act;
    pair_data.act.valid = lo.act.valid && hi.act.valid;
    expected = CTRL_DATA_BITS'(pair_data);
    tb.u_drv.check(
        data[22*32-1:0] == expected[22*32-1:0], $sformatf(
        "chained ternary read stage %0d pair %0d differs from the entries written", stage, pair));
  endtask

  function automatic bit tern_match(int unsigned stage, int unsigned index, bit [TERN_W-1:0] half);
    tern_entry_t e = tern_shadow[stage][index];
    return e.act.valid && ((half ^ e.value) & e.mask) == '0;
  endfunction

  function automatic bit tern_value_match(int unsigned stage, int unsigned index,
                                          bit [TERN_W-1:0] half);
    tern_entry_t e = tern_shadow[stage][index];
    return ((half ^ e.value) & e.mask) == '0;
  endfunction

  // lowest matching entry or pair; what lost to it is noted for coverage
  function automatic bit tern_eval(input int unsigned stage, input bit [TERN_KEY_W-1:0] key,
                                   input int unsigned len, output int index,
                                   output tern_action_t act, output int unsigned match_count,
                                   output bit invalid_above, output bit half_above);
    index = -1;
    act = '0;
    match_count = 0;
    invalid_above = 1'b0;
    half_above = 1'b0;
    if (len <= TERN_HALF_BYTES) begin
      for (int i = 0; i < TERN_ENTRIES; i++) begin
        if (tern_match(stage, i, key[TERN_W-1:0])) begin
          match_count++;
          if (index < 0) begin
            index = i;
            act   = tern_shadow[stage][i].act;
          end
        end else if (index < 0 && tern_shadow[stage][i] != '0 && tern_value_match(
                stage, i, key[TERN_W-1:0]
            )) begin
          invalid_above = 1'b1;
        end
      end
    end else begin
      for (int p = 0; p < TERN_PAIRS; p++) begin
        bit lo;
        bit hi;
        lo = tern_match(stage, 2 * p, key[TERN_W-1:0]);
        hi = tern_match(stage, 2 * p + 1, key[TERN_KEY_W-1:TERN_W]);
        if (lo && hi) begin
          match_count++;
          if (index < 0) begin
            index = p;
            act   = tern_shadow[stage][2*p].act;
          end
        end else if (index < 0 && (lo || hi)) begin
          half_above = 1'b1;
        end
      end
    end
    return index >= 0;
  endfunction

  // random mask over the used key bytes, and a value with random bits where the mask is clear
  function automatic bit [TERN_W-1:0] random_mask(int unsigned used_bytes);
    bit [TERN_W-1:0] mask = '0;
    for (int unsigned j = 0; j < TERN_HALF_BYTES; j++) begin
      int unsigned pick = $urandom_range(99, 0);
      if (j >= used_bytes) mask[8*j+:8] = 8'($urandom);
      else if (pick < 55) mask[8*j+:8] = 8'hFF;
      else if (pick < 80) mask[8*j+:8] = 8'h00;
      else mask[8*j+:8] = 8'($urandom);
    end
    return mask;
  endfunction

  function automatic bit [TERN_W-1:0] value_for(bit [TERN_W-1:0] half, bit [TERN_W-1:0] mask);
    bit [TERN_W-1:0] noise;
    for (int j = 0; j < TERN_W / 32; j++) noise[32*j+:32] = $urandom;
    return (half & mask) | (noise & ~mask);
  endfunction

  function automatic bit [TERN_W-1:0] byte_mask(int unsigned first, int unsigned count);
    bit [TERN_W-1:0] mask = '0;
    for (int unsigned j = first; j < first + count; j++) mask[8*j+:8] = 8'hFF;
    return mask;
  endfunction

  // latency of a program by the formula of the specification
  function automatic int unsigned formula_latency(bit [1:0] deps[NUM_STAGES], bit deep);
    int unsigned total = INGRESS_LAT + (deep ? PARSER_LAT_DEEP : PARSER_LAT_SHALLOW) + STAGE_LAT +
        DEPARSER_LAT;
    for (int k = 1; k < NUM_STAGES; k++) begin
      case (deps[k])
        2'd1: total += 3;
        2'd2: total += 1;
        default: total += 9;
      endcase
    end
    return total;
  endfunction

endmodule
