package pzl_tb_pkg;

  import pzl_pkg::*;
  import pzl_phv_pkg::*;
  import pzl_cfg_pkg::*;
  import pzl_model_pkg::*;

  int unsigned tb_error_count = 0;

  function automatic void tb_error(string msg);
    tb_error_count++;
    $error("%s", msg);
  endfunction

  typedef struct {
    hdr_in_t     hdr;
    longint      cycle;
    int unsigned seq;
  } accepted_t;

  typedef struct {
    bit [HDR_BITS-1:0]  hdr;
    bit [HDR_LEN_W-1:0] hdr_len;
    bit [META_BITS-1:0] meta;
    longint             cycle;
  } tm_rx_t;

  typedef struct {
    tm_out_t     exp;
    longint      accept_cycle;
    int unsigned seq;
  } expected_t;

  typedef struct {
    bit [CTRL_DATA_BITS-1:0] data;
    bit                      claimed;
  } read_ret_t;

  // what the model did with one packet in each stage, and the bank it used there
  typedef struct {
    int unsigned         seq;
    longint              accept;
    bit [NUM_STAGES-1:0] bank;
    match_res_t          result[NUM_STAGES];
  } pkt_result_t;

  // container indices
  function automatic int unsigned cb(int unsigned i);
    return B_BASE + i;
  endfunction

  function automatic int unsigned ch(int unsigned i);
    return H_BASE + i;
  endfunction

  function automatic int unsigned cw(int unsigned i);
    return W_BASE + i;
  endfunction

  // PHV byte of byte k (0 = least significant) of a container
  function automatic int unsigned phv_byte(int unsigned cont, int unsigned k);
    return cont_byte_base(cont_idx_t'(cont)) + k;
  endfunction

  // packet byte access, network order
  function automatic void put_field(ref bit [HDR_BITS-1:0] data, input int unsigned offset,
                                    input bit [63:0] value, input int unsigned bytes);
    for (int unsigned i = 0; i < bytes; i++) begin
      if (offset + i < HDR_BYTES) data[8*(offset+i)+:8] = value[8*(bytes-1-i)+:8];
    end
  endfunction

  function automatic bit [63:0] get_field(bit [HDR_BITS-1:0] data, int unsigned offset,
                                          int unsigned bytes);
    bit [63:0] value = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      value = {value[55:0], data[8*(offset+i)+:8]};
    end
    return value;
  endfunction

  // exact-match hash, as software computes the candidate rows
  function automatic bit [31:0] crc32(bit [EXACT_KEY_W-1:0] in, bit [31:0] poly);
    bit [31:0] crc = '0;
    bit        feedback;
    for (int i = EXACT_KEY_W - 1; i >= 0; i--) begin
      feedback = crc[31] ^ in[i];
      crc = {crc[30:0], 1'b0} ^ (feedback ? poly : 32'h0);
    end
    return crc;
  endfunction

  function automatic bit [EXACT_ROW_W-1:0] exact_row(bit [EXACT_KEY_W-1:0] key, int unsigned way,
                                                     bit [31:0] seed, bit [EXACT_ROW_W-1:0] mask,
                                                     bit [EXACT_ROW_W-1:0] base);
    bit [31:0] crc = crc32(key ^ {4{seed}}, (way == 0) ? HASH_POLY0 : HASH_POLY1);
    return (crc[EXACT_ROW_W-1:0] & mask) | base;
  endfunction

  // instruction slot
  function automatic vliw_slot_t vslot(
      vliw_op_e op, b_src_e b_src = BSRC_ZERO, bit [15:0] imm = '0, bit [6:0] a_sel = '0,
      bit [4:0] b_field = '0, bit pred_en = 1'b0, bit [1:0] pred_idx = '0, bit pred_inv = 1'b0);
    vliw_slot_t s;
    s          = '0;
    s.op       = op;
    s.b_src    = b_src;
    s.imm      = imm;
    s.a_sel    = a_sel;
    s.b_field  = b_field;
    s.pred_en  = pred_en;
    s.pred_idx = pred_idx;
    s.pred_inv = pred_inv;
    return s;
  endfunction

  function automatic parser_entry_t parser_entry_blank();
    parser_entry_t e;
    e = '0;
    return e;
  endfunction

  // packet builder
  typedef struct {
    bit [47:0] dst_mac;
    bit [47:0] src_mac;
    int        vlans;
    bit [15:0] ethertype;
    bit [3:0]  ip_version;
    bit [7:0]  ttl;
    bit [7:0]  proto;
    bit [31:0] src_ip;
    bit [31:0] dst_ip;
    bit [15:0] sport;
    bit [15:0] dport;
    int        pkt_len;
  } pkt_desc_t;

  function automatic hdr_in_t build_packet(pkt_desc_t d, bit [47:0] timestamp,
                                           bit [PORT_W-1:0] port);
    hdr_in_t     h;
    int unsigned off = 0;
    h.data = '0;
    put_field(h.data, 0, d.dst_mac, 6);
    put_field(h.data, 6, d.src_mac, 6);
    off = 12;
    for (int v = 0; v < d.vlans; v++) begin
      put_field(h.data, off, 16'h8100, 2);
      put_field(h.data, off + 2, 16'(v * 16 + 3), 2);
      off += 4;
    end
    put_field(h.data, off, d.ethertype, 2);
    off += 2;
    if (d.ethertype == 16'h0800) begin
      put_field(h.data, off, {d.ip_version, 4'd5, 8'h00, 16'(d.pkt_len - off)}, 4);
      put_field(h.data, off + 4, 32'h1234_4000, 4);
      put_field(h.data, off + 8, {d.ttl, d.proto, 16'hbeef}, 4);
      put_field(h.data, off + 12, d.src_ip, 4);
      put_field(h.data, off + 16, d.dst_ip, 4);
      off += 20;
      if (d.proto == 8'd17) begin
        put_field(h.data, off, {d.sport, d.dport}, 4);
        put_field(h.data, off + 4, {16'(d.pkt_len - off), 16'h0}, 4);
        off += 8;
      end
    end
    for (int unsigned i = off; i < HDR_BYTES; i++) begin
      if (i < d.pkt_len) h.data[8*i+:8] = 8'(i * 7 + 1);
    end
    h.pkt_len    = PKT_LEN_W'(d.pkt_len);
    h.byte_count = HDR_LEN_W'((d.pkt_len > HDR_BYTES) ? HDR_BYTES : d.pkt_len);
    h.port       = port;
    h.timestamp  = timestamp;
    return h;
  endfunction

  // plausible TM fields of an egress header; the dequeue time is the header's timestamp
  function automatic hdr_in_t random_tm_fields(hdr_in_t h);
    tm_meta_t word;
    word = tm_meta_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    word.reserved = '0;
    word.parse_err = 8'($urandom_range(4, 0));
    h.meta = word;
    h.queue = QUEUE_W'($urandom);
    h.copy = 2'($urandom_range(2, 0));
    h.rid = (h.copy == COPY_MCAST) ? RID_W'($urandom) : '0;
    h.enq_depth = QDEPTH_W'($urandom);
    h.deq_depth = QDEPTH_W'($urandom);
    h.enq_timestamp = h.timestamp - TS_W'($urandom_range(100000, 0));
    return h;
  endfunction

  // metadata field names for mismatch reports
  function automatic string meta_diff(bit [META_BITS-1:0] seen, bit [META_BITS-1:0] exp);
    tm_meta_t s;
    tm_meta_t e;
    string    msg = "";
    s = tm_meta_t'(seen);
    e = tm_meta_t'(exp);
    if (s.egress_port != e.egress_port)
      msg = {msg, $sformatf(" egress_port %0h/%0h", s.egress_port, e.egress_port)};
    if (s.egress_queue != e.egress_queue)
      msg = {msg, $sformatf(" queue %0h/%0h", s.egress_queue, e.egress_queue)};
    if (s.drop != e.drop) msg = {msg, $sformatf(" drop %0h/%0h", s.drop, e.drop)};
    if (s.mirror != e.mirror) msg = {msg, $sformatf(" mirror %0h/%0h", s.mirror, e.mirror)};
    if (s.mcast != e.mcast) msg = {msg, $sformatf(" mcast %0h/%0h", s.mcast, e.mcast)};
    if (s.color != e.color) msg = {msg, $sformatf(" color %0h/%0h", s.color, e.color)};
    if (s.digest_type != e.digest_type)
      msg = {msg, $sformatf(" digest_type %0h/%0h", s.digest_type, e.digest_type)};
    if (s.timestamp != e.timestamp)
      msg = {msg, $sformatf(" timestamp %0h/%0h", s.timestamp, e.timestamp)};
    if (s.in_port != e.in_port) msg = {msg, $sformatf(" in_port %0h/%0h", s.in_port, e.in_port)};
    if (s.pkt_len != e.pkt_len) msg = {msg, $sformatf(" pkt_len %0h/%0h", s.pkt_len, e.pkt_len)};
    if (s.byte_count != e.byte_count)
      msg = {msg, $sformatf(" byte_count %0h/%0h", s.byte_count, e.byte_count)};
    if (s.payload_off != e.payload_off)
      msg = {msg, $sformatf(" payload_off %0h/%0h", s.payload_off, e.payload_off)};
    if (s.emitted_len != e.emitted_len)
      msg = {msg, $sformatf(" emitted_len %0h/%0h", s.emitted_len, e.emitted_len)};
    if (s.truncated != e.truncated)
      msg = {msg, $sformatf(" truncated %0h/%0h", s.truncated, e.truncated)};
    if (s.parse_err != e.parse_err)
      msg = {msg, $sformatf(" parse_err %0h/%0h", s.parse_err, e.parse_err)};
    if (s.bank != e.bank) msg = {msg, $sformatf(" bank %0h/%0h", s.bank, e.bank)};
    if (s.reserved != e.reserved) msg = {msg, " reserved"};
    for (int i = 0; i < NUM_USER_META; i++) begin
      if (s.user[i] != e.user[i])
        msg = {msg, $sformatf(" user[%0d] %0h/%0h", i, s.user[i], e.user[i])};
    end
    return msg;
  endfunction

endpackage
