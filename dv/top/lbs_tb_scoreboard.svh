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

  function void accepted(lbs_tb_packet packet);
    expected[lbs_tb_model::key(packet.src, packet.dst, packet.cls)].push_back(packet);
    accepted_packets++;
    accepted_bytes += packet.data.size();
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
    void'(expected[k].pop_front());
    delivered_packets++;
    delivered_bytes += packet.data.size();
  endfunction

  function longint outstanding();
    longint count;
    count = 0;
    foreach (expected[k]) count += expected[k].size();
    return count;
  endfunction

  function void report();
    $display("packets: %0d accepted, %0d delivered, %0d lost, %0d in error, %0d outstanding",
             accepted_packets, delivered_packets, lost_packets, error_packets, outstanding());
  endfunction
endclass
