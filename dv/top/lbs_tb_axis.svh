// Host-side packets, AXI4-Stream driver, sink and monitor

class lbs_tb_packet;
  static longint unsigned next_id = 0;
  longint unsigned id;
  int unsigned src;
  int unsigned dst;
  int unsigned cls;
  bit err;
  byte unsigned data[$];
  longint first_cycle;
  longint last_cycle;
  longint beat_cycle[$];

  function new();
    id = next_id++;
  endfunction

  function void fill_random(lbs_tb_rand rng, int unsigned length);
    data.delete();
    // First bytes name the packet, which makes mismatches easy to read
    for (int b = 0; b < length; b++) begin
      case (b)
        0: data.push_back(byte'(src));
        1: data.push_back(byte'(dst));
        2: data.push_back(byte'(cls));
        3, 4, 5, 6: data.push_back(byte'(id >> (8 * (b - 3))));
        default: data.push_back(byte'(rng.below(256)));
      endcase
    end
  endfunction

  function int unsigned beats();
    return (data.size() + LBS_BEAT_BYTES - 1) / LBS_BEAT_BYTES;
  endfunction

  // Bytes 3 to 6 carry the number the driver gave the packet
  function string describe();
    int unsigned tag;
    tag = 0;
    for (int b = 3; b < 7 && b < data.size(); b++) tag |= int'(data[b]) << (8 * (b - 3));
    if (data.size() < 3) begin
      return $sformatf("packet %0d->%0d class %0d, %0d bytes", src, dst, cls, data.size());
    end
    return $sformatf(
        "packet %0d %0d->%0d class %0d, %0d bytes (its bytes say %0d->%0d class %0d)",
        tag,
        src,
        dst,
        cls,
        data.size(),
        data[0],
        data[1],
        data[2]
    );
  endfunction
endclass

// Host ingress driver. Packets are sent in queue order, one beat per cycle, with random idle
// cycles between beats when gap_percent is set.
class lbs_tb_axis_driver;
  virtual lbs_tb_axis_if #(LBS_TUSER_IN_W) vif;
  virtual lbs_tb_clock_if clock;
  lbs_tb_rand rng;
  lbs_tb_packet pending[$];
  int unsigned gap_percent = 0;
  int unsigned max_gap = 3;
  bit busy = 0;
  bit stop = 0;

  function new(virtual lbs_tb_axis_if #(LBS_TUSER_IN_W) vif, virtual lbs_tb_clock_if clock,
               longint unsigned seed);
    this.vif = vif;
    this.clock = clock;
    rng = new(seed);
  endfunction

  task idle();
    vif.tvalid <= 1'b0;
    vif.tdata  <= '0;
    vif.tkeep  <= '0;
    vif.tlast  <= 1'b0;
    vif.tuser  <= '0;
  endtask

  function bit idle_now();
    return !busy && pending.size() == 0;
  endfunction

  task run();
    idle();
    forever begin
      @(posedge vif.clk);
      if (stop) continue;
      if (pending.size() != 0) begin
        lbs_tb_packet packet;
        packet = pending.pop_front();
        busy   = 1;
        send(packet);
        busy = 0;
      end
    end
  endtask

  // Returns after the last beat is taken, in the same time step, so that the next packet can
  // follow without an idle cycle
  task send(lbs_tb_packet packet);
    int unsigned total;
    busy  = 1;
    total = packet.beats();
    packet.beat_cycle.delete();
    for (int beat = 0; beat < total; beat++) begin
      logic [1023:0] data;
      logic [ 127:0] keep;
      if (gap_percent != 0 && rng.percent(gap_percent)) begin
        int unsigned gap;
        gap = rng.range(1, max_gap);
        vif.tvalid <= 1'b0;
        repeat (gap) @(posedge vif.clk);
      end
      data = '0;
      keep = '0;
      for (int b = 0; b < LBS_BEAT_BYTES; b++) begin
        int unsigned index;
        index = beat * LBS_BEAT_BYTES + b;
        if (index < packet.data.size()) begin
          data[8*b+:8] = packet.data[index];
          keep[b] = 1'b1;
        end
      end
      vif.tdata  <= data;
      vif.tkeep  <= keep;
      vif.tlast  <= (beat == total - 1);
      vif.tuser  <= {3'(packet.cls), 5'(packet.dst)};
      vif.tvalid <= 1'b1;
      do @(posedge vif.clk); while (!vif.tready);
      packet.beat_cycle.push_back(clock.cycle);
    end
    idle();
    busy = 0;
  endtask
endclass

// Host egress sink: random tready, or held low for a given number of cycles
class lbs_tb_axis_sink;
  virtual lbs_tb_axis_if #(LBS_TUSER_OUT_W) vif;
  lbs_tb_rand rng;
  int unsigned ready_percent = 100;
  int unsigned stall_cycles = 0;

  function new(virtual lbs_tb_axis_if #(LBS_TUSER_OUT_W) vif, longint unsigned seed);
    this.vif = vif;
    rng = new(seed);
  endfunction

  function void stall(int unsigned cycles);
    stall_cycles = cycles;
  endfunction

  task run();
    vif.tready <= 1'b0;
    forever begin
      @(posedge vif.clk);
      if (stall_cycles != 0) begin
        stall_cycles--;
        vif.tready <= 1'b0;
      end else begin
        vif.tready <= rng.percent(ready_percent);
      end
    end
  endtask
endclass

// Passive monitor of one AXI4-Stream port; checks the beat rules and assembles packets
class lbs_tb_axis_monitor;
  string name;
  int unsigned node;
  bit egress;
  lbs_tb_model model;
  lbs_tb_packet current;
  lbs_tb_packet done[$];
  longint unsigned beats = 0;
  longint last_beat_cycle = -1;
  longint unsigned packets = 0;
  logic [1023:0] held_data;
  logic [127:0] held_keep;
  logic held_last;
  logic [8:0] held_user;
  bit held = 0;

  // Set while the node behind the port is being reset, which may withdraw a beat
  bit hold_exempt = 0;

  function new(string name, int unsigned node, bit egress);
    this.name   = name;
    this.node   = node;
    this.egress = egress;
  endfunction

  // The node behind the port was reset: a partial packet is dropped, and the next beat starts a
  // new one. Returns whether there was a partial packet.
  function bit abandon();
    bit partial;
    partial = current != null;
    current = null;
    held = 0;
    hold_exempt = 0;
    return partial;
  endfunction

  // Called once per cycle with the values of the cycle that just ended
  function void sample (longint cycle, logic valid, logic ready, logic [1023:0] data,
                        logic [127:0] keep, logic last, logic [8:0] user);
    int unsigned count;
    bit contiguous;

    // Valid must hold its beat until it is taken
    if (held && !hold_exempt && !(valid && data === held_data && keep === held_keep && last === held_last &&
        user === held_user)) begin
      lbs_tb_log::fail("axis_hold", $sformatf("%s: beat changed or withdrawn before tready", name));
    end
    held = valid && !ready;
    held_data = data;
    held_keep = keep;
    held_last = last;
    held_user = user;
    if (!(valid && ready)) return;

    if ($isunknown({data, keep, last, user})) begin
      lbs_tb_log::fail("axis_x", $sformatf("%s: unknown bits in an accepted beat", name));
      return;
    end
    count = 0;
    contiguous = 1;
    for (int b = 0; b < LBS_BEAT_BYTES; b++) begin
      if (keep[b]) begin
        if (count != b) contiguous = 0;
        count++;
      end
    end
    if (!contiguous || count == 0 || (!last && count != LBS_BEAT_BYTES)) begin
      lbs_tb_log::fail("axis_keep", $sformatf("%s: tkeep %h with tlast %0b", name, keep, last));
    end
    beats++;
    last_beat_cycle = cycle;

    if (current == null) begin
      current = new();
      if (egress) begin
        current.src = user[4:0];
        current.dst = node;
        current.cls = user[7:5];
      end else begin
        current.src = node;
        current.dst = user[4:0];
        current.cls = user[7:5];
      end
      current.first_cycle = cycle;
    end else if (user[7:0] !== {3'(current.cls), 5'(egress ? current.src : current.dst)}) begin
      lbs_tb_log::fail("axis_user", $sformatf("%s: tuser changed inside a packet", name));
    end
    if (egress && user[8]) current.err = 1;
    if (!egress && model != null) begin
      model.ingress_beat(node, current.dst, current.cls, data, count,
                         current.beat_cycle.size() == 0, last, cycle);
    end
    for (int b = 0; b < count; b++) current.data.push_back(data[8*b+:8]);
    current.beat_cycle.push_back(cycle);
    if (last) begin
      current.last_cycle = cycle;
      done.push_back(current);
      current = null;
      packets++;
    end
  endfunction
endclass
