// ============================================================================
// sal_engine_model.svh: equalizer, carrier and lock detector model
// ============================================================================

// Everything one symbol produces, with the state it leaves behind
typedef struct {
  longint unsigned        index;
  init_e                  init;
  symbol_t                symbol;
  logic [1:0]             flags;
  logic [SAT_COUNT_W-1:0] sat_count;
  cplx_t                  z;
  cplx_t                  zd;
  logic signed [15:0]     phasor_cos;
  logic signed [15:0]     phasor_sin;
  logic signed [15:0]     eps;
  logic [PHASE_W-1:0]     theta_before;
  logic [PHASE_W-1:0]     theta_after;
  logic [PHASE_W-1:0]     integ_before;
  logic                   hold;
  logic                   pi_loop;
  logic                   pwr_stat;
  logic                   armed;
  logic                   lock_now;
  logic                   seeded;
  logic                   searching;
  logic                   capture_done;
  bin_t                   search_bin;
  logic                   seed_applied;
  logic                   declare;
  logic                   window_end;
  logic [PWR256_W-1:0]    window_pwr;
  logic [9:0]             window_flags;
  chan_state_t            state;
} sal_eng_result_t;

// Context and phase written between symbols, as a backdoor deposit into the
// context RAM and state array would
typedef struct {
  bit                 write_taps;
  tap_t               taps[MODEL_TAPS];
  bit                 write_phase;
  logic [PHASE_W-1:0] theta;
  logic [PHASE_W-1:0] integ;
} sal_deposit_t;

class sal_engine_model;

  // Context, index 0 of the delay line newest
  longint tap_i[MODEL_TAPS];
  longint tap_q[MODEL_TAPS];
  longint delay_i[MODEL_TAPS];
  longint delay_q[MODEL_TAPS];
  chan_state_t st;
  chan_cfg_t cfg;

  // Capture entries of the running search and the seed-table entry, which
  // the model always holds for the current search
  capture_entry_t entries[SEARCH_N];
  bit seed_valid;
  bin_t seed_bin;

  function new();
    cfg = '0;
    init(INIT_FULL, 0);
  endfunction

  function void set_cfg(input chan_cfg_t new_cfg);
    cfg = new_cfg;
  endfunction

  // ==========================================================================
  // Initialization
  // ==========================================================================
  function void init(input init_e kind, input int unsigned ref_tap);
    for (int j = 0; j < MODEL_TAPS; j++) begin
      tap_i[j] = 0;
      tap_q[j] = 0;
      if (kind == INIT_FULL) begin
        delay_i[j] = 0;
        delay_q[j] = 0;
      end
    end
    // A reference tap past the last tap leaves every tap at zero, which the
    // algorithm does not define.
    if (ref_tap < MODEL_TAPS) begin
      tap_i[ref_tap] = TAP_UNITY;
    end
    st = '0;
    st.pwr_hist = '1;
    st.tracking = cfg.loop_mode == LOOP_TRK;
    for (int n = 0; n < SEARCH_N; n++) begin
      entries[n] = '0;
    end
    seed_valid = 1'b0;
    seed_bin   = '0;
  endfunction

  // ==========================================================================
  // Deposits and reads between symbols
  // ==========================================================================
  function void read_taps(output tap_t taps[MODEL_TAPS]);
    for (int j = 0; j < MODEL_TAPS; j++) begin
      taps[j].i = TAP_W'(tap_i[j]);
      taps[j].q = TAP_W'(tap_q[j]);
    end
  endfunction

  function void write_taps(input tap_t taps[MODEL_TAPS]);
    for (int j = 0; j < MODEL_TAPS; j++) begin
      tap_i[j] = sext(64'(taps[j].i), TAP_W);
      tap_q[j] = sext(64'(taps[j].q), TAP_W);
    end
  endfunction

  function void write_phase(input logic [PHASE_W-1:0] theta, input logic [PHASE_W-1:0] integ);
    st.theta = theta;
    st.integ = integ;
  endfunction

  function void deposit(input sal_deposit_t value);
    if (value.write_taps) begin
      write_taps(value.taps);
    end
    if (value.write_phase) begin
      write_phase(value.theta, value.integ);
    end
  endfunction

  function chan_state_t state();
    return st;
  endfunction

  function void write_state(input chan_state_t value);
    st = value;
  endfunction

  // Context row r as the context RAM holds it
  function ctx_row_t row(input int unsigned r);
    ctx_row_t data;
    for (int k = 0; k < ROW_TAPS; k++) begin
      data.taps[k].i  = TAP_W'(tap_i[ROW_TAPS*r+k]);
      data.taps[k].q  = TAP_W'(tap_q[ROW_TAPS*r+k]);
      data.delay[k].i = T2_W'(delay_i[ROW_TAPS*r+k]);
      data.delay[k].q = T2_W'(delay_q[ROW_TAPS*r+k]);
    end
    return data;
  endfunction

  // ==========================================================================
  // Phasor and detector CORDICs
  // ==========================================================================
  static function void phasor(input logic [PHASE_W-1:0] theta, output longint c, output longint s);
    longint angle;
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    angle = sext(64'(theta[PHASE_W-1-:16]), 16);
    case (theta[PHASE_W-1-:2])
      2'b01: begin
        x = 0;
        y = CORDIC_START;
        z = angle - 16384;
      end
      2'b10: begin
        x = 0;
        y = -CORDIC_START;
        z = angle + 16384;
      end
      default: begin
        x = CORDIC_START;
        y = 0;
        z = angle;
      end
    endcase
    for (int i = 0; i < MODEL_STAGES; i++) begin
      if (z >= 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - ATAN_TABLE[i];
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + ATAN_TABLE[i];
      end
      x = wrap_s(x_next, 18);
      y = wrap_s(y_next, 18);
      z = wrap_s(z, 18);
    end
    c = wrap_s(round_sh(x, 2), 16);
    s = wrap_s(round_sh(y, 2), 16);
  endfunction

  static function longint arcsine(input longint zd_i, input longint zd_q, input longint d_i,
                                  input longint d_q);
    longint x;
    longint y;
    longint z;
    longint x_next;
    longint y_next;
    x = wrap_s((zd_i * d_i + zd_q * d_q) >>> 12, 20);
    y = wrap_s((zd_q * d_i - zd_i * d_q) >>> 12, 20);
    z = 0;
    if (x < 0) begin
      x = wrap_s(-x, 20);
      y = wrap_s(-y, 20);
      z = -32768;
    end
    for (int i = 0; i < MODEL_STAGES; i++) begin
      if (y < 0) begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = wrap_s(z - ATAN_TABLE[i], 16);
      end else begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = wrap_s(z + ATAN_TABLE[i], 16);
      end
      x = wrap_s(x_next, 20);
      y = wrap_s(y_next, 20);
    end
    if (z > 16384) begin
      return 32768 - z;
    end
    if (z < -16384) begin
      return -32768 - z;
    end
    return z;
  endfunction

  // ==========================================================================
  // Slicer: level values before mapping to indices
  // ==========================================================================
  static function longint axis_level(input longint value, input int unsigned code);
    longint index;
    index = 0;
    for (longint j = 1; j < QAM_L[code]; j++) begin
      if (value >= (2 * j - QAM_L[code]) * QAM_G[code]) begin
        index++;
      end
    end
    return 2 * index - QAM_L[code] + 1;
  endfunction

  static function longint magnitude(input longint value);
    return value < 0 ? -value : value;
  endfunction

  // Level values after the corner fold of the cross constellations
  static function void slice(input longint value_i, input longint value_q, input int unsigned code,
                             output longint level_i, output longint level_q);
    level_i = axis_level(value_i, code);
    level_q = axis_level(value_q, code);
    if (QAM_CORNER[code] != 0 && magnitude(
            level_i
        ) >= QAM_CORNER[code] && magnitude(
            level_q
        ) >= QAM_CORNER[code]) begin
      if (magnitude(value_i) >= magnitude(value_q)) begin
        level_q = level_q < 0 ? -QAM_FOLD[code] : QAM_FOLD[code];
      end else begin
        level_i = level_i < 0 ? -QAM_FOLD[code] : QAM_FOLD[code];
      end
    end
  endfunction

  static function longint error_power(input longint e_i, input longint e_q,
                                      input int unsigned code);
    return clamp((e_i * e_i + e_q * e_q) >>> QAM_PWR_SHIFT_MODEL[code], 0,
                 (longint'(1) << ERR_POWER_W) - 1);
  endfunction

  // Decision-error power of Zd turned by +18 degrees (negative = 0) or -18,
  // and back by the lag
  static function longint trial_power(input longint zd_i, input longint zd_q, input bit negative,
                                      input longint lag, input int unsigned code);
    longint delta_sin;
    longint delta_cos;
    longint trial_cos;
    longint trial_sin;
    longint cos_i;
    longint sin_q;
    longint sin_i;
    longint cos_q;
    longint point_i;
    longint point_q;
    longint level_i;
    longint level_q;
    longint error_i;
    longint error_q;
    // First-order turn of the 18-degree pair
    delta_sin = round_sh(lag * TRIAL_KS, 15);
    delta_cos = round_sh(lag * TRIAL_KC, 15);
    if (negative) begin
      trial_cos = longint'(TRIAL_COS) - delta_sin;
      trial_sin = longint'(TRIAL_SIN) + delta_cos;
    end else begin
      trial_cos = longint'(TRIAL_COS) + delta_sin;
      trial_sin = longint'(TRIAL_SIN) - delta_cos;
    end

    cos_i = zd_i * trial_cos;
    sin_q = zd_q * trial_sin;
    sin_i = zd_i * trial_sin;
    cos_q = zd_q * trial_cos;
    if (negative) begin
      point_i = sat(round_sh(cos_i + sin_q, 15), Z_W);
      point_q = sat(round_sh(cos_q - sin_i, 15), Z_W);
    end else begin
      point_i = sat(round_sh(cos_i - sin_q, 15), Z_W);
      point_q = sat(round_sh(sin_i + cos_q, 15), Z_W);
    end
    slice(point_i, point_q, code, level_i, level_q);
    error_i = sat(point_i - level_i * QAM_G[code], ERR_W);
    error_q = sat(point_q - level_q * QAM_G[code], ERR_W);
    return error_power(error_i, error_q, code);
  endfunction

  // ==========================================================================
  // One symbol
  // ==========================================================================
  function sal_eng_result_t symbol(input t2_t older, input t2_t newer, input global_cfg_t glb);
    sal_eng_result_t result;
    int unsigned code;
    longint clamped;
    longint g_i;
    longint g_q;
    longint step;
    longint leak;
    longint acc_i;
    longint acc_q;
    longint z_i;
    longint z_q;
    longint c;
    longint s;
    longint zd_i;
    longint zd_q;
    longint level_i;
    longint level_q;
    longint d_i;
    longint d_q;
    longint lag;
    longint trial_pos;
    longint trial_neg;
    longint beta_i;
    longint beta_q;
    longint ed_i;
    longint ed_q;
    longint es_i;
    longint es_q;
    longint e_i;
    longint e_q;
    bit flag_i;
    bit flag_q;
    longint eps;
    longint detector;
    longint theta;
    longint integ;
    longint kp;
    longint ki;
    bit pi_loop;
    bit pwr_stat;
    bit hold;
    bit locked;
    bit searching;
    longint age;
    longint first;
    longint last;
    longint seed_age;

    result.index = 0;
    result.init = INIT_NONE;
    result.window_pwr = '0;
    result.window_flags = '0;
    result.symbol.lock = 1'b0;
    result.capture_done = 1'b0;
    result.search_bin = '0;
    result.seed_applied = 1'b0;
    code = qam_code(cfg.qam);
    locked = st.locked;

    // Search window by age, and the equalizer hold
    age = zext(64'(st.age), AGE_W);
    first = zext(64'(glb.search_start), SEARCH_START_W);
    last = first + longint'(SEARCH_SYMBOLS) - 1;
    seed_age = last + longint'(SEED_LATENCY);
    searching = (cfg.loop_mode == LOOP_AUTO || cfg.loop_mode == LOOP_AUTO_GAIN1) &&
        glb.search_en && age <= seed_age;
    hold = age < zext(64'(glb.eq_hold), AID_COUNT_W);

    // Loop form, gains and lock statistic of the mode
    case (cfg.loop_mode)
      LOOP_TRK: begin
        pi_loop  = 1'b1;
        pwr_stat = 1'b1;
      end
      LOOP_AUTO: begin
        pi_loop  = 1'b1;
        pwr_stat = 1'b1;
      end
      LOOP_AUTO_GAIN1: begin
        pi_loop  = st.tracking;
        pwr_stat = 1'b0;
      end
      default: begin
        pi_loop  = 1'b0;
        pwr_stat = 1'b0;
      end
    endcase
    if (cfg.loop_mode == LOOP_AUTO && !st.tracking) begin
      kp = zext(64'(cfg.acq_kp), 4);
      ki = zext(64'(cfg.acq_ki), 5);
    end else begin
      kp = zext(64'(cfg.loop_kp), 4);
      ki = zext(64'(cfg.loop_ki), 5);
    end

    // Tap update from the previous symbol, on the previous delay line
    clamped = 0;
    if (st.pend_flags != 2'b00) begin
      g_i  = sext(64'(st.pend_err.i), ERR_W);
      g_q  = sext(64'(st.pend_err.q), ERR_W);
      step = zext(64'(st.pend_mu), 5);
      leak = zext(64'(st.pend_leak), 4);
      for (int j = 0; j < MODEL_TAPS; j++) begin
        longint delta_i;
        longint delta_q;
        longint leak_i;
        longint leak_q;
        longint raw_i;
        longint raw_q;
        delta_i = round_sh(g_i * delay_i[j] + g_q * delay_q[j], int'(step));
        delta_q = round_sh(g_q * delay_i[j] - g_i * delay_q[j], int'(step));
        leak_i  = (leak == 0) ? 0 : (tap_i[j] >>> leak);
        leak_q  = (leak == 0) ? 0 : (tap_q[j] >>> leak);
        raw_i   = tap_i[j] - leak_i - delta_i;
        raw_q   = tap_q[j] - leak_q - delta_q;
        clamped += longint'(is_clamped(raw_i, TAP_W)) + longint'(is_clamped(raw_q, TAP_W));
        tap_i[j] = sat(raw_i, TAP_W);
        tap_q[j] = sat(raw_q, TAP_W);
      end
    end
    result.sat_count = SAT_COUNT_W'(clamped);

    // Delay line shift by two and filter
    for (int j = MODEL_TAPS - 1; j >= 2; j--) begin
      delay_i[j] = delay_i[j-2];
      delay_q[j] = delay_q[j-2];
    end
    delay_i[0] = sext(64'(newer.i), T2_W);
    delay_q[0] = sext(64'(newer.q), T2_W);
    delay_i[1] = sext(64'(older.i), T2_W);
    delay_q[1] = sext(64'(older.q), T2_W);
    acc_i = 0;
    acc_q = 0;
    for (int j = 0; j < MODEL_TAPS; j++) begin
      acc_i += tap_i[j] * delay_i[j] - tap_q[j] * delay_q[j];
      acc_q += tap_i[j] * delay_q[j] + tap_q[j] * delay_i[j];
    end
    z_i   = sat(round_sh(acc_i, 12), Z_W);
    z_q   = sat(round_sh(acc_q, 12), Z_W);

    // Phasor and derotation
    theta = zext(64'(st.theta), PHASE_W);
    phasor(st.theta, c, s);
    zd_i = sat(round_sh(z_i * c + z_q * s, 14), Z_W);
    zd_q = sat(round_sh(z_q * c - z_i * s, 14), Z_W);

    // Slicer and rotated-grid trial points
    slice(zd_i, zd_q, code, level_i, level_q);
    d_i = level_i * QAM_G[code];
    d_q = level_q * QAM_G[code];
    lag = pi_loop ? 0 : sext(64'(st.eps_mean), EPS_MEAN_W);
    trial_pos = trial_power(zd_i, zd_q, 1'b0, lag, code);
    trial_neg = trial_power(zd_i, zd_q, 1'b1, lag, code);

    // Stop-and-go flags and gated error
    beta_i = zd_i < 0 ? -QAM_B[code] : QAM_B[code];
    beta_q = zd_q < 0 ? -QAM_B[code] : QAM_B[code];
    ed_i = z_i - round_sh(d_i * c - d_q * s, 14);
    ed_q = z_q - round_sh(d_q * c + d_i * s, 14);
    es_i = z_i - round_sh(beta_i * c - beta_q * s, 14);
    es_q = z_q - round_sh(beta_q * c + beta_i * s, 14);
    e_i = sat(ed_i, ERR_W);
    e_q = sat(ed_q, ERR_W);
    flag_i = (ed_i < 0) == (es_i < 0) && !hold;
    flag_q = (ed_q < 0) == (es_q < 0) && !hold;

    // Arcsine detector and phase loop
    eps = arcsine(zd_i, zd_q, d_i, d_q);
    detector = eps * 256;
    integ = zext(64'(st.integ), PHASE_W);
    if (pi_loop) begin
      integ = wrap_u(integ + (detector >>> ki), PHASE_W);
      theta = wrap_u(theta + (detector >>> kp) + integ, PHASE_W);
    end else if (cfg.loop_mode == LOOP_AUTO_GAIN1) begin
      theta = wrap_u(theta + detector + integ, PHASE_W);
    end else begin
      theta = wrap_u(theta + detector, PHASE_W);
    end

    // Outputs of the slot and pending update
    result.z = '{i: Z_W'(z_i), q: Z_W'(z_q)};
    result.zd = '{i: Z_W'(zd_i), q: Z_W'(zd_q)};
    result.phasor_cos = 16'(c);
    result.phasor_sin = 16'(s);
    result.eps = 16'(eps);
    result.theta_before = st.theta;
    result.integ_before = st.integ;
    result.hold = hold;
    result.pi_loop = pi_loop;
    result.pwr_stat = pwr_stat;
    result.searching = searching;
    result.flags = {flag_q, flag_i};
    result.symbol.hard_i = LEVEL_W'((level_i + QAM_L[code] - 1) / 2);
    result.symbol.hard_q = LEVEL_W'((level_q + QAM_L[code] - 1) / 2);
    result.symbol.soft_i = SOFT_W'(sat(round_sh(zd_i, 4), SOFT_W));
    result.symbol.soft_q = SOFT_W'(sat(round_sh(zd_q, 4), SOFT_W));

    st.pend_err.i = flag_i ? ERR_W'(e_i) : '0;
    st.pend_err.q = flag_q ? ERR_W'(e_q) : '0;
    st.pend_flags = {flag_q, flag_i};
    st.pend_mu = locked ? cfg.mu_trk : cfg.mu_acq;
    st.pend_leak = cfg.leak;
    st.theta = PHASE_W'(theta);
    st.integ = PHASE_W'(integ);

    // Search capture and seed ahead of the lock detector, which then leaves
    // the seed in place of its window mean
    if (searching && age >= first && age <= last) begin
      capture(result, result.z, age - first, glb.search_ring);
    end
    if (searching && age == seed_age) begin
      apply_seed(result, locked);
    end
    lock_detector(result, eps, e_i, e_q, trial_pos, trial_neg, longint'(flag_i) + longint'(flag_q),
                  clamped, pwr_stat, code, glb);

    result.theta_after = st.theta;
    result.symbol.lock = st.locked;
    result.state = st;
    return result;
  endfunction

  // ==========================================================================
  // Search capture and seed
  // ==========================================================================
  // offset is the symbol's age less SEARCH_START
  function void capture(inout sal_eng_result_t result, input cplx_t z, input longint offset,
                        input bit ring);
    search_fourth_t  fourth;
    capture_entry_t  value;
    longint unsigned power;
    int unsigned     index;
    fourth = sal_search_model::fourth_power(z, cfg.qam, ring);
    if (wrap_u(offset, SEARCH_D_W) != longint'(SEARCH_D) - 1) begin
      st.cap_sum = sal_search_model::accumulate(st.cap_sum, fourth);
      return;
    end
    value = sal_search_model::last_entry(st.cap_sum, fourth);
    st.cap_sum = '0;
    index = int'(offset >>> SEARCH_D_W);
    if (index % CAPTURE_PER_WORD != CAPTURE_PER_WORD - 1) begin
      st.cap_word[index%CAPTURE_PER_WORD] = value;
    end
    entries[index] = value;
    if (index == SEARCH_N - 1) begin
      seed_bin = sal_search_model::peak(entries, power);
      seed_valid = 1'b1;
      result.capture_done = 1'b1;
      result.search_bin = seed_bin;
    end
  endfunction

  // The peak bin is kept either way, and the integrator the loop produced is
  // replaced only when the channel was unlocked at the start of the symbol.
  // Without an entry for the current search nothing changes.
  function void apply_seed(inout sal_eng_result_t result, input bit locked);
    if (!seed_valid) begin
      return;
    end
    st.seed_bin = seed_bin;
    if (!locked) begin
      st.integ = sal_search_model::seed(seed_bin);
      st.seeded = 1'b1;
      result.seed_applied = 1'b1;
    end
  endfunction

  // ==========================================================================
  // Lock detector, on the state after the phase loop
  // ==========================================================================
  function void lock_detector(inout sal_eng_result_t result, input longint eps, input longint e_i,
                              input longint e_q, input longint trial_pos, input longint trial_neg,
                              input longint flag_count, input longint clamped, input bit pwr_stat,
                              input int unsigned code, input global_cfg_t glb);
    longint power;
    longint eps_sum;
    longint eps_sq_sum;
    longint var_sum;
    longint pwr64;
    longint trial_pos64;
    longint trial_neg64;
    longint trial;
    longint pwr256;
    longint history[PWR_HIST_DEPTH];
    longint sat_sum;
    longint flag_sum;
    longint lock_run;
    longint bad_run;
    longint trial_run;
    longint acq_windows;
    longint window;
    longint age;
    longint mean;
    longint var64;
    longint seed;
    longint eps_mean;
    longint horizon;
    longint baseline;
    bit locked;
    bit good;
    bit bad;
    bit armed;
    bit declare;
    bit lock_now;
    bit window_add;

    locked = st.locked;
    eps_sum = sext(64'(st.eps_sum), 22);
    eps_sq_sum = zext(64'(st.eps_sq_sum), 29);
    var_sum = zext(64'(st.var_sum), 26);
    pwr64 = zext(64'(st.pwr64), 28);
    trial_pos64 = zext(64'(st.trial_pos64), 28);
    trial_neg64 = zext(64'(st.trial_neg64), 28);
    pwr256 = zext(64'(st.pwr256), PWR256_W);
    for (int h = 0; h < PWR_HIST_DEPTH; h++) begin
      history[h] = zext(64'(st.pwr_hist[h]), PWR256_W);
    end
    sat_sum = zext(64'(st.sat_sum), 16);
    flag_sum = zext(64'(st.flag_sum), 10);
    lock_run = zext(64'(st.lock_run), 2);
    bad_run = zext(64'(st.bad_run), 2);
    trial_run = zext(64'(st.trial_run), 2);
    acq_windows = zext(64'(st.acq_windows), 8);
    eps_mean = sext(64'(st.eps_mean), EPS_MEAN_W);
    window = zext(64'(st.win_count), 8);
    age = zext(64'(st.age), AGE_W);
    horizon = clamp(zext(64'(glb.plateau_horizon), 3), 0, longint'(PWR_HIST_DEPTH));
    seed = 0;
    armed = 1'b0;

    // AUTO_GAIN1 in gain-one form takes every window mean into its increment
    window_add = cfg.loop_mode == LOOP_AUTO_GAIN1 && !st.tracking && wrap_u(window, 6) == 63 &&
        !result.seed_applied;

    // Statistics
    power = error_power(e_i, e_q, code);
    eps_sum += eps;
    eps_sq_sum += (eps * eps) >>> 8;
    pwr64 += power;
    trial_pos64 += trial_pos;
    trial_neg64 += trial_neg;
    pwr256 += power;
    sat_sum = clamp(sat_sum + clamped, 0, 65535);
    flag_sum += flag_count;
    declare  = 1'b0;
    lock_now = 1'b0;

    // 64-symbol window
    if (wrap_u(window, 6) == 63) begin
      mean  = eps_sum >>> 6;
      var64 = (eps_sq_sum >>> 6) - ((mean * mean) >>> 8);
      if (var64 < 0) begin
        var64 = 0;
      end
      var64 = var64 <<< QAM_VAR_SHIFT_MODEL[code];
      var_sum += var64;
      good = pwr_stat ?
          (pwr64 <= zext(64'(glb.lock_pwr), 28)) : (var64 <= zext(64'(glb.lock_var), 24));
      if (!locked) begin
        lock_run = good ? clamp(lock_run + 1, 0, 2) : 0;
        lock_now = lock_run == 2;
      end
      seed = wrap_u(eps_sum * 4, PHASE_W);
      eps_mean = sat(mean, EPS_MEAN_W);

      // Rotated grid, in every mode and whether locked or not
      trial = trial_pos64 < trial_neg64 ? trial_pos64 : trial_neg64;
      if (trial <= zext(64'(glb.lock_pwr), 28) && trial < (pwr64 >>> 1)) begin
        trial_run = clamp(trial_run + 1, 0, 2);
      end else begin
        trial_run = 0;
      end
      if (trial_run == 2) begin
        declare = 1'b1;
      end
      eps_sum = 0;
      eps_sq_sum = 0;
      pwr64 = 0;
      trial_pos64 = 0;
      trial_neg64 = 0;
    end

    // 256-symbol window
    result.window_end = window == 255;
    if (window == 255) begin
      if (locked) begin
        bad = pwr_stat ?
            (pwr256 > zext(64'(glb.unlock_pwr), 30)) : (var_sum > zext(64'(glb.unlock_var), 26));
      end else begin
        // Plateau rule, armed by the window's index since initialization
        armed = horizon > 0 && acq_windows >= horizon && (acq_windows - horizon) * 256 >=
            zext(64'(glb.eq_hold), AID_COUNT_W) + zext(64'(glb.plateau_arm), PLATEAU_ARM_W);
        baseline = horizon > 0 ? history[2'(horizon-1)] : 0;
        bad = armed && pwr256 >= baseline - (baseline >>> zext(64'(glb.plateau_shift), 4));
        acq_windows = clamp(acq_windows + 1, 0, 255);
      end
      bad_run = bad ? clamp(bad_run + 1, 0, 2) : 0;
      if (bad_run == 2 || sat_sum > zext(64'(glb.sat_limit), 16)) begin
        declare = 1'b1;
      end
      if (!locked && acq_windows >= zext(64'(glb.acq_timeout), 8)) begin
        declare = 1'b1;
      end
      result.window_pwr   = PWR256_W'(pwr256);
      result.window_flags = 10'(flag_sum);
      for (int h = PWR_HIST_DEPTH - 1; h > 0; h--) begin
        history[h] = history[h-1];
      end
      history[0] = pwr256;
      pwr256 = 0;
      var_sum = 0;
      sat_sum = 0;
      flag_sum = 0;
    end

    window = wrap_u(window + 1, 8);
    age = clamp(age + 1, 0, (ONE <<< AGE_W) - 1);

    // Lock state
    result.seeded = 1'b0;
    if (declare) begin
      st.locked = 1'b0;
      st.tracking = cfg.loop_mode == LOOP_TRK;
      lock_run = 0;
      bad_run = 0;
      trial_run = 0;
      acq_windows = 0;
    end else if (lock_now) begin
      st.locked = 1'b1;
      lock_run = 0;
      bad_run = 0;
      acq_windows = 0;
      if (cfg.loop_mode == LOOP_AUTO) begin
        st.tracking = 1'b1;
      end
      if (cfg.loop_mode == LOOP_AUTO_GAIN1) begin
        st.tracking = 1'b1;
      end
    end
    if (window_add && !declare) begin
      st.integ = PHASE_W'(wrap_u(zext(64'(st.integ), PHASE_W) + seed, PHASE_W));
      result.seeded = 1'b1;
    end
    result.armed = armed;
    result.lock_now = lock_now && !declare;
    result.declare = declare;

    st.win_count = 8'(window);
    st.age = AGE_W'(age);
    st.eps_sum = 22'(eps_sum);
    st.eps_sq_sum = 29'(eps_sq_sum);
    st.var_sum = 26'(var_sum);
    st.pwr64 = 28'(pwr64);
    st.trial_pos64 = 28'(trial_pos64);
    st.trial_neg64 = 28'(trial_neg64);
    st.pwr256 = PWR256_W'(pwr256);
    for (int h = 0; h < PWR_HIST_DEPTH; h++) begin
      st.pwr_hist[h] = PWR256_W'(history[h]);
    end
    st.sat_sum = 16'(sat_sum);
    st.flag_sum = 10'(flag_sum);
    st.lock_run = 2'(lock_run);
    st.bad_run = 2'(bad_run);
    st.trial_run = 2'(trial_run);
    st.acq_windows = 8'(acq_windows);
    st.eps_mean = EPS_MEAN_W'(eps_mean);
  endfunction

endclass
