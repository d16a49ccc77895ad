// Intermediate store: one cell per output in each of two banks, the bank being bit log2(N) of the
// match slot. A first-stage cell is written in the odd cycle after it arrives and read back in the
// even cycle of the slot before its drain slot t + D(k), to be presented in the even cycle of the
// drain slot. A cell due in the slot after its arrival skips the RAM through the write stage, and
// a cell due in its own arrival slot is cut through from the receive side to the output.
module lbs_mid
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter type ctrl_t = lbs_ctrl_t,
    parameter type wr_t = lbs_mid_wr_t,
    parameter type rd_t = lbs_mid_rd_t,
    parameter type ev_t = lbs_mid_ev_t
) (
    input logic clk,
    input logic rst_n,

    // Only the slot, its parity, the node state and tx_hold are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input time_t slot_time,
    // Only the node id and the fabric latency are used.
    input ctrl_t ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input lbs_peer_state_e peer_state[LBS_MAX_NODES],

    input logic mid_wr_valid,
    input wr_t  mid_wr,

    output logic mid_rd_valid,
    output rd_t  mid_rd,

    output ev_t ev
);

  localparam int unsigned N = CFG.nodes;
  localparam int unsigned NODE_BITS = node_bits(CFG);
  localparam int unsigned ENTRIES = 2 * N;
  localparam int unsigned ADDR_W = NODE_BITS + 1;
  localparam int unsigned DATA_W = LBS_CELL_W;
  localparam int unsigned CODE_W = CFG.secded ? DATA_W + secded_check_bits(DATA_W) : DATA_W;
  localparam int unsigned TAG_W = LBS_MSLOT_W;
  localparam int unsigned WINDOW = 2 * N - 2;

  typedef logic [LBS_SLOT_W-1:0] slot_t;

  // Peers up at this node; the node itself always is. The transmitter sends nothing in a cycle
  // with tx_hold, which in service comes just before the node leaves it.
  logic         in_service;
  logic         in_service_q;
  logic         send_ok;
  logic         leaving;
  logic [N-1:0] node_up;

  always_comb begin
    in_service = slot_time.node_state == LBS_NODE_IN_SERVICE;
    leaving = in_service_q && !in_service;
    send_ok = in_service && !slot_time.tx_hold;
    for (int n = 0; n < N; n++) begin
      node_up[n] = peer_state[n] == LBS_PEER_UP;
    end
    node_up[ctrl.node_id[NODE_BITS-1:0]] = 1'b1;
  end

  // Output and match slot of drain slot s, worked out in slot s-2: the output and D(k) - 2 in the
  // even cycle, the match slot in the odd cycle, which keeps one wide subtraction per cycle. The
  // pair of the current slot is kept for the cut-through.
  logic  [  NODE_BITS-1:0] ahead_out;
  logic  [LBS_MSLOT_W-1:0] ahead_back;
  logic  [  NODE_BITS-1:0] ahead_out_q;
  logic  [LBS_MSLOT_W-1:0] ahead_back_q;
  slot_t                   ahead_mslot;
  logic  [  NODE_BITS-1:0] next_out;
  slot_t                   next_mslot;
  logic  [  NODE_BITS-1:0] cur_out;
  slot_t                   cur_mslot;

  always_comb begin
    ahead_out   = ctrl.node_id[NODE_BITS-1:0] + slot_time.slot[NODE_BITS-1:0] + NODE_BITS'(2);
    ahead_back  = offset_d(CFG, ctrl.lambda, LBS_NODE_W'(ahead_out)) - LBS_MSLOT_W'(2);
    ahead_mslot = slot_time.slot - slot_t'(ahead_back_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_out_q  <= '0;
      ahead_back_q <= '0;
    end else if (!slot_time.odd) begin
      ahead_out_q  <= ahead_out;
      ahead_back_q <= ahead_back;
    end
  end

  // Entry state in flops. A doomed entry was held when the node left service and can only be
  // dropped as stale.
  logic [ENTRIES-1:0] entry_valid;
  logic [ENTRIES-1:0] entry_doomed;
  logic [  TAG_W-1:0] entry_tag    [ENTRIES];

  // Drain check of slot s, in the even cycle of slot s-1
  logic [ ADDR_W-1:0] check_addr;
  logic               check_fire;
  logic               check_held;
  logic               check_live;
  logic               check_send;
  logic               check_stale;
  logic               check_fenced;

  always_comb begin
    check_addr = {next_mslot[NODE_BITS], next_out};
    check_fire = !slot_time.odd;
    check_held   = check_fire && entry_valid[check_addr] &&
        (entry_tag[check_addr] == next_mslot[TAG_W-1:0]);
    check_live = check_held && !entry_doomed[check_addr] && in_service;
    check_send = check_live && node_up[next_out];
    check_fenced = check_live && !node_up[next_out];
    check_stale = check_fire && entry_valid[check_addr] && !check_live;
  end

  // Drain results, kept for the write stage and the cut-through of slot s
  logic                   read_send;
  logic                   next_held;
  logic                   next_up;
  logic                   next_service;
  logic                   cur_busy;
  logic                   cur_up;
  logic                   cur_service;

  // Arrival register, loaded in the even cycle of the arrival
  logic                   wr_valid;
  logic                   wr_cut;
  logic                   wr_cut_conflict;
  logic                   wr_cut_stale;
  logic                   wr_cut_fenced;
  logic  [LBS_NODE_W-1:0] wr_dst;
  slot_t                  wr_mslot;
  slot_t                  wr_age;
  logic  [    DATA_W-1:0] wr_word;

  logic                   cut_match;
  logic                   cut_take;
  logic                   rd_hold_valid;
  logic  [    DATA_W-1:0] rd_hold;

  always_comb begin
    cut_match = mid_wr_valid && !slot_time.odd && (mid_wr.dst == LBS_NODE_W'(cur_out)) &&
        (mid_wr.mslot == cur_mslot);
    cut_take = cut_match && !cur_busy && cur_service && send_ok && cur_up;
  end

  // Write stage, odd cycle: the arrival is classified by its drain slot
  logic [LBS_MSLOT_W-1:0] wr_offset;
  logic                   wr_in_range;
  logic                   wr_late;
  logic                   wr_due_next;
  logic [     ADDR_W-1:0] wr_addr;
  logic                   wr_stage;
  logic                   wr_store;
  logic                   wr_bypass;
  logic                   wr_conflict;
  logic                   wr_fenced;
  logic                   wr_stale;
  logic                   wr_claim;
  logic                   wr_evict;

  always_comb begin
    wr_offset = offset_d(CFG, ctrl.lambda, wr_dst);
    wr_in_range = (wr_age[LBS_SLOT_W-1:LBS_MSLOT_W] == '0) && (32'(wr_dst) < N) &&
        (wr_age[LBS_MSLOT_W-1:0] <= wr_offset) &&
        (wr_age[LBS_MSLOT_W-1:0] + LBS_MSLOT_W'(WINDOW) >= wr_offset);
    wr_late = wr_age[LBS_MSLOT_W-1:0] == wr_offset;
    wr_due_next = wr_age[LBS_MSLOT_W-1:0] + LBS_MSLOT_W'(1) == wr_offset;
    wr_addr = {wr_mslot[NODE_BITS], wr_dst[NODE_BITS-1:0]};
    wr_stage = wr_valid && slot_time.odd && !wr_cut;

    wr_store = 1'b0;
    wr_bypass = 1'b0;
    wr_conflict = 1'b0;
    wr_fenced = 1'b0;
    wr_stale = 1'b0;
    wr_claim = 1'b0;
    wr_evict = 1'b0;
    if (wr_stage) begin
      if (wr_cut_conflict) begin
        wr_conflict = 1'b1;
      end else if (wr_cut_stale) begin
        wr_stale = 1'b1;
      end else if (wr_cut_fenced) begin
        wr_fenced = 1'b1;
      end else if (!wr_in_range || wr_late) begin
        wr_stale = 1'b1;
      end else if (wr_due_next) begin
        // The entry of the next slot was checked in this slot's even cycle, so the cell goes
        // straight to the output register. Dropped or not, it claims the entry for the slot.
        if (wr_dst[NODE_BITS-1:0] != next_out) begin
          wr_stale = 1'b1;
        end else begin
          wr_claim = !next_held;
          if (next_held) wr_conflict = 1'b1;
          else if (!next_service) wr_stale = 1'b1;
          else if (!next_up) wr_fenced = 1'b1;
          else if (!send_ok) wr_stale = 1'b1;
          else wr_bypass = 1'b1;
        end
      end else if (entry_valid[wr_addr]) begin
        // A doomed cell of another match slot was left behind by a slot count reload, which moved
        // its drain check. It is replaced, and its stale drop is counted later.
        if (entry_doomed[wr_addr] && (entry_tag[wr_addr] != wr_mslot[TAG_W-1:0])) begin
          wr_store = 1'b1;
          wr_evict = 1'b1;
        end else begin
          wr_conflict = 1'b1;
        end
      end else begin
        wr_store = 1'b1;
      end
    end
  end

  // Store, one port: reads in even cycles, writes in odd cycles
  logic              ram_en;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;
  logic [DATA_W-1:0] read_data;
  logic              read_sec;
  logic              read_ded;

  assign ram_en   = check_send || wr_store;
  assign ram_we   = wr_store;
  assign ram_addr = wr_store ? wr_addr : check_addr;

  if (CFG.secded) begin : g_secded

    lbs_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(wr_word),
        .code(ram_wdata)
    );

    lbs_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code      (ram_rdata),
        .data      (read_data),
        .single_err(read_sec),
        .double_err(read_ded)
    );

  end else begin : g_plain

    assign ram_wdata = wr_word;
    assign read_data = ram_rdata;
    assign read_sec  = 1'b0;
    assign read_ded  = 1'b0;

  end

  lbs_ram_1p #(
      .DEPTH(ENTRIES),
      .WIDTH(CODE_W)
  ) u_store (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Slot pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_service_q <= 1'b0;
      next_out     <= '0;
      next_mslot   <= '0;
      cur_out      <= '0;
      cur_mslot    <= '0;
      cur_busy     <= 1'b0;
      cur_up       <= 1'b0;
      cur_service  <= 1'b0;
      read_send    <= 1'b0;
      next_held    <= 1'b0;
      next_up      <= 1'b0;
      next_service <= 1'b0;
    end else begin
      in_service_q <= in_service;
      if (slot_time.odd) begin
        next_out    <= ahead_out_q;
        next_mslot  <= ahead_mslot;
        cur_out     <= next_out;
        cur_mslot   <= next_mslot;
        cur_busy    <= next_held || wr_claim;
        cur_up      <= next_up;
        cur_service <= next_service;
        read_send   <= 1'b0;
      end else begin
        read_send    <= check_send;
        next_held    <= check_held;
        next_up      <= node_up[next_out];
        next_service <= in_service;
      end
    end
  end

  // Entry flags: set by the write stage, cleared by the drain check
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid  <= '0;
      entry_doomed <= '0;
      for (int e = 0; e < ENTRIES; e++) entry_tag[e] <= '0;
    end else begin
      if (leaving) entry_doomed <= '1;
      if (wr_store) begin
        entry_valid[wr_addr]  <= 1'b1;
        entry_doomed[wr_addr] <= !in_service;
        entry_tag[wr_addr]    <= wr_mslot[TAG_W-1:0];
      end else if (check_fire && entry_valid[check_addr]) begin
        entry_valid[check_addr] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid        <= 1'b0;
      wr_cut          <= 1'b0;
      wr_cut_conflict <= 1'b0;
      wr_cut_stale    <= 1'b0;
      wr_cut_fenced   <= 1'b0;
      wr_dst          <= '0;
      wr_mslot        <= '0;
      wr_age          <= '0;
    end else begin
      wr_valid <= mid_wr_valid && !slot_time.odd;
      if (mid_wr_valid && !slot_time.odd) begin
        wr_cut          <= cut_take;
        wr_cut_conflict <= cut_match && cur_busy;
        wr_cut_stale    <= cut_match && !cur_busy && !(cur_service && (send_ok || !cur_up));
        wr_cut_fenced   <= cut_match && !cur_busy && cur_service && !cur_up;
        wr_dst          <= mid_wr.dst;
        wr_mslot        <= mid_wr.mslot;
        wr_age          <= slot_time.slot - mid_wr.mslot;
      end
    end
  end

  // Cell words carry no reset
  always_ff @(posedge clk) begin
    if (mid_wr_valid && !slot_time.odd) wr_word <= mid_wr.word;
    if (slot_time.odd && wr_bypass) rd_hold <= wr_word;
    else if (slot_time.odd && read_send) rd_hold <= read_data;
  end

  // Output register, loaded in the odd cycle and shown in the even cycle of the drain slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_hold_valid <= 1'b0;
    end else if (slot_time.odd) begin
      rd_hold_valid <= wr_bypass || (read_send && !read_ded && send_ok);
    end else begin
      rd_hold_valid <= 1'b0;
    end
  end

  // The cut-through only steers the valid. The word mux is selected by a flop to keep the receive
  // path short.
  always_comb begin
    mid_rd_valid = (rd_hold_valid && send_ok) || cut_take;
    mid_rd       = '0;
    mid_rd.word  = rd_hold_valid ? rd_hold : mid_wr.word;
  end

  // Late stale drops
  //
  // Cells lost to a service change after their drain check, and doomed cells replaced in the write
  // stage, are counted when the stale event of a cycle is free. We wait for a cycle with no
  // arrival in the write stage or no held entry at the drain check, so that every other event
  // stays in the cycle that belongs to its own cell.
  localparam int unsigned OWED_W = ADDR_W + 2;

  logic [OWED_W-1:0] owed;
  logic [OWED_W-1:0] owed_add;
  logic              owed_free;
  logic              owed_take;

  always_comb begin
    owed_add = OWED_W'(wr_evict);
    if (slot_time.odd) owed_add += OWED_W'(read_send && !read_ded && !send_ok);
    else owed_add += OWED_W'(rd_hold_valid && !send_ok);
    owed_free = slot_time.odd ? !wr_valid : !entry_valid[check_addr];
    owed_take = owed_free && (owed != '0);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed <= '0;
    else owed <= owed + owed_add - OWED_W'(owed_take);
  end

  // Events
  ev_t ev_next;

  always_comb begin
    ev_next             = '0;
    ev_next.conflict    = wr_conflict;
    ev_next.sec         = slot_time.odd && read_send && read_sec;
    ev_next.ded         = slot_time.odd && read_send && read_ded;
    ev_next.fenced_drop = wr_fenced || check_fenced;
    ev_next.stale_drop  = wr_stale || check_stale || owed_take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ev <= '0;
    else ev <= ev_next;
  end

`ifndef SYNTHESIS
  a_wr_even :
  assert property (@(posedge clk) disable iff (!rst_n) mid_wr_valid |-> !slot_time.odd);
  a_rd_even :
  assert property (@(posedge clk) disable iff (!rst_n) mid_rd_valid |-> !slot_time.odd);
  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_we |-> !entry_valid[ram_addr] || entry_doomed[ram_addr]);
  a_owed_room :
  assert property (@(posedge clk) disable iff (!rst_n) owed <= OWED_W'(2 * ENTRIES));
  a_owed_alone :
  assert property (@(posedge clk) disable iff (!rst_n) owed_take |-> !wr_stale && !check_stale);
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_hold_valid && cut_take));
  a_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) wr_stage |-> $onehot(
      {wr_store, wr_bypass, wr_conflict, wr_fenced, wr_stale}
  ));
  a_port_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(check_send && wr_store));
  a_one_event_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(wr_stage && check_fire) && !(wr_fenced && check_fenced) && !(wr_stale && check_stale));
`endif

endmodule
