package pzl_parser_ref_pkg;

  import pzl_phv_pkg::*;

  localparam int REF_ENTRIES = 256;
  localparam int REF_EXTRACTS = 16;
  localparam int REF_CONTAINERS = 224;

  typedef struct {
    bit        valid;
    bit [7:0]  state_value;
    bit [7:0]  state_mask;
    bit [31:0] la_value;
    bit [31:0] la_mask;
    bit [7:0]  next_state;
    bit [7:0]  advance;
    bit [7:0]  next_la_off;
    bit        done;
    bit        x_enable[REF_EXTRACTS];
    bit [7:0]  x_cont[REF_EXTRACTS];
    bit [7:0]  x_offset[REF_EXTRACTS];
  } ref_entry_t;

  typedef struct {
    bit [7:0] err;
    int       payload_off;
    int       transitions;
    bit       second_pass;
  } ref_result_t;

  // container width in bytes; selects past the last container are ignored by the caller
  function automatic int ref_width(int cont);
    if (cont < 64) return 1;
    if (cont < 160) return 2;
    return 4;
  endfunction

  // first PHV byte of a container, its least significant byte
  function automatic int ref_base(int cont);
    if (cont < 64) return cont;
    if (cont < 160) return 64 + 2 * (cont - 64);
    return 256 + 4 * (cont - 160);
  endfunction

  function automatic ref_entry_t empty_entry();
    ref_entry_t e;
    e.valid = 0;
    e.state_value = 0;
    e.state_mask = 0;
    e.la_value = 0;
    e.la_mask = 0;
    e.next_state = 0;
    e.advance = 0;
    e.next_la_off = 0;
    e.done = 0;
    for (int j = 0; j < REF_EXTRACTS; j++) begin
      e.x_enable[j] = 0;
      e.x_cont[j]   = 0;
      e.x_offset[j] = 0;
    end
    return e;
  endfunction

  class pzl_parser_ref;
    ref_entry_t entry[REF_ENTRIES];
    bit [7:0] start_state;
    bit [7:0] start_la_off;

    function new();
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < REF_ENTRIES; i++) entry[i] = empty_entry();
      start_state  = 0;
      start_la_off = 0;
    endfunction

    // staging word k of entry e, as software writes it
    static function bit [31:0] entry_word(ref_entry_t e, int k);
      bit [31:0] w;
      w = 0;
      case (k)
        0: w = e.la_value;
        1: w = e.la_mask;
        2: begin
          w[31]   = e.valid;
          w[15:8] = e.state_mask;
          w[7:0]  = e.state_value;
        end
        3: begin
          w[24] = e.done;
          w[23:16] = e.next_la_off;
          w[15:8] = e.advance;
          w[7:0] = e.next_state;
        end
        default: begin
          w[31]   = e.x_enable[k-4];
          w[15:8] = e.x_cont[k-4];
          w[7:0]  = e.x_offset[k-4];
        end
      endcase
      return w;
    endfunction

    static function bit [7:0] slice_byte(bit [2047:0] slice, int count, int pos);
      if (pos >= count || pos > 255) return 8'd0;
      return slice[8*pos+:8];
    endfunction

    static function void put_cont(ref bit [4095:0] data, ref bit [223:0] valid, input int cont,
                                  input bit [31:0] value);
      int w;
      int base;
      if (cont >= REF_CONTAINERS) return;
      w = ref_width(cont);
      base = ref_base(cont);
      // the first packet byte is the most significant byte of the container
      for (int k = 0; k < w; k++) begin
        data[8*(base+w-1-k)+:8] = value[31-8*k-:8];
      end
      valid[cont] = 1'b1;
    endfunction

    // parse one header slice into the PHV given
    function void parse(input bit [2047:0] slice, input int byte_count, input bit bad_hdr,
                        input bit deep, inout phv_t phv, output ref_result_t res);
      bit [4095:0] data;
      bit [223:0] valid;
      int limit;
      int state;
      int offset;
      int la_off;
      bit ended;
      data = phv.data;
      valid = phv.valid;
      limit = deep ? 16 : 8;
      res.err = 0;
      res.payload_off = 0;
      res.transitions = 0;
      ended = 0;
      state = start_state;
      offset = 0;
      la_off = start_la_off;
      if (bad_hdr) begin
        res.err = 4;
        ended   = 1;
      end
      for (int t = 0; t < limit && !ended; t++) begin
        bit [31:0] la;
        int hit;
        bit short_hdr;
        res.transitions = t + 1;
        for (int k = 0; k < 4; k++)
        la[31-8*k-:8] = slice_byte(slice, byte_count, offset + la_off + k);
        hit = -1;
        for (int i = 0; i < REF_ENTRIES; i++) begin
          if (entry[i].valid && (((state[7:0] ^ entry[i].state_value) & entry[i].state_mask) == 0)
              && (((la ^ entry[i].la_value) & entry[i].la_mask) == 0)) begin
            hit = i;
            break;
          end
        end
        if (hit < 0) begin
          res.err = 1;
          res.payload_off = offset;
          ended = 1;
          break;
        end
        short_hdr = (offset + entry[hit].advance > byte_count);
        for (int j = 0; j < REF_EXTRACTS; j++) begin
          if (entry[hit].x_enable[j] && (entry[hit].x_cont[j] < 224) &&
              (offset + entry[hit].x_offset[j] + ref_width(
                  entry[hit].x_cont[j]
              ) > byte_count))
            short_hdr = 1;
        end
        if (short_hdr) begin
          res.err = 2;
          res.payload_off = offset;
          ended = 1;
          break;
        end
        for (int j = 0; j < REF_EXTRACTS; j++) begin
          if (entry[hit].x_enable[j]) begin
            bit [31:0] v;
            int p;
            p = offset + entry[hit].x_offset[j];
            v = {slice[8*p+:8], slice[8*(p+1)+:8], slice[8*(p+2)+:8], slice[8*(p+3)+:8]};
            put_cont(data, valid, entry[hit].x_cont[j], v);
          end
        end
        offset = offset + entry[hit].advance;
        state  = entry[hit].next_state;
        la_off = entry[hit].next_la_off;
        if (entry[hit].done) begin
          res.err = 0;
          res.payload_off = offset;
          ended = 1;
        end
      end
      if (!ended) begin
        res.err = 3;
        res.payload_off = offset;
      end
      res.second_pass = deep && !bad_hdr && (res.err == 3 || res.transitions > 8);
      put_cont(data, valid, 154, 32'(res.err) << 16);
      put_cont(data, valid, 153, 32'(res.payload_off) << 16);
      phv.data  = data;
      phv.valid = valid;
    endfunction
  endclass

endpackage
