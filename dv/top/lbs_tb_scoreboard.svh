// End-to-end packet scoreboard

class lbs_tb_scoreboard;
  lbs_tb_packet expected[int][$];
  bit allow_loss = 0;
  longint accepted_packets = 0;
  longint accepted_bytes = 0;
  longint delivered_packets = 0;
  longint delivered_bytes = 0;
  longint lost_packets = 0;
  longint error_packets = 0;

  // Per node, for the account of a fabric in which only some nodes keep counters
  longint accepted_from[int];
  longint accepted_to[int];
  longint lost_from[int];
  longint lost_to[int];
  longint lost_pair[int];
  longint delivered_to[int];

  // Packets written off: toward a node that died, or outstanding when a new account starts
  longint forgotten = 0;

  function void accepted(lbs_tb_packet packet);
    expected[lbs_tb_model::key(packet.src, packet.dst, packet.cls)].push_back(packet);
    accepted_packets++;
    accepted_bytes += packet.data.size();
    bump(accepted_from, packet.src, 1);
    bump(accepted_to, packet.dst, 1);
  endfunction

  static function void bump(ref longint counts[int], input int key, input longint amount);
    if (counts.exists(key)) counts[key] += amount;
    else counts[key] = amount;
  endfunction

  static function longint get(longint counts[int], int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // Outstanding packets of the flows that match, -1 for any source or destination
  function longint outstanding_of(int src, int dst);
    longint count;
    count = 0;
    foreach (expected[k]) begin
      if ((src < 0 || (k >> 8) == src) && (dst < 0 || ((k >> 3) & 31) == dst)) begin
        count += expected[k].size();
      end
    end
    return count;
  endfunction

  // Writes off the outstanding packets of the matching flows and returns how many there were
  function longint forget(int src, int dst);
    longint count;
    count = 0;
    foreach (expected[k]) begin
      if ((src < 0 || (k >> 8) == src) && (dst < 0 || ((k >> 3) & 31) == dst)) begin
        count += expected[k].size();
        expected[k].delete();
      end
    end
    forgotten += count;
    return count;
  endfunction

  // A new account: every count starts from zero and nothing is outstanding
  function longint restart();
    longint count;
    count = forget(-1, -1);
    accepted_packets = 0;
    accepted_bytes = 0;
    delivered_packets = 0;
    delivered_bytes = 0;
    lost_packets = 0;
    error_packets = 0;
    accepted_from.delete();
    accepted_to.delete();
    lost_from.delete();
    lost_to.delete();
    lost_pair.delete();
    delivered_to.delete();
    return count;
  endfunction

  static function bit same_bytes(lbs_tb_packet a, lbs_tb_packet b);
    if (a.data.size() != b.data.size()) return 0;
    foreach (a.data[n]) if (a.data[n] != b.data[n]) return 0;
    return 1;
  endfunction

  function void delivered(lbs_tb_packet packet);
    int k;
    int found;
    k = lbs_tb_model::key(packet.src, packet.dst, packet.cls);
    if (!expected.exists(k) || expected[k].size() == 0) begin
      lbs_tb_log::fail("packet_unexpected", $sformatf(
                       "%s, nothing outstanding on this flow", packet.describe()));
      return;
    end
    if (packet.err) begin
      error_packets++;
      bump(lost_from, packet.src, 1);
      bump(lost_to, packet.dst, 1);
      bump(lost_pair, packet.src * 32 + packet.dst, 1);
      if (!allow_loss)
        lbs_tb_log::fail("packet_error", $sformatf("%s flagged in error", packet.describe()));
      void'(expected[k].pop_front());
      return;
    end

    // In order and byte for byte; with losses allowed, earlier packets may be missing
    found = -1;
    for (int n = 0; n < expected[k].size(); n++) begin
      if (same_bytes(expected[k][n], packet)) begin
        found = n;
        break;
      end
      if (!allow_loss) break;
    end
    if (found < 0) begin
      lbs_tb_log::fail("packet_bytes", $sformatf(
                       "%s matches no outstanding packet; next expected is %s",
                       packet.describe(),
                       expected[k][0].describe()
                       ));
      void'(expected[k].pop_front());
      return;
    end
    for (int n = 0; n < found; n++) void'(expected[k].pop_front());
    lost_packets += found;
    bump(lost_from, packet.src, found);
    bump(lost_to, packet.dst, found);
    bump(lost_pair, packet.src * 32 + packet.dst, found);
    void'(expected[k].pop_front());
    delivered_packets++;
    bump(delivered_to, packet.dst, 1);
    delivered_bytes += packet.data.size();
  endfunction

  function longint outstanding();
    longint count;
    count = 0;
    foreach (expected[k]) count += expected[k].size();
    return count;
  endfunction

  // The flows that still wait for packets, and the oldest packet of each
  function string outstanding_flows();
    string text;
    text = "";
    foreach (expected[k]) begin
      if (expected[k].size() != 0) begin
        text = {
          text,
          $sformatf(
              "; %0d on %0d->%0d class %0d from %s, first beat in cycle %0d",
              expected[k].size(),
              k >> 8,
              (k >> 3) & 31,
              k & 7,
              expected[k][0].describe(),
              expected[k][0].beat_cycle.size() != 0 ? expected[k][0].beat_cycle[0] : -1
          )
        };
      end
    end
    return text;
  endfunction

  function void report();
    $display("packets: %0d accepted, %0d delivered, %0d lost, %0d in error, %0d outstanding",
             accepted_packets, delivered_packets, lost_packets, error_packets, outstanding());
  endfunction
endclass
