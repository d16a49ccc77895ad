// Bank choice of one egress allocation cycle. The banks are ranked by their free chunks a cycle
// ahead, and each slot of the cycle takes the next bank in that order that has a chunk ready, so
// the slots of one cycle never share a bank. While the work context holds a reserved address,
// slot 0 is that address and the other slots avoid its bank.
module lbs_egress_pick #(
    parameter int unsigned BANKS = 6,
    parameter int unsigned SLOTS = 4,
    parameter int unsigned IDX_W = 10,
    parameter int unsigned COUNT_W = 11,
    localparam int unsigned BankW = $clog2(BANKS),
    localparam int unsigned PtrW = BankW + IDX_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [BANKS-1:0][COUNT_W-1:0] free_count,
    input  logic [BANKS-1:0]              free_avail,
    input  logic [BANKS-1:0][  IDX_W-1:0] free_head,
    input  logic                          cont,
    input  logic [ PtrW-1:0]              cont_ptr,
    output logic [SLOTS-1:0][  BANKS-1:0] slot_onehot,
    output logic [SLOTS-1:0]              slot_avail,
    output logic [SLOTS-1:0][   PtrW-1:0] slot_ptr
);

  logic [BANKS-1:0][BANKS-1:0] pref_q;  // pref_q[k][b]: bank b is k-th in preference
  logic [BANKS-1:0]            cont_onehot;
  logic [SLOTS-1:0][BANKS-1:0] cont_pick;
  logic [SLOTS-1:0][BANKS-1:0] start_pick;

  always_comb begin
    for (int b = 0; b < int'(BANKS); b++) begin
      cont_onehot[b] = cont_ptr[PtrW-1:IDX_W] == BankW'(b);
    end
  end

  // Preference order: the banks with the most free chunks first, lower bank first on a tie. It is
  // ranked from free counts a few cycles old, which only costs balance, never a wrong pop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(BANKS); k++) pref_q[k] <= BANKS'(1) << k;
    end else begin
      for (int b = 0; b < int'(BANKS); b++) begin
        int unsigned rank;
        rank = 0;
        for (int a = 0; a < int'(BANKS); a++) begin
          if ((free_count[a] > free_count[b]) || ((free_count[a] == free_count[b]) && (a < b))) begin
            rank++;
          end
        end
        for (int k = 0; k < int'(BANKS); k++) pref_q[k][b] <= rank == k;
      end
    end
  end

  // Both slot sets are picked before the select between them, each taking the usable banks in
  // preference order
  always_comb begin
    int unsigned start_n;
    int unsigned cont_n;
    start_pick   = '0;
    cont_pick    = '0;
    start_n      = 0;
    cont_n       = 1;
    cont_pick[0] = cont_onehot;
    for (int k = 0; k < int'(BANKS); k++) begin
      if ((pref_q[k] & free_avail) != '0) begin
        for (int i = 0; i < int'(SLOTS); i++) begin
          if (start_n == i) start_pick[i] = pref_q[k];
        end
        start_n++;
      end
      if ((pref_q[k] & free_avail & ~cont_onehot) != '0) begin
        for (int i = 1; i < int'(SLOTS); i++) begin
          if (cont_n == i) cont_pick[i] = pref_q[k];
        end
        cont_n++;
      end
    end
  end

  // Whether a slot gets a bank only depends on how many banks are usable, which is quicker to
  // find than the pick itself and feeds the lane decisions
  logic [BankW:0] start_usable;
  logic [BankW:0] cont_usable;

  assign start_usable = ($bits(start_usable))'($countones(free_avail));
  assign cont_usable  = ($bits(cont_usable))'($countones(free_avail & ~cont_onehot));

  // The picks are one-hot, so the address is an AND-OR of the list heads. Slot 0 of a reserved
  // address passes it through.
  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      slot_onehot[i] = cont ? cont_pick[i] : start_pick[i];
      slot_avail[i]  = cont ? (i == 0) || (32'(cont_usable) >= i) : (32'(start_usable) > i);
      slot_ptr[i]    = '0;
      for (int b = 0; b < int'(BANKS); b++) begin
        slot_ptr[i] = slot_ptr[i] | ({BankW'(b), free_head[b]} & {PtrW{slot_onehot[i][b]}});
      end
    end
    if (cont) slot_ptr[0] = cont_ptr;
  end

`ifndef SYNTHESIS
  // The preference order is a permutation of the banks
  for (genvar k = 0; k < BANKS; k++) begin : gen_pref
    logic [BANKS-1:0] placed;
    for (genvar p = 0; p < BANKS; p++) begin : gen_place
      assign placed[p] = pref_q[p][k];
    end

    assert property (@(posedge clk) disable iff (!rst_n) $onehot(pref_q[k]))
    else $error("lbs_egress_pick: preference position %0d holds no single bank", k);

    assert property (@(posedge clk) disable iff (!rst_n) $onehot(placed))
    else $error("lbs_egress_pick: bank %0d not placed once in the preference order", k);
  end

  // Picks agree with the counts and never share a bank, whenever the select is known
  logic known;

  assign known = !$isunknown({cont, cont_ptr});

  for (genvar i = 0; i < SLOTS; i++) begin : gen_slot
    assert property (@(posedge clk) disable iff (!rst_n)
        known |-> slot_avail[i] == (slot_onehot[i] != '0))
    else $error("lbs_egress_pick: slot %0d availability differs from its pick", i);

    assert property (@(posedge clk) disable iff (!rst_n)
        known && (i > 0 || !cont) && slot_avail[i] |-> (slot_onehot[i] & free_avail) != '0)
    else $error("lbs_egress_pick: slot %0d given a bank without a ready chunk", i);

    for (genvar j = i + 1; j < SLOTS; j++) begin : gen_pair
      assert property (@(posedge clk) disable iff (!rst_n)
          known |-> (slot_onehot[i] & slot_onehot[j]) == '0)
      else $error("lbs_egress_pick: slots %0d and %0d share a bank", i, j);
    end
  end
`endif

endmodule
