// ============================================================================
// sal_fe_model.svh: front-end model of one channel
// ============================================================================

class sal_fe_model;

  // Settings
  longint agc_target;
  longint agc_shift;
  longint fast_len;
  longint fast_shift;
  longint tr_kp;
  longint tr_ki;

  // State, history index 0 newest
  longint gain;
  longint hist_i[4];
  longint hist_q[4];
  longint frac;
  longint need;
  bit on_time;
  longint prev_i;
  longint prev_q;
  longint mid_i;
  longint mid_q;
  longint integ;
  longint step_adj;
  longint agc_count;

  function new(input int unsigned target, input int unsigned shift, input int unsigned kp,
               input int unsigned ki, input int unsigned new_fast_len = RESET_AGC_FAST_LEN,
               input int unsigned new_fast_shift = RESET_AGC_FAST_SHIFT);
    agc_target = zext(64'(target), AGC_TARGET_W);
    agc_shift = zext(64'(shift), 5);
    tr_kp = zext(64'(kp), 5);
    tr_ki = zext(64'(ki), 5);
    set_fast_start(new_fast_len, new_fast_shift);
    reset();
  endfunction

  // Global settings, static while the channel is enabled
  function void set_global(input global_cfg_t glb);
    agc_target = zext(64'(glb.agc_target), AGC_TARGET_W);
    set_fast_start(int'(glb.agc_fast_len), int'(glb.agc_fast_shift));
  endfunction

  function void set_fast_start(input int unsigned length, input int unsigned shift);
    fast_len   = zext(64'(length), AID_COUNT_W);
    fast_shift = zext(64'(shift), 5);
  endfunction

  function void reset();
    gain = GAIN_UNITY;
    for (int h = 0; h < 4; h++) begin
      hist_i[h] = 0;
      hist_q[h] = 0;
    end
    frac = 0;
    need = 1;
    on_time = 1'b1;
    prev_i = 0;
    prev_q = 0;
    mid_i = 0;
    mid_q = 0;
    integ = 0;
    step_adj = 0;
    agc_count = 0;
  endfunction

  // Consumes one raw sample and appends the T/2 outputs it releases (0 to 2)
  function void push_sample(input int i, input int q, ref t2_t outputs[$]);
    longint scaled_i;
    longint scaled_q;
    longint power;
    longint error;
    longint shift;

    if (need == 0) begin
      $fatal(1, "sal_fe_model: sample pushed with need 0");
    end

    // AGC
    scaled_i = sat(round_sh(longint'(i) * gain, 14), T2_W);
    scaled_q = sat(round_sh(longint'(q) * gain, 14), T2_W);
    power = scaled_i * scaled_i + scaled_q * scaled_q;
    error = agc_target - power;
    shift = agc_count < fast_len ? fast_shift : agc_shift;
    gain = clamp(gain + round_sh(error, 32'(shift)), 1, (ONE <<< AGC_GAIN_W) - 1);
    agc_count = clamp(agc_count + 1, 0, (ONE <<< AID_COUNT_W) - 1);

    for (int h = 3; h > 0; h--) begin
      hist_i[h] = hist_i[h-1];
      hist_q[h] = hist_q[h-1];
    end
    hist_i[0] = scaled_i;
    hist_q[0] = scaled_q;
    need--;

    while (need == 0) begin
      outputs.push_back(produce());
    end
  endfunction

  function fe_state_t state();
    fe_state_t packed_state;
    packed_state.gain = AGC_GAIN_W'(gain);
    for (int h = 0; h < 4; h++) begin
      packed_state.hist[h].i = T2_W'(hist_i[h]);
      packed_state.hist[h].q = T2_W'(hist_q[h]);
    end
    packed_state.frac = NCO_W'(frac);
    packed_state.need = 2'(need);
    packed_state.on_time = on_time;
    packed_state.prev = '{i: T2_W'(prev_i), q: T2_W'(prev_q)};
    packed_state.mid = '{i: T2_W'(mid_i), q: T2_W'(mid_q)};
    packed_state.integ = TR_INTEG_W'(integ);
    packed_state.step_adj = TR_INTEG_W'(step_adj);
    packed_state.agc_count = AID_COUNT_W'(agc_count);
    return packed_state;
  endfunction

  // ==========================================================================
  // Interpolator, Gardner loop and NCO
  // ==========================================================================
  static function longint farrow(input longint h3, input longint h2, input longint h1,
                                 input longint h0, input longint mu);
    longint t3;
    longint t2;
    longint t1;
    longint a2;
    longint a1;
    longint a0;
    t3 = -h3 + 3 * h2 - 3 * h1 + h0;
    t2 = 3 * h3 - 6 * h2 + 3 * h1;
    t1 = -2 * h3 - 3 * h2 + 6 * h1 - h0;
    a2 = t2 + ((t3 * mu) >>> 16);
    a1 = t1 + ((a2 * mu) >>> 16);
    a0 = 6 * h2 + ((a1 * mu) >>> 16);
    return sat(round_sh(a0 * FARROW_DIVIDE, 16), T2_W);
  endfunction

  function t2_t produce();
    longint mu;
    longint y_i;
    longint y_q;
    longint detector;
    longint detector_scaled;
    longint nco_sum;
    t2_t output_sample;

    mu  = frac >>> 16;
    y_i = farrow(hist_i[3], hist_i[2], hist_i[1], hist_i[0], mu);
    y_q = farrow(hist_q[3], hist_q[2], hist_q[1], hist_q[0], mu);

    // Gardner detector and loop
    if (on_time) begin
      detector = mid_i * (y_i - prev_i) + mid_q * (y_q - prev_q);
      detector_scaled = detector * (ONE <<< 16);
      integ =
          clamp(integ + (detector_scaled >>> tr_ki), -TR_INTEG_LIMIT_MODEL, TR_INTEG_LIMIT_MODEL);
      step_adj =
          clamp((detector_scaled >>> tr_kp) + integ, -TR_STEP_LIMIT_MODEL, TR_STEP_LIMIT_MODEL);
      prev_i = y_i;
      prev_q = y_q;
    end else begin
      mid_i = y_i;
      mid_q = y_q;
    end
    on_time = !on_time;

    // NCO
    nco_sum = frac + (ONE <<< NCO_W) - step_adj;
    need = nco_sum >>> NCO_W;
    frac = wrap_u(nco_sum, NCO_W);

    output_sample.i = T2_W'(y_i);
    output_sample.q = T2_W'(y_q);
    return output_sample;
  endfunction

endclass
