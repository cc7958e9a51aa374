package pzl_hex_reader_pkg;

  import pzl_pkg::*;
  import pzl_model_pkg::*;

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // one header per line: byte count, port and packet length in decimal, timestamp in hex, then
  // the slice bytes in hex with the first packet byte first ("-" for none); "#" starts a comment
  function automatic int read_headers(string path, ref hdr_in_t headers[$]);
    int fd;
    int line_no;
    int fields;
    int high;
    int low;
    int unsigned byte_count;
    int unsigned port;
    int unsigned pkt_len;
    bit [63:0] timestamp;
    string line;
    string bytes;
    hdr_in_t h;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return -1;
    end
    line_no = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_no++;
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      bytes  = "";
      fields = $sscanf(line, "%d %d %d %h %s", byte_count, port, pkt_len, timestamp, bytes);
      if (fields != 5 || bytes.len() == 0 || (bytes != "-" && bytes.len() % 2 != 0) ||
          bytes.len() > 2 * HDR_BYTES) begin
        $error("%s:%0d: cannot parse header line", path, line_no);
        $fclose(fd);
        return -1;
      end
      h.data = '0;
      h.byte_count = byte_count;
      h.port = port;
      h.pkt_len = pkt_len;
      h.timestamp = timestamp[TS_W-1:0];
      if (bytes != "-") begin
        for (int i = 0; i < bytes.len() / 2; i++) begin
          high = hex_digit(bytes[2*i]);
          low  = hex_digit(bytes[2*i+1]);
          if (high < 0 || low < 0) begin
            $error("%s:%0d: bad hex digit", path, line_no);
            $fclose(fd);
            return -1;
          end
          h.data[8*i+:8] = 8'(16 * high + low);
        end
      end
      headers.push_back(h);
    end
    $fclose(fd);
    return headers.size();
  endfunction

endpackage
