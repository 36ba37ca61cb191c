// ============================================================================
// sal_lock_detector.sv: phase loop, window statistics and lock rules
// ============================================================================

module sal_lock_detector
  import sal_pkg::*;
#(
    parameter int unsigned POWER_W = ERR_POWER_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  global_cfg_t                   thresholds,
    // Cycle 0: the symbol's valid and state, its pending update already in
    // place, and the loop form, gains and rules chosen at slot start
    input  logic                          valid,
    input  chan_state_t                   state,
    input  loop_mode_e                    loop_mode,
    input  logic                          pi_mode,
    input  logic                          increment,
    input  logic                          seed_symbol,
    input  logic                          power_statistic,
    input  logic                          plateau_armed,
    input  logic        [VAR_SHIFT_W-1:0] variance_shift,
    input  logic        [            3:0] loop_kp,
    input  logic        [            4:0] loop_ki,
    input  angle_t                        phi,
    input  logic signed [    ANGLE_W-1:0] eps,
    input  logic        [    POWER_W-1:0] error_power,
    input  logic        [    POWER_W-1:0] trial_power_pos,
    input  logic        [    POWER_W-1:0] trial_power_neg,
    input  logic        [SAT_COUNT_W-1:0] sat_count,
    // Cycle 1: the seed-table entry of a seed symbol
    input  logic                          seed_current,
    input  bin_t                          seed_bin,
    // Cycle 2, combinational
    output chan_state_t                   next_state,
    output logic                          declare,
    output logic                          window_end,
    output logic        [           29:0] window_pwr,
    output logic        [            9:0] window_flags
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned EPS_SUM_W = $bits(state.eps_sum);
  localparam int unsigned EPS_SQ_W = $bits(state.eps_sq_sum);
  localparam int unsigned VAR_W = $bits(state.var_sum);
  localparam int unsigned PWR64_W = $bits(state.pwr64);
  localparam int unsigned WINDOW_PWR_W = $bits(state.pwr256);
  localparam int unsigned HISTORY_INDEX_W = $clog2(PWR_HIST_DEPTH);
  localparam int unsigned AGE_FIELD_W = $bits(state.age);
  localparam int unsigned HORIZON_W = $bits(thresholds.plateau_horizon);
  localparam int unsigned SAT_SUM_W = $bits(state.sat_sum);
  localparam int unsigned FLAG_SUM_W = $bits(state.flag_sum);
  localparam int unsigned RUN_W = $bits(state.lock_run);
  localparam int unsigned ACQ_W = $bits(state.acq_windows);
  localparam int unsigned LOCK_VAR_W = $bits(thresholds.lock_var);
  localparam int unsigned WIN_COUNT_W = $bits(state.win_count);

  localparam int unsigned SQUARE_W = 2 * ANGLE_W;
  localparam int unsigned SQUARE_SHIFT = 8;
  localparam int unsigned MEAN_SHIFT = 6;
  localparam int unsigned VARIANCE_SHIFT = 6;
  localparam int unsigned MEAN_W = EPS_SUM_W - MEAN_SHIFT;
  localparam int unsigned FIX_BASE_W = ANGLE_W + 1;
  localparam int unsigned MARGIN_W = VAR_W + VARIANCE_SHIFT + 4;
  localparam int unsigned WINDOW_SEED_SHIFT = PHASE_W - ANGLE_W - MEAN_SHIFT;

  localparam logic [RUN_W-1:0] RUN_FULL = RUN_W'(2);
  localparam logic [ACQ_W-1:0] ACQ_MAX = '1;
  localparam logic [AGE_FIELD_W-1:0] AGE_MAX = '1;
  localparam logic [HISTORY_INDEX_W-1:0] HISTORY_LAST = HISTORY_INDEX_W'(PWR_HIST_DEPTH - 1);
  localparam logic [SAT_SUM_W-1:0] SAT_SUM_MAX = '1;
  localparam logic signed [FIX_BASE_W-1:0] QUARTER_TURN = FIX_BASE_W'(1) <<< (ANGLE_W - 2);
  localparam logic signed [EPS_MEAN_W-1:0] EPS_MEAN_MAX = {1'b0, {(EPS_MEAN_W - 1) {1'b1}}};
  localparam logic signed [EPS_MEAN_W-1:0] EPS_MEAN_MIN = {1'b1, {(EPS_MEAN_W - 1) {1'b0}}};

  typedef logic signed [MARGIN_W-1:0] margin_t;
  typedef logic [PWR_HIST_DEPTH-1:0][WINDOW_PWR_W-1:0] history_t;

  // State fields carried unchanged to the rules
  typedef struct packed {
    cplx_t                        pend_err;
    logic [1:0]                   pend_flags;
    logic [4:0]                   pend_mu;
    logic [3:0]                   pend_leak;
    logic                         locked;
    logic                         tracking;
    logic [WIN_COUNT_W-1:0]       win_count;
    logic [VAR_W-1:0]             var_sum;
    history_t                     pwr_hist;
    logic [RUN_W-1:0]             lock_run;
    logic [RUN_W-1:0]             bad_run;
    logic [RUN_W-1:0]             trial_run;
    logic [ACQ_W-1:0]             acq_windows;
    logic signed [EPS_MEAN_W-1:0] eps_mean;
    logic                         seeded;
    bin_t                         seed_bin;
  } carried_t;

  function automatic logic [RUN_W-1:0] run_step(input logic [RUN_W-1:0] run);
    return (run >= RUN_FULL) ? RUN_FULL : run + 1'b1;
  endfunction

  function automatic logic signed [EPS_MEAN_W-1:0] saturate_mean(
      input logic signed [MEAN_W-1:0] value);
    if (value > MEAN_W'(EPS_MEAN_MAX)) begin
      return EPS_MEAN_MAX;
    end
    if (value < MEAN_W'(EPS_MEAN_MIN)) begin
      return EPS_MEAN_MIN;
    end
    return value[EPS_MEAN_W-1:0];
  endfunction

  // ==========================================================================
  // Phase loop
  // ==========================================================================
  logic [PHASE_W-1:0] loop_theta;
  logic [PHASE_W-1:0] loop_integ;

  sal_phase_loop u_phase_loop (
      .clk       (clk),
      .rst_n     (rst_n),
      .eps       (eps),
      .pi_mode   (pi_mode),
      .increment (increment),
      .loop_kp   (loop_kp),
      .loop_ki   (loop_ki),
      .theta     (state.theta),
      .integ     (state.integ),
      .theta_next(loop_theta),
      .integ_next(loop_integ)
  );

  // ==========================================================================
  // Cycle 0: running sums
  // ==========================================================================
  // eps * eps is formed from phi * phi so that the multiplier does not wait
  // for the fold. A folded eps is +-2^15 - phi, which adds 2^22 -+ 2^8 phi to
  // the square after the shift by eight.
  logic                              fold_positive;
  logic                              fold_negative;
  logic signed [        ANGLE_W-1:0] phi_signed;
  logic signed [     FIX_BASE_W-1:0] fix_base;
  logic        [      EPS_SUM_W-1:0] eps_sum_new;
  logic        [        SAT_SUM_W:0] sat_sum_wide;
  logic        [HISTORY_INDEX_W-1:0] history_index;
  logic        [   WINDOW_PWR_W-1:0] plateau_reference;
  logic        [   WINDOW_PWR_W-1:0] plateau_reference_shifted;
  logic        [    AGE_FIELD_W-1:0] age_new;

  assign fold_positive = phi_signed > ANGLE_W'(QUARTER_TURN);
  assign fold_negative = phi_signed < -ANGLE_W'(QUARTER_TURN);
  assign phi_signed = $signed(phi);
  assign fix_base = fold_positive ? QUARTER_TURN - FIX_BASE_W'(phi_signed)
                                  : QUARTER_TURN + FIX_BASE_W'(phi_signed);
  assign eps_sum_new = state.eps_sum + EPS_SUM_W'(eps);
  assign sat_sum_wide = (SAT_SUM_W + 1)'(state.sat_sum) + (SAT_SUM_W + 1)'(sat_count);

  // The reference is the window H earlier, with H = min(horizon, 4). When H
  // is zero the rule is never armed and the reference is not used.
  assign history_index = (thresholds.plateau_horizon >= HORIZON_W'(PWR_HIST_DEPTH)) ? HISTORY_LAST
                       : HISTORY_INDEX_W'(thresholds.plateau_horizon - 1'b1);
  assign plateau_reference = state.pwr_hist[history_index];
  assign plateau_reference_shifted = plateau_reference >> thresholds.plateau_shift;
  assign age_new = (state.age == AGE_MAX) ? AGE_MAX : state.age + 1'b1;

  logic                           seed_symbol_1_q;
  logic                           window_short_1_q;
  logic                           window_long_1_q;
  logic                           power_statistic_1_q;
  logic                           plateau_armed_1_q;
  logic                           auto_mode_1_q;
  logic                           seed_allowed_1_q;
  logic                           trk_mode_1_q;
  logic                           fold_1_q;
  logic signed [  FIX_BASE_W-1:0] fix_base_1_q;
  logic signed [    SQUARE_W-1:0] phi_square_1_q;
  logic signed [   EPS_SUM_W-1:0] eps_sum_1_q;
  logic        [    EPS_SQ_W-1:0] eps_sq_sum_1_q;
  logic        [     PWR64_W-1:0] pwr64_1_q;
  logic        [     PWR64_W-1:0] trial_pos64_1_q;
  logic        [     PWR64_W-1:0] trial_neg64_1_q;
  logic        [WINDOW_PWR_W-1:0] pwr256_1_q;
  logic        [   SAT_SUM_W-1:0] sat_sum_1_q;
  logic        [  FLAG_SUM_W-1:0] flag_sum_1_q;
  logic        [       ACQ_W-1:0] acq_windows_1_q;
  logic        [ AGE_FIELD_W-1:0] age_1_q;
  logic        [WINDOW_PWR_W-1:0] plateau_limit_1_q;
  logic signed [         VAR_W:0] var_room_1_q;
  carried_t                       carried;
  carried_t                       state_1_q;
  logic        [  FLAG_SUM_W-1:0] flag_sum_new;
  logic        [   SAT_SUM_W-1:0] sat_sum_new;
  logic        [       ACQ_W-1:0] acq_windows_new;
  logic signed [         VAR_W:0] var_room;
  logic        [  LOCK_VAR_W-1:0] lock_limit_1_q;
  logic        [ VAR_SHIFT_W-1:0] variance_shift_1_q;

  assign sat_sum_new = sat_sum_wide[SAT_SUM_W] ? SAT_SUM_MAX : sat_sum_wide[SAT_SUM_W-1:0];
  assign acq_windows_new = (state.acq_windows == ACQ_MAX) ? ACQ_MAX : state.acq_windows + 1'b1;
  assign var_room = (VAR_W + 1)'(thresholds.unlock_var) - (VAR_W + 1)'(state.var_sum);
  assign flag_sum_new = state.flag_sum + FLAG_SUM_W'(state.pend_flags[0])
                      + FLAG_SUM_W'(state.pend_flags[1]);

  always_comb begin
    carried.pend_err    = state.pend_err;
    carried.pend_flags  = state.pend_flags;
    carried.pend_mu     = state.pend_mu;
    carried.pend_leak   = state.pend_leak;
    carried.locked      = state.locked;
    carried.tracking    = state.tracking;
    carried.win_count   = state.win_count;
    carried.var_sum     = state.var_sum;
    carried.pwr_hist    = state.pwr_hist;
    carried.lock_run    = state.lock_run;
    carried.bad_run     = state.bad_run;
    carried.trial_run   = state.trial_run;
    carried.acq_windows = state.acq_windows;
    carried.eps_mean    = state.eps_mean;
    carried.seeded      = state.seeded;
    carried.seed_bin    = state.seed_bin;
  end

  always_ff @(posedge clk) begin
    seed_symbol_1_q     <= seed_symbol;
    window_short_1_q    <= &state.win_count[SHORT_WINDOW_W-1:0];
    window_long_1_q     <= &state.win_count;
    power_statistic_1_q <= power_statistic;
    plateau_armed_1_q   <= plateau_armed;
    auto_mode_1_q       <= loop_mode == LOOP_AUTO;
    seed_allowed_1_q    <= loop_mode == LOOP_AUTO_GAIN1;
    trk_mode_1_q        <= loop_mode == LOOP_TRK;
    fold_1_q            <= fold_positive || fold_negative;
    fix_base_1_q        <= fix_base;
    phi_square_1_q      <= phi_signed * phi_signed;
    eps_sum_1_q         <= eps_sum_new;
    eps_sq_sum_1_q      <= state.eps_sq_sum;
    pwr64_1_q           <= state.pwr64 + PWR64_W'(error_power);
    trial_pos64_1_q     <= state.trial_pos64 + PWR64_W'(trial_power_pos);
    trial_neg64_1_q     <= state.trial_neg64 + PWR64_W'(trial_power_neg);
    pwr256_1_q          <= state.pwr256 + WINDOW_PWR_W'(error_power);
    sat_sum_1_q         <= sat_sum_new;
    flag_sum_1_q        <= flag_sum_new;
    acq_windows_1_q     <= acq_windows_new;
    age_1_q             <= age_new;
    plateau_limit_1_q   <= plateau_reference - plateau_reference_shifted;
    var_room_1_q        <= var_room >>> variance_shift;
    lock_limit_1_q      <= thresholds.lock_var >> variance_shift;
    variance_shift_1_q  <= variance_shift;
    state_1_q           <= carried;
  end

  // ==========================================================================
  // Cycle 1: window variance terms and compares
  // ==========================================================================
  // The variance compares are moved ahead of the mean square: A - B <= LOCK_VAR
  // is tested as ((S - 64 LOCK_VAR) >> 6) - B <= 0, where A = S >> 6, and the
  // unlock compare the same way against UNLOCK_VAR - var_sum. The shifted
  // variance (A - B) << k is compared by moving the shift to the limits, as
  // x << k <= L exactly when x <= L >> k for x >= 0.
  logic signed [                 MEAN_W-1:0] mean;
  logic signed [FIX_BASE_W+SQUARE_SHIFT-1:0] square_fix;
  margin_t                                   eps_sq_sum_term;
  margin_t                                   square_term;
  margin_t                                   fix_term;
  margin_t                                   eps_sq_sum_wide;
  margin_t                                   lock_margin;
  margin_t                                   unlock_margin;

  assign mean = eps_sum_1_q[EPS_SUM_W-1:MEAN_SHIFT];
  assign square_fix = fold_1_q ? (FIX_BASE_W + SQUARE_SHIFT)'(fix_base_1_q) <<< SQUARE_SHIFT : '0;
  assign eps_sq_sum_term = MARGIN_W'(eps_sq_sum_1_q);
  assign square_term = MARGIN_W'(phi_square_1_q >>> SQUARE_SHIFT);
  assign fix_term = MARGIN_W'(square_fix);

  // Each sum is written out in full so that it maps to one carry-save tree
  assign eps_sq_sum_wide = eps_sq_sum_term + square_term + fix_term;
  assign lock_margin = eps_sq_sum_term + square_term + fix_term
                       - (MARGIN_W'(lock_limit_1_q) <<< VARIANCE_SHIFT);
  assign unlock_margin = eps_sq_sum_term + square_term + fix_term
                         - (MARGIN_W'(var_room_1_q) <<< VARIANCE_SHIFT);

  // Rotated-grid rule: the better trial grid fits the window within LOCK_PWR
  // and with under half the decision-error power. min(pos, neg) meets both
  // bounds exactly when one of the two sums does, so no minimum is formed.
  logic [PWR64_W-1:0] pwr64_half;
  logic               trial_pos_fits;
  logic               trial_neg_fits;
  logic               rotated_grid;

  assign pwr64_half = pwr64_1_q >> 1;
  assign trial_pos_fits = (trial_pos64_1_q <= thresholds.lock_pwr)
                          && (trial_pos64_1_q < pwr64_half);
  assign trial_neg_fits = (trial_neg64_1_q <= thresholds.lock_pwr)
                          && (trial_neg64_1_q < pwr64_half);
  assign rotated_grid = trial_pos_fits || trial_neg_fits;

  logic                           seed_applied_2_q;
  logic                           seed_taken_2_q;
  bin_t                           seed_bin_2_q;
  logic                           window_short_2_q;
  logic                           window_long_2_q;
  logic                           power_statistic_2_q;
  logic                           auto_mode_2_q;
  logic                           seed_allowed_2_q;
  logic                           trk_mode_2_q;
  logic        [ VAR_SHIFT_W-1:0] variance_shift_2_q;
  logic signed [  EPS_MEAN_W-1:0] eps_mean_2_q;
  logic signed [    SQUARE_W-1:0] mean_square_2_q;
  logic        [    EPS_SQ_W-1:0] eps_sq_sum_2_q;
  margin_t                        lock_margin_2_q;
  margin_t                        unlock_margin_2_q;
  logic                           var_room_negative_2_q;
  logic                           good_power_2_q;
  logic                           bad_power_2_q;
  logic                           plateau_2_q;
  logic                           rotated_grid_2_q;
  logic                           sat_bad_2_q;
  logic                           acq_timeout_2_q;
  logic signed [   EPS_SUM_W-1:0] eps_sum_2_q;
  logic        [     PWR64_W-1:0] pwr64_2_q;
  logic        [     PWR64_W-1:0] trial_pos64_2_q;
  logic        [     PWR64_W-1:0] trial_neg64_2_q;
  logic        [WINDOW_PWR_W-1:0] pwr256_2_q;
  logic        [   SAT_SUM_W-1:0] sat_sum_2_q;
  logic        [  FLAG_SUM_W-1:0] flag_sum_2_q;
  logic        [       ACQ_W-1:0] acq_windows_2_q;
  logic        [ AGE_FIELD_W-1:0] age_2_q;
  carried_t                       state_2_q;

  always_ff @(posedge clk) begin
    seed_taken_2_q        <= seed_symbol_1_q && seed_current;
    seed_applied_2_q      <= seed_symbol_1_q && seed_current && !state_1_q.locked;
    seed_bin_2_q          <= seed_bin;
    window_short_2_q      <= window_short_1_q;
    window_long_2_q       <= window_long_1_q;
    power_statistic_2_q   <= power_statistic_1_q;
    auto_mode_2_q         <= auto_mode_1_q;
    seed_allowed_2_q      <= seed_allowed_1_q;
    trk_mode_2_q          <= trk_mode_1_q;
    variance_shift_2_q    <= variance_shift_1_q;
    eps_mean_2_q          <= saturate_mean(mean);
    mean_square_2_q       <= mean * mean;
    eps_sq_sum_2_q        <= eps_sq_sum_wide[EPS_SQ_W-1:0];
    lock_margin_2_q       <= lock_margin;
    unlock_margin_2_q     <= unlock_margin;
    var_room_negative_2_q <= var_room_1_q[VAR_W];
    good_power_2_q        <= pwr64_1_q <= thresholds.lock_pwr;
    bad_power_2_q         <= pwr256_1_q > thresholds.unlock_pwr;
    plateau_2_q           <= plateau_armed_1_q && (pwr256_1_q >= plateau_limit_1_q);
    rotated_grid_2_q      <= rotated_grid;
    sat_bad_2_q           <= sat_sum_1_q > thresholds.sat_limit;
    acq_timeout_2_q       <= acq_windows_1_q >= thresholds.acq_timeout;
    eps_sum_2_q           <= eps_sum_1_q;
    pwr64_2_q             <= pwr64_1_q;
    trial_pos64_2_q       <= trial_pos64_1_q;
    trial_neg64_2_q       <= trial_neg64_1_q;
    pwr256_2_q            <= pwr256_1_q;
    sat_sum_2_q           <= sat_sum_1_q;
    flag_sum_2_q          <= flag_sum_1_q;
    acq_windows_2_q       <= acq_windows_1_q;
    age_2_q               <= age_1_q;
    state_2_q             <= state_1_q;
  end

  // The sum of squares never exceeds its field, so the wide copy is exact
  logic sum_unused;
  assign sum_unused = ^eps_sq_sum_wide[MARGIN_W-1:EPS_SQ_W];

  // ==========================================================================
  // Cycle 2: window variance and lock rules
  // ==========================================================================
  margin_t             mean_term;
  margin_t             variance_difference;
  margin_t             lock_excess;
  margin_t             unlock_excess;
  logic    [VAR_W-1:0] var64;
  logic    [VAR_W-1:0] var64_scaled;
  logic                good_variance;
  logic                bad_variance;
  logic                good;
  logic                bad;
  logic                lock_now;
  logic    [RUN_W-1:0] lock_run;
  logic    [RUN_W-1:0] bad_run;
  logic                seed_integ;
  logic                start_tracking;

  assign mean_term = MARGIN_W'(mean_square_2_q >>> SQUARE_SHIFT);
  assign variance_difference = (MARGIN_W'(eps_sq_sum_2_q) >>> VARIANCE_SHIFT) - mean_term;
  assign var64 = variance_difference[MARGIN_W-1] ? '0 : variance_difference[VAR_W-1:0];
  assign var64_scaled = var64 << variance_shift_2_q;
  assign lock_excess = (lock_margin_2_q >>> VARIANCE_SHIFT) - mean_term;
  assign unlock_excess = (unlock_margin_2_q >>> VARIANCE_SHIFT) - mean_term;
  assign good_variance = lock_excess <= 0;
  assign bad_variance = variance_difference[MARGIN_W-1] ? var_room_negative_2_q : unlock_excess > 0;

  assign good = power_statistic_2_q ? good_power_2_q : good_variance;
  assign bad = state_2_q.locked ? (power_statistic_2_q ? bad_power_2_q : bad_variance)
                                : plateau_2_q;

  // Run counters, saturating at two
  logic [RUN_W-1:0] trial_run;
  logic             timed_out;
  logic             window_declare;
  logic             trial_declare;
  logic             clear_runs;
  logic [RUN_W-1:0] lock_run_final;
  logic [RUN_W-1:0] bad_run_final;
  logic [RUN_W-1:0] trial_run_final;
  logic [ACQ_W-1:0] acq_windows;
  logic [VAR_W-1:0] var_sum;

  assign lock_run = !(window_short_2_q && !state_2_q.locked) ? state_2_q.lock_run : good ? run_step(
      state_2_q.lock_run
  ) : '0;
  assign lock_now = window_short_2_q && !state_2_q.locked && (lock_run == RUN_FULL);

  assign bad_run = !window_long_2_q ? state_2_q.bad_run : bad ? run_step(state_2_q.bad_run) : '0;
  assign timed_out = !state_2_q.locked && acq_timeout_2_q;
  assign window_declare = window_long_2_q && ((bad_run == RUN_FULL) || sat_bad_2_q || timed_out);

  // The rotated-grid run counts 64-symbol windows in every mode, locked or not
  assign trial_run = !window_short_2_q ? state_2_q.trial_run : rotated_grid_2_q ? run_step(
      state_2_q.trial_run
  ) : '0;
  assign trial_declare = window_short_2_q && (trial_run == RUN_FULL);
  assign declare = window_declare || trial_declare;

  // A declaration wins over a lock on the same symbol
  assign clear_runs = declare || lock_now;
  assign seed_integ = !declare && window_short_2_q && seed_allowed_2_q && !state_2_q.tracking
                    && !seed_applied_2_q;
  assign start_tracking = !declare && lock_now && (auto_mode_2_q || seed_allowed_2_q);
  assign lock_run_final = clear_runs ? '0 : lock_run;
  assign bad_run_final = clear_runs ? '0 : bad_run;
  assign trial_run_final = declare ? '0 : trial_run;
  assign acq_windows = clear_runs ? '0
                     : (window_long_2_q && !state_2_q.locked) ? acq_windows_2_q
                     : state_2_q.acq_windows;
  assign var_sum = window_long_2_q ? '0
                 : window_short_2_q ? state_2_q.var_sum + var64_scaled
                 : state_2_q.var_sum;

  // ==========================================================================
  // Next state
  // ==========================================================================
  // The search's seed replaces the loop's integrator of an unlocked channel.
  // On any other window end of the gain-one form in AUTO_GAIN1, lock
  // included, the window mean is added to the increment, so the loop's lag
  // is taken up from one window to the next. A locked channel takes only the
  // bin, and a missing or stale entry changes nothing.
  history_t               history;
  logic     [PHASE_W-1:0] search_seed;
  logic     [PHASE_W-1:0] window_seed;
  logic     [PHASE_W-1:0] integ_base;
  logic     [PHASE_W-1:0] integ_next;

  assign search_seed = PHASE_W'(seed_bin_2_q) <<< SEED_SHIFT;
  assign window_seed = PHASE_W'(eps_sum_2_q) <<< WINDOW_SEED_SHIFT;
  assign integ_base = seed_applied_2_q ? search_seed : loop_integ;
  assign integ_next = seed_integ ? integ_base + window_seed : integ_base;

  assign history = window_long_2_q ? {state_2_q.pwr_hist[PWR_HIST_DEPTH-2:0], pwr256_2_q}
                                   : state_2_q.pwr_hist;

  always_comb begin
    next_state             = '0;
    next_state.theta       = loop_theta;
    next_state.integ       = integ_next;
    next_state.pend_err    = state_2_q.pend_err;
    next_state.pend_flags  = state_2_q.pend_flags;
    next_state.pend_mu     = state_2_q.pend_mu;
    next_state.pend_leak   = state_2_q.pend_leak;
    next_state.locked      = !declare && (lock_now || state_2_q.locked);
    next_state.tracking    = declare ? trk_mode_2_q : start_tracking || state_2_q.tracking;
    next_state.win_count   = state_2_q.win_count + 1'b1;
    next_state.eps_sum     = window_short_2_q ? '0 : eps_sum_2_q;
    next_state.eps_sq_sum  = window_short_2_q ? '0 : eps_sq_sum_2_q;
    next_state.var_sum     = var_sum;
    next_state.pwr64       = window_short_2_q ? '0 : pwr64_2_q;
    next_state.trial_pos64 = window_short_2_q ? '0 : trial_pos64_2_q;
    next_state.trial_neg64 = window_short_2_q ? '0 : trial_neg64_2_q;
    next_state.pwr256      = window_long_2_q ? '0 : pwr256_2_q;
    next_state.pwr_hist    = history;
    next_state.age         = age_2_q;
    next_state.sat_sum     = window_long_2_q ? '0 : sat_sum_2_q;
    next_state.flag_sum    = window_long_2_q ? '0 : flag_sum_2_q;
    next_state.lock_run    = lock_run_final;
    next_state.bad_run     = bad_run_final;
    next_state.trial_run   = trial_run_final;
    next_state.acq_windows = acq_windows;
    next_state.eps_mean    = window_short_2_q ? eps_mean_2_q : state_2_q.eps_mean;
    next_state.seeded      = seed_applied_2_q || state_2_q.seeded;
    next_state.seed_bin    = seed_taken_2_q ? seed_bin_2_q : state_2_q.seed_bin;
  end

  assign window_end   = window_long_2_q;
  assign window_pwr   = window_long_2_q ? pwr256_2_q : '0;
  assign window_flags = window_long_2_q ? flag_sum_2_q : '0;

  // The capture fields are retired by the carrier
  logic capture_unused;
  assign capture_unused = ^{state.cap_sum, state.cap_word};

  logic thresholds_unused;
  assign thresholds_unused = ^{thresholds.agc_target, thresholds.block_timeout,
                               thresholds.agc_fast_len, thresholds.agc_fast_shift,
                               thresholds.eq_hold, thresholds.plateau_arm, thresholds.search_en,
                               thresholds.search_ring, thresholds.search_start};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // A window holds 64 powers of at most 2^21 - 1, so a sum that starts within
  // its bound never reaches the top bit of its field.
  logic [      2:1] valid_q;
  logic [PWR64_W:0] trial_pos64_wide;
  logic [PWR64_W:0] trial_neg64_wide;
  logic [PWR64_W:0] trial_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], valid};
    end
  end

  assign trial_pos64_wide = (PWR64_W + 1)'(state.trial_pos64) + (PWR64_W + 1)'(trial_power_pos);
  assign trial_neg64_wide = (PWR64_W + 1)'(state.trial_neg64) + (PWR64_W + 1)'(trial_power_neg);
  assign trial_bound = ((PWR64_W + 1)'(state.win_count[SHORT_WINDOW_W-1:0]) + 1'b1)
                       * (PWR64_W + 1)'({POWER_W{1'b1}});

  trial_pos64_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid |-> trial_pos64_wide <= trial_bound && !trial_pos64_wide[PWR64_W]);

  trial_neg64_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid |-> trial_neg64_wide <= trial_bound && !trial_neg64_wide[PWR64_W]);

  trial_sums_cleared_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && window_short_2_q
                   |-> next_state.trial_pos64 == '0 && next_state.trial_neg64 == '0);

  trial_run_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] |-> next_state.trial_run < RUN_FULL);

  trial_run_only_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && !window_short_2_q |-> next_state.trial_run == state_2_q.trial_run);

  declare_only_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q[2] && declare |-> window_short_2_q);

  // Gain-one lag, declaration and scaled variance
  localparam int unsigned VAR_SHIFT_MAX = 3;
  localparam logic [VAR_W-1:0] VAR64_MAX = VAR_W'(1) << (2 * (ANGLE_W - 2) - SQUARE_SHIFT);

  longint eps_mean_expected;

  assign eps_mean_expected = (longint'(eps_sum_2_q) >>> MEAN_SHIFT) > longint'(EPS_MEAN_MAX)
                           ? longint'(EPS_MEAN_MAX)
                           : (longint'(eps_sum_2_q) >>> MEAN_SHIFT) < longint'(EPS_MEAN_MIN)
                           ? longint'(EPS_MEAN_MIN)
                           : longint'(eps_sum_2_q) >>> MEAN_SHIFT;

  eps_mean_only_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && !window_short_2_q |-> next_state.eps_mean == state_2_q.eps_mean);

  eps_mean_is_window_mean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && window_short_2_q
                   |-> longint'(next_state.eps_mean) == eps_mean_expected);

  declare_restores_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && declare |-> next_state.tracking == trk_mode_2_q);

  // |eps| <= 2^14 bounds var64 by 2^20, so the shifted value fits 24 bits
  // and a 256-symbol var_sum fits its 26-bit field.
  variance_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] |-> var64 <= VAR64_MAX
                   && var64_scaled <= (VAR64_MAX << VAR_SHIFT_MAX));

  scaled_variance_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] |-> (var64_scaled >> variance_shift_2_q) == var64);

  var_sum_no_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q[2] && window_short_2_q && !window_long_2_q
                   |-> (VAR_W + 1)'(state_2_q.var_sum) + (VAR_W + 1)'(var64_scaled)
                       == (VAR_W + 1)'(next_state.var_sum));
`endif

endmodule
