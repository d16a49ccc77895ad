// Reference sequence of a BvN table, written from the selector's credit and stratum rules
// Only the VALID and OUT fields of a used word are read
/* verilator lint_off UNUSEDSIGNAL */
module lbs_bvn_sel_ref
  import lbs_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    // Strata modelled. A proof whose weights stay below 2^STRATA can model fewer.
    parameter int unsigned STRATA = LBS_BVN_STRATA,
    localparam int unsigned ROUND_W = (STRATA > 1) ? STRATA - 1 : 1,
    localparam int unsigned PART_W = STRATA + 1
) (
    input logic clk,
    input logic rst_n,

    // The run's table, held for the whole run
    input logic [ LBS_BVN_CNT_W-1:0] entries,
    input logic [LBS_TBL_WORD_W-1:0] words  [ENTRIES],

    // One step of the run: a restart starts the frame over, an excluded step is no use
    input logic step,
    input logic restart,
    input logic used,

    // This step's use, for the step itself
    output logic [LBS_TBL_ADDR_W-1:0] entry,
    output logic                      entry_valid,
    output logic [    LBS_NODE_W-1:0] entry_out,

    // Every entry's weight falls in the strata modelled
    output logic fits
);

  localparam int unsigned CREDIT_W = LBS_BVN_USES_W + 2;

  typedef logic signed [CREDIT_W-1:0] credit_t;

  function automatic int unsigned stratum_of(logic [LBS_BVN_WCODE_W:0] weight);
    int unsigned s;
    s = 0;
    for (int b = 1; b <= LBS_BVN_WCODE_W; b++) begin
      if (weight >= (LBS_BVN_WCODE_W + 1)'(1) << b) s = b;
    end
    return (s > LBS_BVN_STRATA - 1) ? LBS_BVN_STRATA - 1 : s;
  endfunction

  // Strata of the table
  logic    [LBS_BVN_WCODE_W:0] weight  [ENTRIES];
  logic    [LBS_TBL_ADDR_W-1:0] start   [ STRATA];
  logic    [ LBS_BVN_CNT_W-1:0] count   [ STRATA];
  credit_t                      uses    [ STRATA];
  credit_t                      wsum;

  always_comb begin
    fits = 1'b1;
    wsum = '0;
    for (int s = 0; s < STRATA; s++) begin
      start[s] = '0;
      count[s] = '0;
      uses[s]  = '0;
    end
    for (int h = 0; h < ENTRIES; h++) begin
      weight[h] = (LBS_BVN_WCODE_W + 1)'(words[h][LBS_BVN_WCODE_W-1:0]) + 1'b1;
      if (h < 32'(entries)) begin
        if (stratum_of(weight[h]) >= STRATA) fits = 1'b0;
        for (int s = 0; s < STRATA; s++) begin
          if (stratum_of(weight[h]) == s) begin
            if (count[s] == '0) start[s] = LBS_TBL_ADDR_W'(h);
            count[s] = count[s] + 1'b1;
            uses[s]  = uses[s] + CREDIT_W'(weight[h]);
          end
        end
        wsum = wsum + CREDIT_W'(weight[h]);
      end
    end
  end

  // Run state, started over by a restart step
  credit_t                      credit_q   [STRATA];
  logic    [LBS_TBL_ADDR_W-1:0] ptr_q      [STRATA];
  logic    [       ROUND_W-1:0] round_q    [STRATA];
  logic    [        STRATA-1:0] second_q;
  credit_t                      credit     [STRATA];
  logic    [LBS_TBL_ADDR_W-1:0] ptr        [STRATA];
  logic    [       ROUND_W-1:0] round      [STRATA];
  logic    [        STRATA-1:0] second;

  // One use
  int unsigned                  best;
  lbs_bvn_entry_t               word;
  logic    [LBS_BVN_WCODE_W:0]  use_weight;
  logic    [        PART_W-1:0] excess;
  logic    [ROUND_W+PART_W-1:0] product;
  logic    [        PART_W-1:0] power;
  logic    [        PART_W-1:0] residue;
  logic                         advance;

  always_comb begin
    for (int s = 0; s < STRATA; s++) begin
      credit[s] = restart ? '0 : credit_q[s];
      ptr[s]    = restart ? '0 : ptr_q[s];
      round[s]  = restart ? '0 : round_q[s];
    end
    second     = restart ? '0 : second_q;

    best       = 0;
    entry      = '0;
    word       = '0;
    use_weight = '0;
    excess     = '0;
    product    = '0;
    power      = '0;
    residue    = '0;
    advance    = 1'b0;

    if (used) begin
      // Credits, the largest taken, ties to the higher stratum
      for (int s = 0; s < STRATA; s++) credit[s] = credit[s] + uses[s];
      for (int s = 0; s < STRATA; s++) begin
        if (credit[s] >= credit[best]) best = s;
      end
      credit[best] = credit[best] - wsum;

      entry = start[best] + ptr[best];
      for (int h = 0; h < ENTRIES; h++) begin
        if (LBS_TBL_ADDR_W'(h) == entry) begin
          word       = lbs_bvn_entry_t'(words[h]);
          use_weight = weight[h];
        end
      end

      // Second use of the entry in this round
      power   = PART_W'(1) << best;
      excess  = PART_W'(use_weight) - power;
      product = (ROUND_W + PART_W)'(round[best]) * (ROUND_W + PART_W)'(excess);
      residue = PART_W'(product) & (power - 1'b1);
      if (second[best]) begin
        second[best] = 1'b0;
        advance      = 1'b1;
      end else if (residue + excess >= power) begin
        second[best] = 1'b1;
      end else begin
        advance = 1'b1;
      end

      if (advance) begin
        if (LBS_BVN_CNT_W'(ptr[best]) + 1'b1 == count[best]) begin
          ptr[best]   = '0;
          round[best] = ROUND_W'((PART_W'(round[best]) + 1'b1) & (power - 1'b1));
        end else begin
          ptr[best] = ptr[best] + 1'b1;
        end
      end
    end

    entry_valid = used && word.valid;
    entry_out   = used ? word.out : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < STRATA; s++) begin
        credit_q[s] <= '0;
        ptr_q[s]    <= '0;
        round_q[s]  <= '0;
      end
      second_q <= '0;
    end else if (step) begin
      credit_q <= credit;
      ptr_q    <= ptr;
      round_q  <= round;
      second_q <= second;
    end
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
