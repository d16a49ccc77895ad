  // Fabric loopback, host packets, the ingress driver and the egress sink

  localparam int unsigned LINE = 64;
  bit fab_loop = 0;
  bit fab_marker = 0;
  logic [LBS_CELL_W-1:0] line_data[LINE];
  bit line_valid[LINE];
  longint rx_s1_count = 0;
  longint rx_s2_count = 0;

  // Second-stage cells as they reach the node, for the reassembly baselines
  typedef struct {
    longint cycle;
    int unsigned flow;
    int unsigned seq;
    int unsigned ends;
  } arrival_t;
  arrival_t arrivals[$];

  initial begin
    foreach (line_valid[n]) line_valid[n] = 1'b0;
    fab_rx_data  = '0;
    fab_rx_valid = 1'b0;
    fab_rx_sos   = 1'b0;
  end

  always @(posedge clk) begin
    longint now;
    longint arrival;
    longint next;
    now = cyc();
    arrival = now + 2 * fab_lambda;
    next = now + 1;
    line_data[arrival%LINE] = fab_tx_data;
    line_valid[arrival%LINE] = fab_loop && fab_tx_valid === 1'b1 && (arrival / 2) % N == 0;
    if (fab_rx_valid === 1'b1 && fab_rx_data[0]) begin
      if (now % 2 == 0) rx_s1_count++;
      else begin
        lbs_tb_hdr_t hdr;
        arrival_t seen;
        hdr = lbs_tb_header(fab_rx_data);
        seen.cycle = now;
        seen.flow = effective_class(hdr.cls);
        seen.seq = hdr.seq;
        seen.ends = hdr.ends;
        arrivals.push_back(seen);
        rx_s2_count++;
      end
    end
    fab_rx_valid <= line_valid[next%LINE];
    fab_rx_data  <= line_valid[next%LINE] ? line_data[next%LINE] : '0;
    line_valid[next%LINE] = 1'b0;
    fab_rx_sos <= fab_marker && next % 2 == 0;
  end

  // ---------------------------------------------------------------------------------------------
  // Host packets
  // ---------------------------------------------------------------------------------------------

  // Every beat starts with a tag naming its packet and beat, so that a packet cut by a datapath
  // reset can still be recognized by its tail
  typedef struct {
    int unsigned cls;
    int unsigned dst;
    int unsigned length;
    int unsigned src;
    int broken_beat;
    bit refused;
  } offer_t;
  offer_t offers[int unsigned];
  int unsigned next_id = 1;

  typedef struct {
    int unsigned id;
    int unsigned first_beat;
    int unsigned flow;
    int era;
    longint first_cycle;
    longint last_cycle;
    bit complete;
    bit malformed;
    bit delivered;
    longint delivered_cycle;
  } npkt_t;
  npkt_t npkts[$];
  int npkt_of[longint];
  bit node_in_packet = 0;
  int node_current = -1;

  function automatic byte unsigned pkt_byte(int unsigned id, int unsigned index);
    int unsigned offset;
    offset = index % BEAT;
    case (offset)
      0: return 8'hc3;
      1: return id[7:0];
      2: return id[15:8];
      3: return id[23:16];
      4: return 8'(index / BEAT);
      5: return 8'h3c ^ id[7:0];
      default: return 8'((id * 167 + index * 31) ^ (index >> 3) ^ (id >> 5));
    endcase
  endfunction

  function automatic int unsigned effective_class(int unsigned cls);
    return (C > 1) ? cls : 0;
  endfunction

  // Lengths keep at least six bytes in the last beat for its tag
  function automatic int unsigned pick_length(int unsigned low, int unsigned high);
    int unsigned length;
    length = traffic_rng.range(low, high);
    if (length % BEAT != 0 && length % BEAT < 6) length += 6;
    return length;
  endfunction

  function automatic int unsigned new_packet(int unsigned dst, int unsigned cls,
                                             int unsigned length);
    offer_t offer;
    int unsigned id;
    id = next_id++;
    offer.cls = cls;
    offer.dst = dst;
    offer.length = length;
    offer.src = node_id;
    offer.broken_beat = -1;
    offer.refused = 0;
    offers[id] = offer;
    return id;
  endfunction

  // Ingress driver
  int unsigned send_queue[$];
  bit ingress_busy = 0;

  task automatic ingress_idle();
    ingress_if.tvalid <= 1'b0;
    ingress_if.tdata  <= '0;
    ingress_if.tkeep  <= '0;
    ingress_if.tlast  <= 1'b0;
    ingress_if.tuser  <= '0;
  endtask

  task automatic send_beats(int unsigned id);
    offer_t offer;
    int unsigned beats;
    offer = offers[id];
    beats = (offer.length + BEAT - 1) / BEAT;
    for (int beat = 0; beat < beats; beat++) begin
      logic [LBS_BEAT_W-1:0] data;
      logic [LBS_KEEP_W-1:0] keep;
      data = '0;
      keep = '0;
      for (int b = 0; b < BEAT; b++) begin
        int unsigned index;
        index = beat * BEAT + b;
        if (index < offer.length) begin
          data[8*b+:8] = pkt_byte(id, index);
          keep[b] = 1'b1;
        end
      end
      if (beat == offer.broken_beat) keep[LBS_KEEP_W-1:BEAT/2] = '0;
      ingress_if.tdata  <= data;
      ingress_if.tkeep  <= keep;
      ingress_if.tlast  <= (beat == beats - 1);
      ingress_if.tuser  <= {3'(offer.cls), 5'(offer.dst)};
      ingress_if.tvalid <= 1'b1;
      do @(posedge clk); while (ingress_if.tready !== 1'b1);
    end
    ingress_idle();
  endtask

  task automatic ingress_run();
    forever begin
      @(posedge clk);
      if (send_queue.size() != 0) begin
        int unsigned id;
        id = send_queue.pop_front();
        ingress_busy = 1;
        send_beats(id);
        ingress_busy = 0;
      end
    end
  endtask

  // Traffic toward this node itself, the only output that is up
  bit traffic_on = 0;
  int unsigned traffic_gap_max = 24;
  int unsigned traffic_len_min = 6;
  int unsigned traffic_len_max = 700;
  bit traffic_classes = 1;
  int unsigned traffic_fixed_class = 0;

  task automatic traffic_run();
    int unsigned gap;
    gap = 0;
    forever begin
      @(posedge clk);
      if (traffic_on && send_queue.size() < 2) begin
        if (gap != 0) gap--;
        else begin
          int unsigned cls;
          cls = traffic_classes ? traffic_rng.below(8) : traffic_fixed_class;
          send_queue.push_back(new_packet(
                               node_id, cls, pick_length(traffic_len_min, traffic_len_max)));
          gap = traffic_rng.below(traffic_gap_max + 1);
        end
      end
    end
  endtask

  task automatic queue_packet(int unsigned dst, int unsigned cls, int unsigned length);
    send_queue.push_back(new_packet(dst, cls, length));
  endtask

  // Egress sink
  int unsigned sink_ready = 90;
  longint sink_stall_until = -1;

  always @(posedge clk) begin
    if (objects_ready) begin
      egress_if.tready <= (cyc() + 1 <= sink_stall_until) ? 1'b0 : sink_rng.percent(sink_ready);
    end
  end
