// Advances a time base by 0 to N slots. At most one frame boundary can be crossed, because no
// frame is shorter than N slots. A pending switch for the next frame takes effect at that
// boundary, or is dropped there when switch_allow is low (too close to the previous switch).
// MAX_STEP bounds the step, which keeps the arithmetic of a one-slot step short. With
// DEFER_EPOCH_SLOT the first slot of a new epoch is left for the caller to take from the age.
module lbs_slot_timer_step
  import lbs_pkg::*;
#(
    parameter lbs_cfg_t CFG = LBS_CFG_DEFAULT,
    parameter type time_t = lbs_time_t,
    parameter int unsigned MAX_STEP = CFG.nodes,
    parameter bit DEFER_EPOCH_SLOT = 1'b0,
    localparam int unsigned STEP_W = $clog2(CFG.nodes) + 1
) (
    input  time_t              cur,
    input  logic  [STEP_W-1:0] step,
    input  logic               switch_allow,
    output time_t              next,
    output logic               skipped
);

  localparam logic [LBS_AGE_W-1:0] AGE_MAX = '1;
  localparam logic [LBS_SPAN_W-1:0] SPAN_MAX = '1;

  // Slot counts advance as a short add on the low bits. Each upper bit toggles on its carry when
  // every upper bit below it is set. This is written bit by bit, because synthesis folded a select
  // of the upper bits' increment into one 48-bit ripple chain that missed the clock.
  function automatic logic [LBS_SLOT_W-1:0] advance(logic [LBS_SLOT_W-1:0] value,
                                                    logic [STEP_W-1:0] amount);
    logic [STEP_W:0] low;
    logic [LBS_SLOT_W-1:0] below;
    logic [LBS_SLOT_W-1:0] result;
    low = {1'b0, value[STEP_W-1:0]} + {1'b0, amount};
    result = value;
    result[STEP_W-1:0] = low[STEP_W-1:0];
    for (int unsigned i = STEP_W; i < LBS_SLOT_W; i++) begin
      below = (LBS_SLOT_W'(1) << i) - (LBS_SLOT_W'(1) << STEP_W);
      result[i] = value[i] ^ (low[STEP_W] && ((value & below) == below));
    end
    return result;
  endfunction

  // Spans saturate, so a frame length only needs its low bits and a flag for the rest
  function automatic logic [LBS_SPAN_W-1:0] span_of(logic [LBS_FLEN_W-1:0] len);
    return (len[LBS_FLEN_W-1:LBS_SPAN_W] != '0) ? SPAN_MAX : len[LBS_SPAN_W-1:0];
  endfunction

  logic [ LBS_POS_W-1:0] pos_sum;
  // The wrap is the sign, and a wrapped position fits its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LBS_FLEN_W+1:0] pos_over;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  wraps;
  logic                  switching;
  logic [   LBS_AGE_W:0] age_sum;
  logic [  LBS_SPAN_W:0] span_sum;

  always_comb begin
    // The wrap and the wrapped position come from one three-input add beside the plain sum, so
    // the 17-bit frame length costs one carry chain and not a compare followed by a subtract
    pos_sum = cur.pos + LBS_POS_W'(step);
    pos_over = (LBS_FLEN_W + 2)'(cur.pos) + (LBS_FLEN_W + 2)'(step) -
        (LBS_FLEN_W + 2)'(cur.frame_len);
    wraps = !pos_over[LBS_FLEN_W+1];
    switching = wraps && cur.switch_armed && (cur.frame + 1'b1 == cur.switch_frame);
    skipped = switching && !switch_allow;
    age_sum = (LBS_AGE_W + 1)'(cur.epoch_age) + (LBS_AGE_W + 1)'(step);
    span_sum = (LBS_SPAN_W + 1)'(cur.epoch_span) + (LBS_SPAN_W + 1)'(span_of(cur.frame_len));

    next = cur;
    next.slot = advance(cur.slot, step);
    next.rx_slot = advance(cur.rx_slot, step);
    next.pos = wraps ? LBS_POS_W'(pos_over) : pos_sum;
    next.frame = wraps ? cur.frame + 1'b1 : cur.frame;
    next.epoch_age = age_sum[LBS_AGE_W] ? AGE_MAX : age_sum[LBS_AGE_W-1:0];
    if (wraps) next.epoch_span = span_sum[LBS_SPAN_W] ? SPAN_MAX : span_sum[LBS_SPAN_W-1:0];

    // Switch frame
    if (skipped) begin
      next.switch_armed = 1'b0;
    end else if (switching) begin
      next.epoch      = cur.switch_epoch;
      next.prev_epoch = cur.epoch;
      next.frame_len  = cur.switch_len;
      // The frame ends within this step, so the distance to its end fits the step's width
      if (MAX_STEP == 1) next.epoch_slot = next.slot;
      else if (!DEFER_EPOCH_SLOT)
        next.epoch_slot = advance(cur.slot, STEP_W'(cur.frame_len - LBS_FLEN_W'(cur.pos)));
      next.epoch_age    = LBS_AGE_W'(next.pos);
      next.epoch_span   = span_of(cur.switch_len);
      next.switch_armed = 1'b0;
    end

    next.frame_start = (next.pos == '0);
  end

endmodule
