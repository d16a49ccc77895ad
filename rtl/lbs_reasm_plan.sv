// Chunk plan of one cell: where each chunk starts in the payload, how long it is and whether it
// opens or closes a packet, compacted onto the lanes in stream order. Which candidates exist is
// decided a stage earlier.
module lbs_reasm_plan #(
    parameter int unsigned LANES = 6,
    localparam int unsigned Candidates = 11
) (
    input  logic [Candidates-1:0]      cand_valid,
    input  logic [Candidates-1:0]      cand_last,
    input  logic [           6:0]      fill0,
    input  logic                       sent0,
    input  logic [           9:0]      len0,
    input  logic [           1:0]      full0,
    input  logic [           9:0]      tail_start,
    input  logic [           9:0]      tail_len,
    input  logic [           2:0]      nends,
    input  logic [           3:1][9:0] seg_start,
    input  logic [           3:1][9:0] seg_len,
    input  logic [           6:0]      next_fill,
    output logic [     LANES-1:0]      lane_valid,
    output logic [     LANES-1:0]      lane_purge,
    output logic [     LANES-1:0]      lane_first,
    output logic [     LANES-1:0]      lane_last,
    output logic [     LANES-1:0]      lane_uses_partial,
    output logic [     LANES-1:0][9:0] lane_offset,
    output logic [     LANES-1:0][7:0] lane_nbytes,
    output logic [           9:0]      partial_offset,
    output logic [           7:0]      partial_nbytes,
    output logic                       partial_uses,
    output logic [           2:0]      done_count,
    output logic [           3:0]      cand_count
);

  function automatic logic [7:0] min128(logic [9:0] value);
    return (value >= 10'd128) ? 8'd128 : value[7:0];
  endfunction

  // Candidate chunks in stream order: purge, seg0 (three), three whole packets (two each), tail
  logic [Candidates-1:0]      cand_first;
  logic [Candidates-1:0]      cand_uses_partial;
  logic [Candidates-1:0][9:0] cand_offset;
  logic [Candidates-1:0][7:0] cand_nbytes;

  always_comb begin
    cand_first        = '0;
    cand_uses_partial = '0;
    cand_offset       = '0;
    cand_nbytes       = '0;

    for (int i = 0; i < 3; i++) begin
      cand_offset[1+i] = 10'(128 * i) - 10'(fill0);
      cand_nbytes[1+i] = (nends != '0) ? min128(len0 - 10'(128 * i)) : 8'd128;
    end
    cand_first[1]        = !sent0;
    cand_uses_partial[1] = fill0 != '0;

    for (int k = 1; k < 4; k++) begin
      for (int j = 0; j < 2; j++) begin
        cand_offset[4+2*(k-1)+j] = seg_start[k] + 10'(128 * j);
        cand_nbytes[4+2*(k-1)+j] = min128(seg_len[k] - 10'(128 * j));
      end
      cand_first[4+2*(k-1)] = 1'b1;
    end

    cand_offset[10] = tail_start;
    cand_nbytes[10] = 8'd128;
    cand_first[10] = 1'b1;

    // New partial beat
    partial_uses = 1'b0;
    if (nends == '0) begin
      partial_offset = {full0, 7'd0} - 10'(fill0);
      partial_nbytes = 8'(next_fill);
      partial_uses   = (full0 == 2'd0) && (fill0 != '0);
    end else begin
      partial_offset = tail_start + ((tail_len >= 10'd128) ? 10'd128 : 10'd0);
      partial_nbytes = 8'(next_fill);
    end
  end

  // Compaction of the candidates onto the lanes, in order
  always_comb begin
    int unsigned used;
    lane_valid        = '0;
    lane_purge        = '0;
    lane_first        = '0;
    lane_last         = '0;
    lane_uses_partial = '0;
    lane_offset       = '0;
    lane_nbytes       = '0;
    done_count        = '0;
    used              = 0;
    for (int c = 0; c < int'(Candidates); c++) begin
      if (cand_valid[c]) begin
        for (int l = 0; l < int'(LANES); l++) begin
          if (used == l) begin
            lane_valid[l]        = 1'b1;
            lane_purge[l]        = c == 0;
            lane_first[l]        = cand_first[c];
            lane_last[l]         = cand_last[c];
            lane_uses_partial[l] = cand_uses_partial[c];
            lane_offset[l]       = cand_offset[c];
            lane_nbytes[l]       = cand_nbytes[c];
          end
        end
        used++;
        if (cand_last[c] && (c != 0)) done_count++;
      end
    end
    cand_count = 4'(used);
  end

endmodule
