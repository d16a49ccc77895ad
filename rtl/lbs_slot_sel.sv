// Class choice and dequeue for each match slot. The match for slot t arrives in cycle 2t-2, the
// queues of its output are sampled and a class is chosen in cycle 2t-1 (strict classes first,
// highest number wins, then deficit round robin over the weighted ones), the dequeue goes out in
// cycle 2t and the launch follows the VOQ response in cycle 2t+3. The turn and credit of the
// matched output are read in cycle 2t-2, so the choice only selects among values already held.
module lbs_slot_sel
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type match_t = lbs_match_t,
    parameter type deq_req_t = lbs_deq_req_t,
    parameter type deq_rsp_t = lbs_deq_rsp_t,
    parameter type launch_t = lbs_launch_t,
    localparam int unsigned QUEUES = num_queues(CFG)
) (
    input logic clk,
    input logic rst_n,

    // Only the class fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic   match_valid,
    input match_t match,

    input logic [QUEUES-1:0] queue_nonempty,

    output logic     deq_valid,
    output deq_req_t deq,

    input logic     deq_rsp_valid,
    input deq_rsp_t deq_rsp,

    output logic    launch_valid,
    output launch_t launch,

    // A CIOQ grant that found no eligible class, one pulse in cycle 2t
    output logic cioq_empty
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned C = CFG.classes;
  localparam int unsigned CLASS_BITS = class_bits(CFG);

  // Match of the coming slot
  logic                   pick_valid;
  logic                   pick_cioq;
  logic [ LBS_SLOT_W-1:0] pick_mslot;
  logic [LBS_EPOCH_W-1:0] pick_epoch;
  logic [  NODE_BITS-1:0] pick_out;
  logic [          N-1:0] pick_hot;
  logic [  NODE_BITS-1:0] match_out;

  assign match_out = match.out[NODE_BITS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid <= 1'b0;
      pick_cioq  <= 1'b0;
      pick_mslot <= '0;
      pick_epoch <= '0;
      pick_out   <= '0;
      pick_hot   <= '0;
    end else begin
      pick_valid <= match_valid && match.valid;
      pick_cioq  <= match_valid && match.valid && match.cioq;
      if (match_valid) begin
        pick_mslot <= match.mslot;
        pick_epoch <= match.epoch;
        pick_out   <= match_out;
        pick_hot   <= N'(1) << match_out;
      end
    end
  end

  // Queues of the matched output, sampled in cycle 2t-1
  logic [C-1:0] nonempty;

  always_comb begin
    nonempty = '0;
    for (int k = 0; k < N; k++) begin
      if (pick_hot[k]) nonempty = nonempty | queue_nonempty[k*C+:C];
    end
  end

  logic                  serve;
  logic [CLASS_BITS-1:0] serve_class;

  if (C == 1) begin : g_one_class

    assign serve = pick_valid && nonempty[0];
    assign serve_class = '0;

  end else begin : g_classes

    // Current class and remaining credit of each output
    logic [   CLASS_BITS-1:0] turn           [N];
    logic [LBS_QUANTUM_W-1:0] credit         [N];

    // Copy of the matched output's entry, taken in cycle 2t-2
    logic [   CLASS_BITS-1:0] turn_cur;
    logic [LBS_QUANTUM_W-1:0] credit_cur;
    logic [LBS_QUANTUM_W-1:0] credit_less;
    logic                     credit_left;

    logic [   CLASS_BITS-1:0] turn_new;
    logic [LBS_QUANTUM_W-1:0] credit_new;
    logic [LBS_QUANTUM_W-1:0] quantum_less   [C];
    logic [            C-1:0] weighted;
    logic [            C-1:0] strict_ready;
    logic [            C-1:0] weighted_ready;
    logic [   CLASS_BITS-1:0] strict_class;
    logic [   CLASS_BITS-1:0] next_class;

    // Matches come at least two cycles apart, so the entry read here has already taken the
    // update of the previous pick and no bypass is needed.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_cur    <= '0;
        credit_cur  <= '0;
        credit_less <= '0;
        credit_left <= 1'b0;
      end else if (match_valid) begin
        turn_cur    <= turn[match_out];
        credit_cur  <= credit[match_out];
        credit_less <= credit[match_out] - LBS_QUANTUM_W'(1);
        credit_left <= credit[match_out] != '0;
      end
    end

    always_comb begin
      for (int c = 0; c < C; c++) begin
        weighted[c] = !ctrl.class_strict[c] && (ctrl.class_quantum[c] != '0);
        quantum_less[c] = ctrl.class_quantum[c] - LBS_QUANTUM_W'(1);
      end
      strict_ready   = nonempty & ctrl.class_strict[C-1:0];
      weighted_ready = nonempty & weighted;

      strict_class   = '0;
      for (int c = 0; c < C; c++) begin
        if (strict_ready[c]) strict_class = CLASS_BITS'(c);
      end

      // First ready class after the current one, the current one itself last
      next_class = turn_cur;
      for (int step = C; step >= 1; step--) begin
        if (weighted_ready[CLASS_BITS'(turn_cur+CLASS_BITS'(step))]) begin
          next_class = CLASS_BITS'(turn_cur + CLASS_BITS'(step));
        end
      end

      serve       = 1'b0;
      serve_class = '0;
      turn_new    = turn_cur;
      credit_new  = credit_cur;
      if (|strict_ready) begin
        serve       = 1'b1;
        serve_class = strict_class;
      end else if (weighted_ready[turn_cur] && credit_left) begin
        serve       = 1'b1;
        serve_class = turn_cur;
        credit_new  = credit_less;
      end else if (|weighted_ready) begin
        serve       = 1'b1;
        serve_class = next_class;
        turn_new    = next_class;
        credit_new  = quantum_less[next_class];
      end
      serve = serve && pick_valid;
    end

    // Every pick writes its entry back, changed or not, so the write enables come straight from
    // the one-hot output register and not from the class choice.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int k = 0; k < N; k++) begin
          turn[k]   <= '0;
          credit[k] <= '0;
        end
      end else if (pick_valid) begin
        for (int k = 0; k < N; k++) begin
          if (pick_hot[k]) begin
            turn[k]   <= turn_new;
            credit[k] <= credit_new;
          end
        end
      end
    end

`ifndef SYNTHESIS
    a_entry_copy :
    assert property (@(posedge clk) disable iff (!rst_n)
        pick_valid |-> turn_cur == turn[pick_out] && credit_cur == credit[pick_out]);
`endif

  end

  // Dequeue in cycle 2t
  logic                   deq_q_valid;
  logic [ LBS_SLOT_W-1:0] deq_mslot;
  logic [LBS_EPOCH_W-1:0] deq_epoch;
  logic [  NODE_BITS-1:0] deq_out;
  logic [ CLASS_BITS-1:0] deq_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_q_valid <= 1'b0;
      deq_mslot   <= '0;
      deq_epoch   <= '0;
      deq_out     <= '0;
      deq_class   <= '0;
      cioq_empty  <= 1'b0;
    end else begin
      deq_q_valid <= serve;
      cioq_empty  <= pick_cioq && !serve;
      if (serve) begin
        deq_mslot <= pick_mslot;
        deq_epoch <= pick_epoch;
        deq_out   <= pick_out;
        deq_class <= serve_class;
      end
    end
  end

  assign deq_valid = deq_q_valid;
  always_comb begin
    deq     = '0;
    deq.qid = queue_of(LBS_NODE_W'(deq_out), LBS_CLASS_W'(deq_class));
  end

  // Requests waiting for their response
  typedef struct packed {
    logic                   valid;
    logic [LBS_SLOT_W-1:0]  mslot;
    logic [LBS_EPOCH_W-1:0] epoch;
    logic [NODE_BITS-1:0]   out;
    logic [CLASS_BITS-1:0]  cls;
  } pending_t;

  pending_t pending[LBS_DEQ_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < LBS_DEQ_LAT; i++) pending[i] <= '0;
    end else begin
      pending[0] <= '{
          valid: deq_q_valid,
          mslot: deq_mslot,
          epoch: deq_epoch,
          out: deq_out,
          cls: deq_class
      };
      for (int i = 1; i < LBS_DEQ_LAT; i++) pending[i] <= pending[i-1];
    end
  end

  // Launch in cycle 2t+3
  pending_t launch_src;

  assign launch_src = pending[LBS_DEQ_LAT-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
      launch       <= '0;
    end else begin
      launch_valid <= deq_rsp_valid && deq_rsp.ok && launch_src.valid;
      if (deq_rsp_valid) begin
        launch       <= '0;
        launch.mslot <= launch_src.mslot;
        launch.epoch <= launch_src.epoch;
        launch.dst   <= LBS_NODE_W'(launch_src.out);
        launch.cls   <= LBS_CLASS_W'(launch_src.cls);
        launch.ptr   <= deq_rsp.ptr;
        launch.nends <= deq_rsp.nends;
      end
    end
  end

`ifndef SYNTHESIS
  a_match_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) match_valid |=> !match_valid);
  a_deq_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> nonempty[serve_class]);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_rsp_valid == pending[LBS_DEQ_LAT-1].valid);
  a_deq_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) deq_valid |=> !deq_valid);
  a_pick_hot :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pick_hot == N'(1) << pick_out);
  a_cioq_empty_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cioq_empty && deq_valid));
  a_cioq_empty_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cioq_empty |=> !cioq_empty);
`endif

endmodule
