package order_tx_ref_pkg;

  typedef byte unsigned byte_queue_t[$];

  localparam int NumFields = 10;
  localparam int FieldOrderId = 0;
  localparam int FieldInstrument = 1;
  localparam int FieldSide = 2;
  localparam int FieldPrice = 3;
  localparam int FieldQty = 4;
  localparam int FieldIpId = 5;
  localparam int FieldTcpSeq = 6;
  localparam int FieldTcpAck = 7;
  localparam int FieldIpCsum = 8;
  localparam int FieldTcpCsum = 9;

  localparam int FieldLength[NumFields] = '{8, 4, 1, 4, 4, 2, 4, 4, 2, 2};

  // xorshift64*, so every simulator draws the same stimulus from one seed
  class Rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      longint unsigned value = next64();
      return value[63:32];
    endfunction

    // uniform in low to high, both included
    function int range(int low, int high);
      if (high <= low) return low;
      return low + int'(next32() % (high - low + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  function automatic logic [31:0] crc32(const ref byte_queue_t data, input int length);
    logic [31:0] crc = 32'hFFFF_FFFF;
    for (int i = 0; i < length; i++) begin
      crc ^= {24'd0, data[i]};
      for (int step = 0; step < 8; step++) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
    end
    return ~crc;
  endfunction

  function automatic logic [15:0] fold16(input longint unsigned sum);
    while (sum > 64'hFFFF) sum = (sum & 64'hFFFF) + (sum >> 16);
    return sum[15:0];
  endfunction

  // big-endian word sum of bytes first to last, an odd byte padded with zero
  function automatic longint unsigned word_sum(const ref byte_queue_t data, input int first,
                                               input int last);
    longint unsigned sum = 0;
    for (int i = first; i <= last; i++) sum += ((i - first) % 2 == 0) ? 256 * data[i] : data[i];
    return sum;
  endfunction

  function automatic int ip_start_of(const ref byte_queue_t frame);
    int position = 12;
    while ({frame[position], frame[position+1]} == 16'h8100 ||
           {frame[position], frame[position+1]} == 16'h88A8)
      position += 4;
    return position + 2;
  endfunction

  // full recomputation over a patched frame, checksum fields counted as zero
  function automatic logic [15:0] ipv4_checksum(input byte_queue_t frame);
    int ip = ip_start_of(frame);
    int header = 4 * (frame[ip] & 8'h0F);
    frame[ip+10] = 0;
    frame[ip+11] = 0;
    return ~fold16(word_sum(frame, ip, ip + header - 1));
  endfunction

  function automatic logic [15:0] tcp_checksum(input byte_queue_t frame);
    int ip = ip_start_of(frame);
    int header = 4 * (frame[ip] & 8'h0F);
    int total = 256 * frame[ip+2] + frame[ip+3];
    int tcp = ip + header;
    int segment = total - header;
    longint unsigned sum;
    frame[tcp+16] = 0;
    frame[tcp+17] = 0;
    sum = word_sum(frame, ip + 12, ip + 19) + frame[ip+9] + segment;
    sum += word_sum(frame, tcp, tcp + segment - 1);
    return ~fold16(sum);
  endfunction

  // a template as the host would build it, Ethernet, VLAN tags, IPv4, TCP and the order message
  class Layout;
    int length;
    byte unsigned bytes[128];
    bit [6:0] offset[NumFields];
    bit enable[NumFields];
    bit consistent;
    int tcp_payload;
    logic [15:0] ip_base;
    logic [15:0] tcp_base;
    int ip_start;
    int tcp_start;
    int payload_start;
    int ip_end;

    function new();
      length = 60;
      consistent = 0;
      tcp_payload = 0;
      ip_base = 0;
      tcp_base = 0;
      foreach (bytes[i]) bytes[i] = 0;
      foreach (enable[i]) begin
        enable[i] = 0;
        offset[i] = 0;
      end
    endfunction

    function void put16(int position, logic [15:0] value);
      bytes[position] = value[15:8];
      bytes[position+1] = value[7:0];
    endfunction

    // order fields start at bytes congruent to align modulo 8 (anywhere for -1), and a
    // length_mod of 0 to 7 adds trailer bytes up to that length modulo 8
    // returns 0 when the layout does not fit in 128 bytes
    function bit build(Rng rng, int vlans, int ip_options, int tcp_options, int align,
                       int trailer, int length_mod = -1);
      int order[5];
      int position;
      int payload_end;
      int total;
      byte_queue_t frame;
      longint unsigned sum;

      ip_start = 14 + 4 * vlans;
      tcp_start = ip_start + 20 + 4 * ip_options;
      payload_start = tcp_start + 20 + 4 * tcp_options;

      // order fields in a shuffled order
      foreach (order[i]) order[i] = i;
      for (int i = 4; i > 0; i--) begin
        int j = rng.range(0, i);
        int swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      position = payload_start + rng.range(0, 3);
      foreach (order[i]) begin
        int field = order[i];
        if (align >= 0) begin
          while (position % 8 != align) position++;
        end else begin
          position += rng.range(0, 5);
        end
        offset[field] = position;
        enable[field] = 1;
        position += FieldLength[field];
      end
      payload_end = position + rng.range(0, 6);
      if (payload_end + trailer < 60) payload_end = 60 - trailer;
      if (length_mod >= 0) while ((payload_end + trailer) % 8 != length_mod) trailer++;
      if (payload_end + trailer > 128) return 0;
      ip_end = payload_end;
      length = payload_end + trailer;
      tcp_payload = payload_end - payload_start;
      total = payload_end - ip_start;

      foreach (bytes[i]) bytes[i] = i < payload_end ? rng.range(0, 255) : 0;

      // ethernet
      bytes[0] &= 8'hFE;
      for (int i = 0; i < vlans; i++) begin
        put16(12 + 4 * i, (vlans == 2 && i == 0) ? 16'h88A8 : 16'h8100);
        bytes[14+4*i] &= 8'h0F;
      end
      put16(ip_start - 2, 16'h0800);

      // ipv4
      bytes[ip_start] = 8'h45 + ip_options;
      bytes[ip_start+1] = 0;
      put16(ip_start + 2, total);
      put16(ip_start + 6, 16'h4000);
      bytes[ip_start+8] = 64;
      bytes[ip_start+9] = 6;
      bytes[ip_start+12] = 10;
      bytes[ip_start+16] = 10;
      for (int i = 0; i < 4 * ip_options; i++) bytes[ip_start+20+i] = 8'h01;

      // tcp
      bytes[tcp_start+12] = (5 + tcp_options) << 4;
      bytes[tcp_start+13] = 8'h18;
      put16(tcp_start + 18, 0);
      for (int i = 0; i < 4 * tcp_options; i++) bytes[tcp_start+20+i] = 8'h01;

      // session fields where the headers hold them
      offset[FieldIpId] = ip_start + 4;
      offset[FieldTcpSeq] = tcp_start + 4;
      offset[FieldTcpAck] = tcp_start + 8;
      offset[FieldIpCsum] = ip_start + 10;
      offset[FieldTcpCsum] = tcp_start + 16;
      for (int field = FieldIpId; field <= FieldTcpCsum; field++) enable[field] = 1;
      consistent = 1;

      // bases with the checksums and the patched fields zero
      for (int i = 0; i < length; i++) frame.push_back(bytes[i]);
      for (int field = 0; field < NumFields; field++)
        for (int i = 0; i < FieldLength[field]; i++) frame[offset[field]+i] = 0;
      ip_base = fold16(word_sum(frame, ip_start, tcp_start - 1));
      sum = word_sum(frame, ip_start + 12, ip_start + 19) + 6 + (total - (tcp_start - ip_start));
      sum += word_sum(frame, tcp_start, payload_end - 1);
      tcp_base = fold16(sum);
      return 1;
    endfunction
  endclass

  localparam int HostFields = 5;
  localparam int HostFieldIpId = 0;
  localparam int HostFieldTcpSeq = 1;
  localparam int HostFieldTcpAck = 2;
  localparam int HostFieldIpCsum = 3;
  localparam int HostFieldTcpCsum = 4;
  localparam int HostFieldLength[HostFields] = '{2, 4, 4, 2, 2};

  // a host frame as a real TCP segment of the order session, up to 256 bytes
  class HostLayout;
    int length;
    byte unsigned bytes[256];
    bit [7:0] offset[HostFields];
    bit enable[HostFields];
    int tcp_payload;
    logic [15:0] ip_base;
    logic [15:0] tcp_base;

    function void put16(int position, logic [15:0] value);
      bytes[position] = value[15:8];
      bytes[position+1] = value[7:0];
    endfunction

    // the IPv4 packet fills the frame but for trailer bytes at its end
    // returns 0 when the headers do not fit
    function bit build(Rng rng, int frame_length, int vlans, int ip_options, int tcp_options,
                       int trailer);
      int ip_start = 14 + 4 * vlans;
      int tcp_start = ip_start + 20 + 4 * ip_options;
      int payload_start = tcp_start + 20 + 4 * tcp_options;
      int packet_end = frame_length - trailer;
      int total = packet_end - ip_start;
      byte_queue_t frame;
      longint unsigned sum;

      if (packet_end < payload_start) return 0;
      length = frame_length;
      tcp_payload = packet_end - payload_start;
      foreach (bytes[i]) bytes[i] = i < frame_length ? rng.range(0, 255) : 0;
      for (int i = packet_end; i < frame_length; i++) bytes[i] = 0;

      bytes[0] &= 8'hFE;
      for (int i = 0; i < vlans; i++) begin
        put16(12 + 4 * i, (vlans == 2 && i == 0) ? 16'h88A8 : 16'h8100);
        bytes[14+4*i] &= 8'h0F;
      end
      put16(ip_start - 2, 16'h0800);

      bytes[ip_start] = 8'h45 + ip_options;
      bytes[ip_start+1] = 0;
      put16(ip_start + 2, total);
      put16(ip_start + 6, 16'h4000);
      bytes[ip_start+8] = 64;
      bytes[ip_start+9] = 6;
      bytes[ip_start+12] = 10;
      bytes[ip_start+16] = 10;
      for (int i = 0; i < 4 * ip_options; i++) bytes[ip_start+20+i] = 8'h01;

      bytes[tcp_start+12] = (5 + tcp_options) << 4;
      bytes[tcp_start+13] = 8'h18;
      put16(tcp_start + 18, 0);
      for (int i = 0; i < 4 * tcp_options; i++) bytes[tcp_start+20+i] = 8'h01;

      offset[HostFieldIpId] = ip_start + 4;
      offset[HostFieldTcpSeq] = tcp_start + 4;
      offset[HostFieldTcpAck] = tcp_start + 8;
      offset[HostFieldIpCsum] = ip_start + 10;
      offset[HostFieldTcpCsum] = tcp_start + 16;
      foreach (enable[i]) enable[i] = 1;

      for (int i = 0; i < packet_end; i++) frame.push_back(bytes[i]);
      for (int field = 0; field < HostFields; field++)
        for (int i = 0; i < HostFieldLength[field]; i++) frame[offset[field]+i] = 0;
      ip_base = fold16(word_sum(frame, ip_start, tcp_start - 1));
      sum = word_sum(frame, ip_start + 12, ip_start + 19) + 6 + (total - (tcp_start - ip_start));
      sum += word_sum(frame, tcp_start, packet_end - 1);
      tcp_base = fold16(sum);
      return 1;
    endfunction
  endclass

endpackage
