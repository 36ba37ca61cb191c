// ============================================================================
// sal_fe_pass.sv: front-end channel state and pass pipeline
// ============================================================================

module sal_fe_pass
  import sal_pkg::*;
#(
    parameter  int unsigned NUM_FE_CHANNELS = sal_pkg::NUM_CHANNELS,
    localparam int unsigned SERVED_W        = $clog2(NUM_FE_CHANNELS)
) (
    input  logic                               clk,
    input  logic                               rst_n,
    input  logic    [   AGC_TARGET_W-1:0]      agc_target,
    input  logic    [    AID_COUNT_W-1:0]      agc_fast_len,
    input  logic    [                4:0]      agc_fast_shift,
    input  logic    [NUM_FE_CHANNELS-1:0][4:0] agc_shift,
    input  logic    [NUM_FE_CHANNELS-1:0][4:0] tr_kp,
    input  logic    [NUM_FE_CHANNELS-1:0][4:0] tr_ki,
    input  logic    [NUM_FE_CHANNELS-1:0]      chan_reset,
    input  gen_t    [NUM_FE_CHANNELS-1:0]      chan_gen,
    input  logic                               start,
    input  logic    [       SERVED_W-1:0]      start_channel,
    input  gen_t                               start_gen,
    input  sample_t                            sample,
    output logic    [NUM_FE_CHANNELS-1:0]      sample_due,
    output logic                               done,
    output logic    [       SERVED_W-1:0]      done_channel,
    output logic                               push,
    output t2_t                                push_data
);

  // ==========================================================================
  // Widths and constants
  // ==========================================================================
  localparam int unsigned PASS_LATENCY = FE_PASS_LATENCY_MAX;
  localparam int unsigned LANES = 2;

  typedef logic [SERVED_W-1:0] served_t;

  // AGC
  localparam int unsigned GAIN_SHIFT = 14;
  localparam int unsigned SCALED_W = SAMPLE_W + AGC_GAIN_W;
  localparam int unsigned SCALED_KEEP_W = SCALED_W - GAIN_SHIFT + 1;
  localparam int unsigned SQUARE_W = 2 * T2_W;
  localparam int unsigned AGC_ERR_W = AGC_TARGET_W + 2;
  localparam int unsigned GAIN_SUM_W = AGC_ERR_W + 1;
  localparam int unsigned AGC_SHIFT_W = 5;
  localparam int unsigned ERROR_EXT_W = 1 << AGC_SHIFT_W;

  // Farrow
  localparam int unsigned MU_W = 16;
  localparam int unsigned TERM_W = T2_W + 4;
  localparam int unsigned A2_W = TERM_W + 1;
  localparam int unsigned A1_W = TERM_W + 2;
  localparam int unsigned PRODUCT3_W = TERM_W + MU_W + 1;
  localparam int unsigned PRODUCT2_W = A2_W + MU_W + 1;
  localparam int unsigned PRODUCT1_W = A1_W + MU_W + 1;
  localparam int unsigned CENTER_W = 32;
  localparam int unsigned OUTPUT_SHIFT = 16;

  // Gardner, loop and NCO
  localparam int unsigned GARDNER_W = 2 * T2_W;
  localparam int unsigned DETECT_W = GARDNER_W + 2;
  localparam int unsigned DETECT_SHIFT = 16;
  localparam int unsigned DETECT_WIDE_W = DETECT_W + DETECT_SHIFT;
  localparam int unsigned STEP_W = TR_INTEG_W + 2;
  localparam int unsigned LOOP_SUM_W = TR_INTEG_W + 4;
  localparam int unsigned NCO_SUM_W = NCO_W + 2;

  localparam logic signed [SCALED_KEEP_W-1:0] ROUND_ONE = SCALED_KEEP_W'(1);
  localparam logic signed [CENTER_W-1:0] SIXTH = CENTER_W'(FARROW_SIXTH);
  localparam logic signed [CENTER_W-1:0] CENTER_ROUND = CENTER_W'(1 << (OUTPUT_SHIFT - 1));
  localparam logic signed [GAIN_SUM_W-1:0] GAIN_MIN = GAIN_SUM_W'(1);
  localparam logic signed [GAIN_SUM_W-1:0] GAIN_MAX = GAIN_SUM_W'((1 << AGC_GAIN_W) - 1);
  localparam logic signed [STEP_W-1:0] STEP_MAX = {1'b0, {(STEP_W - 1) {1'b1}}};
  localparam logic signed [STEP_W-1:0] STEP_MIN = {1'b1, {(STEP_W - 1) {1'b0}}};
  localparam logic signed [LOOP_SUM_W-1:0] INTEG_MAX = LOOP_SUM_W'(TR_INTEG_LIMIT);
  localparam logic signed [LOOP_SUM_W-1:0] INTEG_MIN = -INTEG_MAX;
  localparam logic signed [LOOP_SUM_W-1:0] ADJUST_MAX = LOOP_SUM_W'(TR_STEP_LIMIT);
  localparam logic signed [LOOP_SUM_W-1:0] ADJUST_MIN = -ADJUST_MAX;
  localparam logic [NCO_SUM_W-1:0] NCO_ONE = NCO_SUM_W'(1) << NCO_W;
  localparam logic [AID_COUNT_W-1:0] AGC_COUNT_MAX = '1;

  localparam fe_state_t STATE_RESET = '{
      gain: AGC_GAIN_RESET,
      hist: '0,
      frac: '0,
      need: 2'd1,
      on_time: 1'b1,
      prev: '0,
      mid: '0,
      integ: '0,
      step_adj: '0,
      agc_count: '0
  };

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic logic signed [T2_W-1:0] part_of(input t2_t value, input int unsigned part);
    return (part == 0) ? value.i : value.q;
  endfunction

  function automatic logic signed [T2_W-1:0] saturate_t2(input logic signed [31:0] value);
    if (value > 32'sd2047) begin
      return T2_W'(2047);
    end else if (value < -32'sd2048) begin
      return T2_W'(-2048);
    end
    return T2_W'(value);
  endfunction

  function automatic logic signed [TERM_W-1:0] triple(input logic signed [TERM_W-1:0] value);
    return value + (value <<< 1);
  endfunction

  // Past 34 bits the integrator and the step both saturate, so the shifted
  // detector output is limited there without changing either result.
  function automatic logic signed [STEP_W-1:0] limit_step(
      input logic signed [DETECT_WIDE_W-1:0] value);
    if (value > DETECT_WIDE_W'(STEP_MAX)) begin
      return STEP_MAX;
    end else if (value < DETECT_WIDE_W'(STEP_MIN)) begin
      return STEP_MIN;
    end
    return STEP_W'(value);
  endfunction

  function automatic logic signed [TR_INTEG_W-1:0] clamp_adjust(
      input logic signed [LOOP_SUM_W-1:0] value);
    if (value > ADJUST_MAX) begin
      return TR_INTEG_W'(ADJUST_MAX);
    end else if (value < ADJUST_MIN) begin
      return TR_INTEG_W'(ADJUST_MIN);
    end
    return TR_INTEG_W'(value);
  endfunction

  // ==========================================================================
  // Channel state
  // ==========================================================================
  // A channel's entry changes only at the end of its own pass or at its reset,
  // and a reset makes the pass in flight stale. Later stages therefore read
  // the fields they need from the entry again instead of carrying them.
  fe_state_t [NUM_FE_CHANNELS-1:0] state;

  logic [NUM_FE_CHANNELS-1:0] agc_fast;

  for (genvar channel = 0; channel < NUM_FE_CHANNELS; channel++) begin : g_due
    assign sample_due[channel] = state[channel].need != '0;
    assign agc_fast[channel]   = state[channel].agc_count < agc_fast_len;
  end

  // ==========================================================================
  // Pass control
  // ==========================================================================
  logic [PASS_LATENCY:1] stage_valid;
  served_t [PASS_LATENCY:1] stage_channel;
  gen_t [PASS_LATENCY:1] stage_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid   <= '0;
      stage_channel <= '0;
      stage_gen     <= '0;
    end else begin
      stage_valid   <= {stage_valid[PASS_LATENCY-1:1], start};
      stage_channel <= {stage_channel[PASS_LATENCY-1:1], start_channel};
      stage_gen     <= {stage_gen[PASS_LATENCY-1:1], start_gen};
    end
  end

  // ==========================================================================
  // Stage 0: entry read
  // ==========================================================================
  t2_t  [           3:0] start_hist;
  logic [AGC_GAIN_W-1:0] start_gain;
  logic [      MU_W-1:0] start_mu;
  logic                  start_has_sample;

  assign start_hist       = state[start_channel].hist;
  assign start_gain       = state[start_channel].gain;
  assign start_mu         = state[start_channel].frac[NCO_W-1-:MU_W];
  assign start_has_sample = state[start_channel].need != '0;

  logic [3:1]                 stage_has_sample;
  logic [8:1][      MU_W-1:0] stage_mu;
  logic [6:1][AGC_GAIN_W-1:0] stage_gain;

  always_ff @(posedge clk) begin
    stage_has_sample <= {stage_has_sample[2:1], start_has_sample};
    stage_mu         <= {stage_mu[7:1], start_mu};
    stage_gain       <= {stage_gain[5:1], start_gain};
  end

  // Unsigned operands widened to signed for the multipliers
  logic signed [      MU_W:0] mu_stage4;
  logic signed [      MU_W:0] mu_stage6;
  logic signed [      MU_W:0] mu_stage8;
  logic signed [AGC_GAIN_W:0] gain_stage2;
  logic signed [AGC_GAIN_W:0] gain_stage6;

  assign mu_stage4   = $signed({1'b0, stage_mu[4]});
  assign mu_stage6   = $signed({1'b0, stage_mu[6]});
  assign mu_stage8   = $signed({1'b0, stage_mu[8]});
  assign gain_stage2 = $signed({1'b0, stage_gain[2]});
  assign gain_stage6 = $signed({1'b0, stage_gain[6]});

  // Fields read again by later stages, registered one stage ahead of use
  t2_t                           s9_center;
  logic        [AGC_SHIFT_W-1:0] s6_agc_shift;
  t2_t                           s11_mid;
  t2_t                           s11_prev;
  logic        [            4:0] s12_tr_kp;
  logic        [            4:0] s12_tr_ki;
  logic signed [ TR_INTEG_W-1:0] s13_integ;
  logic        [            1:0] s14_need;
  logic                          s14_on_time;
  logic        [      NCO_W-1:0] s14_frac;
  logic signed [ TR_INTEG_W-1:0] s14_held_step_adj;

  always_ff @(posedge clk) begin
    s6_agc_shift <= agc_fast[stage_channel[5]] ? agc_fast_shift : agc_shift[stage_channel[5]];
    s9_center         <= (state[stage_channel[8]].need != '0) ? state[stage_channel[8]].hist[1] :
        state[stage_channel[8]].hist[2];
    s11_mid <= state[stage_channel[10]].mid;
    s11_prev <= state[stage_channel[10]].prev;
    s12_tr_kp <= tr_kp[stage_channel[11]];
    s12_tr_ki <= tr_ki[stage_channel[11]];
    s13_integ <= state[stage_channel[12]].integ;
    s14_need <= state[stage_channel[13]].need;
    s14_on_time <= state[stage_channel[13]].on_time;
    s14_frac <= state[stage_channel[13]].frac;
    s14_held_step_adj <= state[stage_channel[13]].step_adj;
  end

  // ==========================================================================
  // I and Q lanes: AGC output, Farrow interpolator, Gardner products
  // ==========================================================================
  logic signed [ SQUARE_W-1:0] lane_square  [LANES];
  logic signed [GARDNER_W-1:0] lane_mid_y   [LANES];
  logic signed [GARDNER_W-1:0] lane_mid_prev[LANES];
  logic signed [     T2_W-1:0] lane_level   [LANES];
  logic signed [     T2_W-1:0] lane_output  [LANES];

  for (genvar part = 0; part < LANES; part++) begin : g_lane
    // Stage 0: history as it stands after the shift of this pass
    logic signed [T2_W-1:0] start_h3;
    logic signed [T2_W-1:0] start_h2;
    logic signed [T2_W-1:0] start_h1;

    assign start_h3 = part_of(start_has_sample ? start_hist[2] : start_hist[3], part);
    assign start_h2 = part_of(start_has_sample ? start_hist[1] : start_hist[2], part);
    assign start_h1 = part_of(start_has_sample ? start_hist[0] : start_hist[1], part);

    logic signed [T2_W-1:0] s1_h3;
    logic signed [T2_W-1:0] s1_h2;
    logic signed [T2_W-1:0] s1_h1;
    logic signed [T2_W-1:0] s1_h0;

    always_ff @(posedge clk) begin
      s1_h3 <= start_h3;
      s1_h2 <= start_h2;
      s1_h1 <= start_h1;
      s1_h0 <= part_of(start_hist[0], part);
    end

    // Stage 1: partial polynomial terms
    logic signed [TERM_W-1:0] s2_triple21;
    logic signed [TERM_W-1:0] s2_bend;
    logic signed [TERM_W-1:0] s2_triple12;
    logic signed [  T2_W-1:0] s2_h3;
    logic signed [  T2_W-1:0] s2_h0;

    always_ff @(posedge clk) begin
      s2_triple21 <= triple(TERM_W'(s1_h2) - TERM_W'(s1_h1));
      s2_bend     <= TERM_W'(s1_h3) + TERM_W'(s1_h1) - (TERM_W'(s1_h2) <<< 1);
      s2_triple12 <= triple((TERM_W'(s1_h1) <<< 1) - TERM_W'(s1_h2));
      s2_h3       <= s1_h3;
      s2_h0       <= s1_h0;
    end

    // Stage 2: terms without h0, AGC product
    logic signed [       TERM_W-1:0] s3_k3;
    logic signed [       TERM_W-1:0] s3_t2;
    logic signed [       TERM_W-1:0] s3_k1;
    logic signed [SCALED_KEEP_W-1:0] s3_scaled;
    logic signed [         T2_W-1:0] s3_h0;
    logic signed [     SAMPLE_W-1:0] raw;

    assign raw = (part == 0) ? sample.i : sample.q;

    always_ff @(posedge clk) begin
      s3_k3     <= s2_triple21 - TERM_W'(s2_h3);
      s3_t2     <= triple(s2_bend);
      s3_k1     <= s2_triple12 - (TERM_W'(s2_h3) <<< 1);
      s3_scaled <= SCALED_KEEP_W'((SCALED_W'(raw) * SCALED_W'(gain_stage2)) >>> (GAIN_SHIFT - 1));
      s3_h0     <= s2_h0;
    end

    // Stage 3: AGC output, t3 and t1
    logic signed [SCALED_KEEP_W-1:0] rounded;
    logic signed [         T2_W-1:0] level;
    logic signed [         T2_W-1:0] newest;

    assign rounded = (s3_scaled + ROUND_ONE) >>> 1;
    assign level   = saturate_t2(32'(rounded));
    assign newest  = stage_has_sample[3] ? level : s3_h0;

    logic signed [TERM_W-1:0] s4_t3;
    logic signed [TERM_W-1:0] s4_t2;
    logic signed [TERM_W-1:0] s4_t1;
    logic signed [  T2_W-1:0] s4_level;

    always_ff @(posedge clk) begin
      s4_t3    <= s3_k3 + TERM_W'(newest);
      s4_t2    <= s3_t2;
      s4_t1    <= s3_k1 - TERM_W'(newest);
      s4_level <= level;
    end

    // Stage 4: first Horner product, AGC power terms
    logic signed [  TERM_W-1:0] s5_horner3;
    logic signed [  TERM_W-1:0] s5_t2;
    logic signed [  TERM_W-1:0] s5_t1;
    logic signed [SQUARE_W-1:0] s5_square;

    always_ff @(posedge clk) begin
      s5_horner3 <= TERM_W'((PRODUCT3_W'(s4_t3) * PRODUCT3_W'(mu_stage4)) >>> MU_W);
      s5_t2      <= s4_t2;
      s5_t1      <= s4_t1;
      s5_square  <= SQUARE_W'(s4_level) * SQUARE_W'(s4_level);
    end

    assign lane_square[part] = s5_square;

    // Stage 5: a2
    logic signed [  A2_W-1:0] s6_a2;
    logic signed [TERM_W-1:0] s6_t1;

    always_ff @(posedge clk) begin
      s6_a2 <= A2_W'(s5_t2) + A2_W'(s5_horner3);
      s6_t1 <= s5_t1;
    end

    // Stage 6: second Horner product
    logic signed [  A2_W-1:0] s7_horner2;
    logic signed [TERM_W-1:0] s7_t1;

    always_ff @(posedge clk) begin
      s7_horner2 <= A2_W'((PRODUCT2_W'(s6_a2) * PRODUCT2_W'(mu_stage6)) >>> MU_W);
      s7_t1      <= s6_t1;
    end

    // Stage 7: a1
    logic signed [A1_W-1:0] s8_a1;

    always_ff @(posedge clk) begin
      s8_a1 <= A1_W'(s7_t1) + A1_W'(s7_horner2);
    end

    // Stage 8: third Horner product
    logic signed [A1_W-1:0] s9_horner1;

    always_ff @(posedge clk) begin
      s9_horner1 <= A1_W'((PRODUCT1_W'(s8_a1) * PRODUCT1_W'(mu_stage8)) >>> MU_W);
    end

    // Stage 9: a0 times 10923, with the 6 * h2 part scaled on its own
    logic signed [    T2_W-1:0] center_h2;
    logic signed [CENTER_W-1:0] s10_sixth;
    logic signed [CENTER_W-1:0] s10_center;

    assign center_h2 = part_of(s9_center, part);

    always_ff @(posedge clk) begin
      s10_sixth <= CENTER_W'(s9_horner1) * SIXTH;
      s10_center <= (CENTER_W'(center_h2) <<< OUTPUT_SHIFT) + (CENTER_W'(center_h2) <<< 1) +
          CENTER_ROUND;
    end

    // Stage 10: T/2 output
    logic signed [T2_W-1:0] s11_output;

    always_ff @(posedge clk) begin
      s11_output <= saturate_t2(32'((s10_center + s10_sixth) >>> OUTPUT_SHIFT));
    end

    // Stage 11: Gardner products
    logic signed [GARDNER_W-1:0] s12_mid_y;
    logic signed [GARDNER_W-1:0] s12_mid_prev;

    always_ff @(posedge clk) begin
      s12_mid_y    <= GARDNER_W'(part_of(s11_mid, part)) * GARDNER_W'(s11_output);
      s12_mid_prev <= GARDNER_W'(part_of(s11_mid, part)) * GARDNER_W'(part_of(s11_prev, part));
    end

    assign lane_mid_y[part]    = s12_mid_y;
    assign lane_mid_prev[part] = s12_mid_prev;

    // AGC output and T/2 output held for the write-back
    logic [ 14:4][T2_W-1:0] stage_level;
    logic [14:12][T2_W-1:0] stage_output;

    always_ff @(posedge clk) begin
      stage_level  <= {stage_level[13:4], level};
      stage_output <= {stage_output[13:12], s11_output};
    end

    assign lane_level[part]  = $signed(stage_level[14]);
    assign lane_output[part] = $signed(stage_output[14]);
  end

  // ==========================================================================
  // AGC gain update
  // ==========================================================================
  logic signed [AGC_ERR_W-1:0] s6_error;

  always_ff @(posedge clk) begin
    s6_error <= $signed(AGC_ERR_W'(agc_target)) - AGC_ERR_W'(lane_square[0]) -
        AGC_ERR_W'(lane_square[1]);
  end

  // Rounding adds 2^(shift-1) ahead of the shift, which is the same as adding
  // the error bit just below the cut as the adder's carry-in. The error is
  // sign-extended so that every shift of the field selects a defined bit.
  logic signed [ERROR_EXT_W-1:0] error_extended;
  logic                          round_bit;
  logic signed [ GAIN_SUM_W-1:0] round_carry;
  logic signed [ GAIN_SUM_W-1:0] gain_sum;
  logic        [ AGC_GAIN_W-1:0] gain_next;

  assign error_extended = ERROR_EXT_W'(s6_error);
  assign round_bit = s6_agc_shift != '0 && error_extended[s6_agc_shift-1'b1];
  assign round_carry = GAIN_SUM_W'(round_bit);
  assign gain_sum = GAIN_SUM_W'(gain_stage6) + GAIN_SUM_W'(s6_error >>> s6_agc_shift) + round_carry;

  always_comb begin
    if (gain_sum < GAIN_MIN) begin
      gain_next = AGC_GAIN_W'(GAIN_MIN);
    end else if (gain_sum > GAIN_MAX) begin
      gain_next = AGC_GAIN_W'(GAIN_MAX);
    end else begin
      gain_next = AGC_GAIN_W'(gain_sum);
    end
  end

  logic [14:7][AGC_GAIN_W-1:0] stage_gain_next;

  always_ff @(posedge clk) begin
    stage_gain_next <= {stage_gain_next[13:7], gain_next};
  end

  // ==========================================================================
  // Timing loop
  // ==========================================================================
  // Stage 12: detector output and its two shifted forms
  logic signed [     DETECT_W-1:0] detect;
  logic signed [DETECT_WIDE_W-1:0] detect_wide;

  assign detect = (DETECT_W'(lane_mid_y[0]) - DETECT_W'(lane_mid_prev[0])) +
      (DETECT_W'(lane_mid_y[1]) - DETECT_W'(lane_mid_prev[1]));
  assign detect_wide = DETECT_WIDE_W'(detect) <<< DETECT_SHIFT;

  logic signed [STEP_W-1:0] s13_integral_step;
  logic signed [STEP_W-1:0] s13_proportional_step;

  always_ff @(posedge clk) begin
    s13_integral_step     <= limit_step(detect_wide >>> s12_tr_ki);
    s13_proportional_step <= limit_step(detect_wide >>> s12_tr_kp);
  end

  // Stage 13: integrator and step correction, with both integrator limits
  // resolved in parallel
  logic signed [LOOP_SUM_W-1:0] integ_sum;
  logic signed [LOOP_SUM_W-1:0] adjust_sum;
  logic signed [LOOP_SUM_W-1:0] adjust_high;
  logic signed [LOOP_SUM_W-1:0] adjust_low;

  assign integ_sum = LOOP_SUM_W'(s13_integ) + LOOP_SUM_W'(s13_integral_step);
  assign adjust_sum = LOOP_SUM_W'(s13_integ) + LOOP_SUM_W'(s13_integral_step) +
      LOOP_SUM_W'(s13_proportional_step);
  assign adjust_high = LOOP_SUM_W'(s13_proportional_step) + INTEG_MAX;
  assign adjust_low = LOOP_SUM_W'(s13_proportional_step) + INTEG_MIN;

  logic signed [TR_INTEG_W-1:0] s14_integ;
  logic signed [TR_INTEG_W-1:0] s14_step_adj;

  always_ff @(posedge clk) begin
    if (integ_sum > INTEG_MAX) begin
      s14_integ    <= TR_INTEG_W'(INTEG_MAX);
      s14_step_adj <= clamp_adjust(adjust_high);
    end else if (integ_sum < INTEG_MIN) begin
      s14_integ    <= TR_INTEG_W'(INTEG_MIN);
      s14_step_adj <= clamp_adjust(adjust_low);
    end else begin
      s14_integ    <= TR_INTEG_W'(integ_sum);
      s14_step_adj <= clamp_adjust(adjust_sum);
    end
  end

  // ==========================================================================
  // Stage 14: NCO and write-back
  // ==========================================================================
  logic                         has_sample;
  logic                         has_output;
  logic signed [TR_INTEG_W-1:0] step;
  logic        [ NCO_SUM_W-1:0] nco_sum;
  logic                         current;
  logic                         write;
  t2_t                          new_level;
  t2_t                          new_output;

  assign has_sample = s14_need != '0;
  assign has_output = s14_need < 2'd2;
  assign step = s14_on_time ? s14_step_adj : s14_held_step_adj;
  assign nco_sum = (NCO_ONE | NCO_SUM_W'(s14_frac)) - NCO_SUM_W'(step);

  assign done = stage_valid[PASS_LATENCY];
  assign done_channel = stage_channel[PASS_LATENCY];
  assign current = (stage_gen[PASS_LATENCY] == chan_gen[done_channel]) && !chan_reset[done_channel];
  assign write = done && current;

  assign new_level.i = lane_level[0];
  assign new_level.q = lane_level[1];
  assign new_output.i = lane_output[0];
  assign new_output.q = lane_output[1];

  assign push = write && has_output;
  assign push_data = new_output;

  for (genvar channel = 0; channel < NUM_FE_CHANNELS; channel++) begin : g_entry
    fe_state_t entry;
    fe_state_t entry_next;
    logic      hit;
    logic      sample_hit;
    logic      output_hit;
    logic      on_time_hit;
    logic      mid_hit;

    assign hit = write && done_channel == served_t'(channel);
    assign sample_hit = hit && has_sample;
    assign output_hit = hit && has_output;
    assign on_time_hit = output_hit && entry.on_time;
    assign mid_hit = output_hit && !entry.on_time;

    assign entry_next.gain = sample_hit ? stage_gain_next[PASS_LATENCY] : entry.gain;
    assign entry_next.hist = sample_hit ? {entry.hist[2:0], new_level} : entry.hist;
    assign entry_next.frac = output_hit ? nco_sum[NCO_W-1:0] : entry.frac;
    assign entry_next.need = output_hit ? nco_sum[NCO_SUM_W-1:NCO_W] :
        hit ? entry.need - 1'b1 : entry.need;
    assign entry_next.on_time = output_hit ? !entry.on_time : entry.on_time;
    assign entry_next.prev = on_time_hit ? new_output : entry.prev;
    assign entry_next.mid = mid_hit ? new_output : entry.mid;
    assign entry_next.integ = on_time_hit ? s14_integ : entry.integ;
    assign entry_next.step_adj = on_time_hit ? s14_step_adj : entry.step_adj;
    assign entry_next.agc_count = sample_hit && entry.agc_count != AGC_COUNT_MAX ?
        entry.agc_count + 1'b1 : entry.agc_count;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        entry <= STATE_RESET;
      end else begin
        entry <= chan_reset[channel] ? STATE_RESET : entry_next;
      end
    end

    assign state[channel] = entry;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  need_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> s14_need != 2'd3);

  nco_need_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && has_output |-> nco_sum[NCO_SUM_W-1:NCO_W] != 2'd3);

  step_adj_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   done |-> LOOP_SUM_W'(s14_held_step_adj) <= ADJUST_MAX
                   && LOOP_SUM_W'(s14_held_step_adj) >= ADJUST_MIN);

  integ_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && has_output && s14_on_time |-> LOOP_SUM_W'(s14_integ) <= INTEG_MAX
                   && LOOP_SUM_W'(s14_integ) >= INTEG_MIN);

  step_adj_write_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && has_output && s14_on_time |-> LOOP_SUM_W'(s14_step_adj) <= ADJUST_MAX
                   && LOOP_SUM_W'(s14_step_adj) >= ADJUST_MIN);

  gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   write && has_sample |-> stage_gain_next[PASS_LATENCY] != '0);
`endif

endmodule
