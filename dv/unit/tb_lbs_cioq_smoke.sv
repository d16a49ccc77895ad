// Smoke test of the CIOQ scheduler: N copies joined by an ideal block exchange, checked against
// each other and against the properties every matching must have

`ifndef LBS_TB_CFG
`define LBS_TB_CFG LBS_CFG_N4
`endif

module tb_lbs_cioq_smoke;
  import lbs_pkg::*;

  localparam lbs_cfg_t CFG = lbs_pkg::`LBS_TB_CFG;
  localparam int N = CFG.nodes;
  localparam int LAMBDA = 1;
  localparam int K = cioq_slice_rounds(CFG);
  localparam int A = cioq_apply_rounds(CFG);

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // Shared time base
  logic [LBS_SLOT_W-1:0] slot;
  logic                  odd;
  int                    frame_len;
  int                    rounds;
  int                    drop_round;
  int                    drop_from;
  int                    drop_to;
  int                    split_node;
  int                    late_node;
  int                    late_round;
  logic                  cioq_on   [N];
  logic [LBS_MAX_NODES-1:0] excluded;

  lbs_time_t                                          slot_time;
  lbs_cioq_step_t                                     step;
  logic                                               step_valid;
  logic           [LBS_MAX_NODES-1:0][LBS_CELL_CNT_W-1:0] dst_cells   [N];
  logic           [LBS_MAX_NODES-1:0]                      dst_down;
  logic                                               pick_valid  [N];
  lbs_cioq_pick_t                                     pick        [N];
  logic                                               rx_valid    [N];
  lbs_cioq_rx_t                                       rx          [N];
  lbs_cioq_tx_t                                       tx_block    [N];
  logic                                               voter       [N];
  logic                                               holding     [N];
  lbs_cioq_ev_t                                       ev          [N];
  logic                                               obs_valid   [N];
  logic           [LBS_SLOT_W-1:0]                    obs_mslot   [N];
  logic [LBS_MAX_NODES-1:0][LBS_MAX_NODES-1:0]        obs_req     [N];
  logic [LBS_MAX_NODES-1:0]                           obs_gv      [N];
  logic [LBS_MAX_NODES-1:0][LBS_NODE_W-1:0]           obs_go      [N];

  always_comb begin
    slot_time            = '0;
    slot_time.node_state = LBS_NODE_IN_SERVICE;
    slot_time.locked     = rst_n;
    slot_time.tx_enable  = rst_n;
    slot_time.odd        = odd;
    slot_time.slot       = slot;
    slot_time.rx_slot    = slot - LAMBDA;
  end

  assign dst_down = '0;

  // A late node takes the mode only from its late round on
  always_comb begin
    for (int n = 0; n < N; n++) cioq_on[n] = !(n == late_node && slot < LBS_SLOT_W'(late_round * N));
  end

  for (genvar n = 0; n < N; n++) begin : gen_node
    lbs_cioq_sched #(
        .CFG(CFG)
    ) u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .slot_time      (slot_time),
        .node_id        (LBS_NODE_W'(n)),
        .cioq_on        (cioq_on[n]),
        .dst_cells      (dst_cells[n]),
        .dst_down       (dst_down),
        .step_valid     (step_valid),
        .step           (step),
        .pick_valid     (pick_valid[n]),
        .pick           (pick[n]),
        .rx_valid       (rx_valid[n]),
        .rx             (rx[n]),
        .tx_block       (tx_block[n]),
        .voter          (voter[n]),
        .holding        (holding[n]),
        .ev             (ev[n]),
        .obs_valid      (obs_valid[n]),
        .obs_mslot      (obs_mslot[n]),
        .obs_req        (obs_req[n]),
        .obs_grant_valid(obs_gv[n]),
        .obs_grant_out  (obs_go[n])
    );
  end

  // Queues, one backlog per pair, refilled now and then
  int queue [N][N];
  int served [N][N];
  int empty_grants;
  int vetoed_rows;
  int missed_blocks;
  int out_of_step;
  int errors;
  int matchings;
  int grants_seen;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      dst_cells[n] = '0;
      for (int k = 0; k < N; k++) dst_cells[n][k] = LBS_CELL_CNT_W'(queue[n][k]);
    end
  end

  // Signature of each round, worked out bit by bit from node 0's matchings
  logic [15:0] round_sig[longint];
  logic [15:0] sig_run;
  int          sig_checked;

  always @(posedge clk) begin
    if (rst_n && obs_valid[0]) begin
      automatic longint t = longint'(obs_mslot[0]);
      automatic logic [15:0] crc = (t % N == 0) ? 16'hffff : sig_run;
      for (int i = 0; i < N; i++) begin
        automatic logic [5:0] bits = {obs_gv[0][i], obs_go[0][i]};
        for (int b = 5; b >= 0; b--) begin
          automatic logic feedback = crc[15] ^ bits[b];
          crc = {crc[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0);
        end
      end
      sig_run = crc;
      if (t % N == N - 1) round_sig[t/N] = crc;
    end
  end

  // Blocks as sent, by sender and slot, and delivered LAMBDA slots later plus the receive delay
  lbs_cioq_tx_t sent[N][longint];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 0; n < N; n++) begin
        if (tx_block[n].valid) begin
          automatic longint s = longint'(tx_block[n].slot);
          automatic longint round = (s - LBS_CIOQ_WINDOW_LEAD) / N - 1;
          sent[n][s] = tx_block[n];
          if (!odd && round > 4 && round_sig.exists(round) && n != split_node) begin
            sig_checked++;
            if (tx_block[n].block.sig !== round_sig[round]) begin
              errors++;
              $error("node %0d block of slot %0d: signature %h, round %0d has %h", n, s,
                     tx_block[n].block.sig, round, round_sig[round]);
            end
          end
        end
      end
    end
  end

  always_comb begin
    for (int n = 0; n < N; n++) begin
      rx_valid[n] = 1'b0;
      rx[n] = '0;
    end
    if (rst_n && !odd) begin
      for (int n = 0; n < N; n++) begin
        automatic longint s = longint'(slot) - LAMBDA - 1;
        automatic int src = int'((longint'(n) - s) % N + N) % N;
        if (s >= 0 && sent[src].exists(s) && src != n) begin
          automatic int round = int'((s - LBS_CIOQ_WINDOW_LEAD) / N) - 1;
          automatic int list_round = int'((s - LBS_CIOQ_WINDOW_LEAD - LBS_CIOQ_LIST_LAG) / N) - 2;
          // The lost count part, and with a split also the list part of the node that missed it
          // toward the split node, which then applies a row that every other node vetoes
          if (!(round == drop_round && src == drop_from && n == drop_to) &&
              !(list_round == drop_round && src == drop_to && n == split_node)) begin
            rx_valid[n] = 1'b1;
            rx[n].slot = LBS_SLOT_W'(s);
            rx[n].src = LBS_NODE_W'(src);
            rx[n].block = sent[src][s].block;
          end
        end
      end
    end
  end

  // Time and steps
  always_comb begin
    automatic longint m = longint'(slot) + 3;
    step_valid = rst_n && odd;
    step = '0;
    step.mslot = LBS_SLOT_W'(m);
    step.frame_start = (m % frame_len) == 0;
    step.frame_end = (m % frame_len) == frame_len - 1;
    step.active = 1'b1;
    step.excluded = excluded;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      slot <= '0;
      odd  <= 1'b0;
    end else begin
      odd <= !odd;
      if (odd) slot <= slot + 1'b1;
    end
  end

  // Checks and service
  always @(posedge clk) begin
    if (rst_n) begin
      for (int n = 1; n < N; n++) begin
        if (n == split_node) continue;
        if (obs_valid[n] !== obs_valid[0] || (obs_valid[0] && (obs_mslot[n] !== obs_mslot[0] ||
            obs_req[n] !== obs_req[0] || obs_gv[n] !== obs_gv[0] || obs_go[n] !== obs_go[0]))) begin
          errors++;
          if (errors < 10) $error("node %0d matching differs from node 0 at slot %0d", n, slot);
        end
      end
      if (obs_valid[0]) begin
        matchings++;
        for (int i = 0; i < N; i++) begin
          if (obs_gv[0][i]) grants_seen++;
          if (obs_gv[0][i] && (excluded[i] || excluded[obs_go[0][i]] ||
                               excluded[(N - obs_mslot[0] % N) % N])) begin
            errors++;
            $error("grant %0d to %0d in slot %0d touches an excluded node", i, obs_go[0][i],
                   obs_mslot[0]);
          end
        end
      end
      for (int n = 0; n < N; n++) begin
        if (pick_valid[n] && pick[n].valid) begin
          if (queue[n][pick[n].out] > 0) begin
            queue[n][pick[n].out]--;
            served[n][pick[n].out]++;
          end else begin
            empty_grants++;
          end
        end
        // The blocks of the first slots after reset are never sent, so the windows that hold
        // them are left out.
        if (slot >= 12 * N) begin
          vetoed_rows += ev[n].vetoed;
          missed_blocks += ev[n].missed;
          out_of_step += ev[n].out_of_step;
        end
      end
      // Backlog refill at every round start
      if (!odd && slot % N == 0) begin
        for (int n = 0; n < N; n++) begin
          for (int k = 0; k < N; k++) begin
            if (queue[n][k] < 40 && (($urandom % 4) != 0)) queue[n][k] += $urandom % 8;
          end
        end
      end
    end
  end

  initial begin
    int total;
    int voters;
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 200;
    if (!$value$plusargs("frame=%d", frame_len)) frame_len = 64 * N;
    if (!$value$plusargs("drop_round=%d", drop_round)) drop_round = -1;
    if (!$value$plusargs("drop_from=%d", drop_from)) drop_from = 1;
    if (!$value$plusargs("drop_to=%d", drop_to)) drop_to = 2;
    if (!$value$plusargs("excluded=%h", excluded)) excluded = '0;
    // Node 0 is the reference, so it is never the split node
    if (!$value$plusargs("split_node=%d", split_node) || split_node == 0) split_node = -1;
    if (!$value$plusargs("late_node=%d", late_node)) late_node = -1;
    if (!$value$plusargs("late_round=%d", late_round)) late_round = 0;
    for (int n = 0; n < N; n++) begin
      for (int k = 0; k < N; k++) begin
        queue[n][k]  = 0;
        served[n][k] = 0;
      end
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2 * N * rounds) @(posedge clk);

    total  = 0;
    voters = 0;
    for (int n = 0; n < N; n++) begin
      if (voter[n]) voters++;
      for (int k = 0; k < N; k++) total += served[n][k];
    end
    if (sig_checked == 0) begin
      errors++;
      $error("no signature checked");
    end
    $display("matchings %0d grants %0d served %0d empty %0d vetoed %0d missed %0d out_of_step %0d voters %0d",
             matchings, grants_seen, total, empty_grants, vetoed_rows, missed_blocks, out_of_step,
             voters);
    if (voters != N) begin
      errors++;
      $error("only %0d of %0d nodes are voters", voters, N);
    end
    if (total == 0) begin
      errors++;
      $error("no cell served");
    end
    if (out_of_step != (split_node >= 0 ? 1 : 0)) begin
      errors++;
      $error("%0d entries into waiting by the signature rule", out_of_step);
    end
    if (late_node < 0 && drop_round < 0 && (missed_blocks != 0 || vetoed_rows != 0)) begin
      errors++;
      $error("blocks missed or rows vetoed without a fault");
    end
    if (late_node < 0 && split_node < 0 && drop_round >= 0 &&
        (missed_blocks != 1 || vetoed_rows != N - 1)) begin
      errors++;
      $error("one lost block: %0d missed and %0d vetoed rows", missed_blocks, vetoed_rows);
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
