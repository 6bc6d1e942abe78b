`timescale 1ns / 1ps

package lpt_tb_lines_pkg;
  import lpt_tb_pkg::*;

  // one packet of a channel's stream, before it is put on a line
  class lpt_tb_ab_packet;
    longint unsigned seq;
    int count;
    int number;
    byte unsigned payload[$];
    // payload offsets of the last byte of every price field, and the message of each
    int price_at[$];
    int price_msg[$];
  endclass

  // one copy of a packet as it goes out on the venue's port
  class lpt_tb_ab_copy;
    lpt_tb_ab_packet packet;
    int line;
    bit bad;
    lpt_tb_frame frame;
    // messages live from live_from on, fills from fill_first up to fill_end, the rest skipped
    int live_from;
    int fill_first;
    int fill_end;
    int load_count;
    longint pushed;
    // fill messages from fill_first whose records leave, where a closed range drops the rest, or -1 for all
    int fill_records = -1;
  endclass

  // A channel's packet stream sent once per line on one port. Each line is its own multicast group,
  // told apart by the destination address and the IP destination.
  class lpt_tb_ab_feed;
    int port;
    lpt_tb_rng rng;
    longint unsigned next_seq;
    lpt_tb_ab_packet packets[$];

    // random plan
    int loss_permille = 0;
    int burst_permille = 0;
    int burst_max = 3;
    int dup_permille = 0;
    int bad_permille = 0;
    int swap_permille = 0;
    int lag_max = 2;
    // packets after a loss in which no other loss, swap or bad copy is planned
    int quiet_after_loss = 8;
    // packet lost on both lines, with nothing else planned after it, or -1
    int both_lost_at = -1;

    // what the plan did, for the checks
    int lost[2][$];
    int bad_copies[2][$];
    int dups[2];
    int swaps;

    function new(input int port, input longint unsigned seed);
      this.port = port;
      rng = new(seed);
    endfunction

    static function logic [47:0] group_address(input int port, input int line);
      return {8'h01, 8'h00, 8'h5E, 8'(8'h10 + 8'h10 * line + port), 16'h0000};
    endfunction

    // a packet of the given messages, each a whole message with its length bytes
    function lpt_tb_ab_packet packet(input byte unsigned messages[$][$], input int price_end[$][$]);
      lpt_tb_ab_packet p = packet_at(next_seq, messages, price_end);
      next_seq += longint'(p.count);
      return p;
    endfunction

    // a packet at a number of its own, for a line that cuts the stream into other packets
    function lpt_tb_ab_packet packet_at(input longint unsigned seq_no, input byte unsigned messages[$][$],
                                        input int price_end[$][$]);
      lpt_tb_ab_packet p = new();
      p.seq = seq_no;
      p.count = messages.size();
      p.number = packets.size();
      for (int i = 0; i < 8; i++) p.payload.push_back(8'(seq_no >> (8 * i)));
      p.payload.push_back(8'(p.count));
      p.payload.push_back(8'(p.count >> 8));
      foreach (messages[m]) begin
        for (int k = 0; k < price_end[m].size(); k++) begin
          p.price_at.push_back(p.payload.size() + price_end[m][k]);
          p.price_msg.push_back(m);
        end
        for (int i = 0; i < messages[m].size(); i++) p.payload.push_back(messages[m][i]);
      end
      packets.push_back(p);
      return p;
    endfunction

    // moves the stream's number without a packet, as a venue gap on both lines would
    function void skip(input int messages);
      next_seq += longint'(messages);
    endfunction

    static function logic [15:0] csum16(input byte unsigned data[$], input int first, input int last);
      logic [31:0] sum = 0;
      for (int b = first; b <= last; b += 2) sum += {data[b], (b + 1 <= last) ? data[b+1] : 8'h00};
      while (sum > 32'hFFFF) sum = sum[15:0] + (sum >> 16);
      return ~sum[15:0];
    endfunction

    // ethernet, ipv4 and udp around the packet for one line
    function lpt_tb_frame frame(input lpt_tb_ab_packet p, input int line, input bit bad = 0);
      lpt_tb_frame f = new();
      logic [47:0] mac = group_address(port, line);
      logic [15:0] checksum;
      int total = 20 + 8 + p.payload.size();
      int header;
      for (int i = 0; i < 6; i++) f.data.push_back(mac[47-8*i-:8]);
      f.data.push_back(8'h02);
      f.data.push_back(8'h00);
      f.data.push_back(8'h00);
      f.data.push_back(8'h00);
      f.data.push_back(8'(8'h0A + line));
      f.data.push_back(8'h01);
      f.data.push_back(8'h08);
      f.data.push_back(8'h00);
      f.data.push_back(8'h45);
      f.data.push_back(0);
      f.data.push_back(8'(total >> 8));
      f.data.push_back(8'(total));
      for (int i = 0; i < 4; i++) f.data.push_back(0);
      f.data.push_back(8);
      f.data.push_back(17);
      f.data.push_back(0);
      f.data.push_back(0);
      f.data.push_back(10);
      f.data.push_back(8'(line));
      f.data.push_back(8'(port));
      f.data.push_back(1);
      f.data.push_back(239);
      f.data.push_back(8'(1 + line));
      f.data.push_back(8'(port));
      f.data.push_back(0);
      checksum = csum16(f.data, 14, 33);
      f.data[24] = checksum[15:8];
      f.data[25] = checksum[7:0];
      f.data.push_back(8'h9c);
      f.data.push_back(8'h40);
      f.data.push_back(8'h75);
      f.data.push_back(8'h31);
      f.data.push_back(8'((8 + p.payload.size()) >> 8));
      f.data.push_back(8'(8 + p.payload.size()));
      f.data.push_back(0);
      f.data.push_back(0);
      header = f.data.size();
      foreach (p.payload[i]) f.data.push_back(p.payload[i]);
      while (f.data.size() < 60) f.data.push_back(0);
      foreach (p.price_at[i]) f.price_end.push_back(header + p.price_at[i]);
      f.append_fcs();
      if (bad) begin
        f.corrupt_fcs();
        f.tag = "bad";
      end else begin
        f.tag = line ? "B" : "A";
      end
      return f;
    endfunction

    function lpt_tb_ab_copy copy(input lpt_tb_ab_packet p, input int line, input bit bad = 0);
      lpt_tb_ab_copy c = new();
      c.packet = p;
      c.line = line;
      c.bad = bad;
      c.frame = frame(p, line, bad);
      return c;
    endfunction

    // Both lines of packets first to last, merged into the order of arrival on the port. The leading line's
    // copy of packet i comes before the lagging line's copy of packet i - lag. Losses, bursts, duplicates, bad
    // copies and lead swaps are drawn from the permille settings, with a quiet stretch after each loss so that
    // every loss is filled before the next one. Only both_lost_at is lost on both lines.
    function void plan(input int first, input int last, ref lpt_tb_ab_copy order[$]);
      lpt_tb_ab_copy lines[2][$];
      int lead = rng.below(2);
      int lag = 1 + rng.below(lag_max);
      int quiet = 0;
      int lead_at[$];
      int lag_at[$];
      int position = 0;

      for (int i = first; i <= last; i++) begin
        bit drop[2] = '{0, 0};
        if (quiet > 0) begin
          quiet--;
        end else if (both_lost_at >= 0 && i >= both_lost_at && i < last - 1) begin
          both_lost_at = i;
          lost[0].push_back(i);
          lost[1].push_back(i);
          quiet = last - i + 1;
        end else if (swap_permille > 0 && rng.chance(swap_permille)) begin
          lead = 1 - lead;
          lag = 1 + rng.below(lag_max);
          swaps++;
          quiet = lag + 2;
        end else if (loss_permille > 0 && rng.chance(loss_permille)) begin
          int burst = 1;
          // the leading line loses three times in four, so that most losses open a range
          int line = rng.chance(750) ? lead : 1 - lead;
          if (burst_permille > 0 && rng.chance(burst_permille)) burst = 2 + rng.below(burst_max - 1);
          if (i + burst > last) burst = last - i + 1;
          for (int k = 0; k < burst; k++) lost[line].push_back(i + k);
          quiet = burst + lag + quiet_after_loss;
        end
        for (int line = 0; line < 2; line++) begin
          bit is_lost = 0;
          for (int k = 0; k < lost[line].size(); k++) if (lost[line][k] == i) is_lost = 1;
          if (!is_lost) begin
            bit bad = 0;
            // only a copy that arrives second can be bad without a fault
            if (line != lead && bad_permille > 0 && quiet == 0 && rng.chance(bad_permille)) begin
              bad = 1;
              bad_copies[line].push_back(i);
            end
            lines[line].push_back(copy(packets[i], line, bad));
            if (dup_permille > 0 && quiet == 0 && rng.chance(dup_permille)) begin
              lines[line].push_back(copy(packets[i], line));
              dups[line]++;
            end
          end
        end
        // the leading line's copies of packet i, then the lagging line's copies of packet i - lag
        while (lines[lead].size() > 0) order.push_back(lines[lead].pop_front());
        if (i - first >= lag || i == last)
          while (lines[1 - lead].size() > 0 && (lines[1 - lead][0].packet.number <= i - lag || i == last))
            order.push_back(lines[1 - lead].pop_front());
      end
      for (int line = 0; line < 2; line++)
        while (lines[line].size() > 0) order.push_back(lines[line].pop_front());
    endfunction
  endclass

endpackage
