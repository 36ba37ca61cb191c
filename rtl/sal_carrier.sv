// ============================================================================
// sal_carrier.sv: carrier recovery, slicer and lock detector pipeline
// ============================================================================

module sal_carrier
  import sal_pkg::*;
#(
    parameter type slot_t       = sal_pkg::slot_t,
    parameter type rsp_t        = sal_pkg::filter_rsp_t,
    parameter type retire_t     = sal_pkg::retire_t,
    parameter type capture_wr_t = sal_pkg::capture_wr_t,
    parameter type seed_entry_t = sal_pkg::seed_entry_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  sal_cfg_t                       cfg,
    input  slot_t                          slot,
    input  rsp_t                           filter_rsp,
    input  seed_entry_t [NUM_CHANNELS-1:0] seed_table,
    input  logic        [NUM_CHANNELS-1:0] seed_written,
    output retire_t                        retire,
    output capture_wr_t                    capture_wr
);

  // --------------------------------------------------------------------------
  // Stage map, in cycles after slot start
  // --------------------------------------------------------------------------
  localparam int unsigned PHASOR_LATENCY = 8;
  localparam int unsigned TRIAL_LATENCY = 8;
  localparam int unsigned DEROTATE_STAGE = FILTER_LATENCY;
  localparam int unsigned SLICE_STAGE = DEROTATE_STAGE + 2;
  localparam int unsigned DETECT_STAGE = SLICE_STAGE + 2;
  localparam int unsigned ERROR_STAGE = DETECT_STAGE + 3;
  localparam int unsigned POWER_STAGE = DETECT_STAGE + 6;
  localparam int unsigned TRIAL_STAGE = SLICE_STAGE + TRIAL_LATENCY;
  localparam int unsigned UPDATE_STAGE = DETECT_STAGE + 8;
  localparam int unsigned RETIRE_STAGE = UPDATE_STAGE + 2;
  localparam int unsigned CARRIER_LATENCY = RETIRE_STAGE + 1;
  localparam int unsigned CAPTURE_SUM_STAGE = UPDATE_STAGE + 1;

  localparam int unsigned PHASOR_HOLD = DETECT_STAGE - PHASOR_LATENCY;
  localparam int unsigned Z_HOLD = DETECT_STAGE - DEROTATE_STAGE;
  localparam int unsigned SAT_HOLD = RETIRE_STAGE - DEROTATE_STAGE;
  localparam int unsigned ZD_HOLD = DETECT_STAGE - SLICE_STAGE;
  localparam int unsigned ERROR_HOLD = UPDATE_STAGE - ERROR_STAGE;
  localparam int unsigned POWER_HOLD = UPDATE_STAGE - POWER_STAGE;
  localparam int unsigned TRIAL_HOLD = UPDATE_STAGE - TRIAL_STAGE;
  localparam int unsigned SYMBOL_HOLD = RETIRE_STAGE - DETECT_STAGE;

  // Header reads, each one stage ahead of its use where it is registered
  localparam int unsigned READS = 6;
  localparam int unsigned READ_TRIAL = 0;
  localparam int unsigned READ_SLICE = 1;
  localparam int unsigned READ_DETECT = 2;
  localparam int unsigned READ_POWER = 3;
  localparam int unsigned READ_UPDATE = 4;
  localparam int unsigned READ_RETIRE = 5;
  localparam int unsigned READ_STAGE[READS] = '{
      SLICE_STAGE - 3,
      SLICE_STAGE - 1,
      DETECT_STAGE,
      POWER_STAGE - 2,
      UPDATE_STAGE,
      RETIRE_STAGE
  };

  localparam int unsigned POWER_W = ERR_POWER_W;
  localparam int unsigned PRODUCT_W = Z_W + PHASOR_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned DEROTATE_SHIFT = $clog2(PHASOR_ONE);

  localparam logic signed [SUM_W-1:0] DEROTATE_BIAS = SUM_W'(1) <<< (DEROTATE_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam logic signed [ANGLE_W-1:0] EPS_LIMIT = ANGLE_W'(1) <<< (ANGLE_W - 2);

  localparam int unsigned ACQ_W = $bits(slot.state.acq_windows);
  localparam int unsigned HORIZON_W = $bits(cfg.glb.plateau_horizon);
  localparam int unsigned ARM_W = $bits(cfg.glb.plateau_arm) + 1;
  localparam int unsigned WINDOW_SHIFT = 8;
  localparam int unsigned GAP_SYMBOLS_W = ACQ_W + WINDOW_SHIFT;
  localparam int unsigned ARM_COMPARE_W = (GAP_SYMBOLS_W > ARM_W) ? GAP_SYMBOLS_W : ARM_W;
  localparam logic [HORIZON_W-1:0] HORIZON_MAX = HORIZON_W'(PWR_HIST_DEPTH);

  localparam int unsigned ENTRY_INDEX_W = $clog2(CAPTURE_PER_WORD);
  localparam logic [AGE_W-1:0] CAPTURE_LAST = AGE_W'(SEARCH_SYMBOLS - 1);
  localparam logic [AGE_W-1:0] SEED_DISTANCE = AGE_W'(SEARCH_SYMBOLS - 1 + SEED_LATENCY);
  localparam logic [SEARCH_N_W-1:0] ENTRY_LAST = SEARCH_N_W'(SEARCH_N - 1);

  if (CARRIER_LATENCY != RETIRE_LATENCY) begin : g_latency_check
    $error(
        "sal_carrier: latency %0d differs from RETIRE_LATENCY %0d", CARRIER_LATENCY, RETIRE_LATENCY
    );
  end

  if (PHASOR_LATENCY > DEROTATE_STAGE) begin : g_phasor_check
    $error("sal_carrier: phasor latency %0d exceeds the filter latency", PHASOR_LATENCY);
  end

  // The trial powers share the power shift read for the decision error
  if (TRIAL_STAGE != POWER_STAGE) begin : g_trial_check
    $error(
        "sal_carrier: trial powers at stage %0d, decision-error power at %0d",
        TRIAL_STAGE,
        POWER_STAGE
    );
  end

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // The pending update fields carry the step size and leak chosen at slot
  // start, and the gated error and flags are filled in later.
  typedef struct packed {
    chan_t                  channel;
    gen_t                   gen;
    epoch_t                 epoch;
    qam_e                   qam;
    loop_mode_e             loop_mode;
    logic [PWR_SHIFT_W-1:0] power_shift;
    logic [VAR_SHIFT_W-1:0] variance_shift;
    logic                   pi_mode;
    logic                   increment;
    logic                   power_statistic;
    logic                   plateau_armed;
    logic [LOOP_KP_W-1:0]   loop_kp;
    logic [LOOP_KI_W-1:0]   loop_ki;
    logic                   seed_symbol;
    logic                   capturing;
    logic [SEARCH_D_W-1:0]  capture_symbol;
    logic [SEARCH_N_W-1:0]  capture_entry;
    chan_state_t            state;
  } header_t;

  typedef struct packed {
    logic [LEVEL_W-1:0]       level_q;
    logic [LEVEL_W-1:0]       level_i;
    logic signed [SOFT_W-1:0] soft_q;
    logic signed [SOFT_W-1:0] soft_i;
  } decided_t;

  function automatic logic signed [Z_W-1:0] derotate(input sum_t sum);
    sum_t rounded;
    rounded = (sum + DEROTATE_BIAS) >>> DEROTATE_SHIFT;
    if ((&rounded[SUM_W-1:Z_W-1]) || !(|rounded[SUM_W-1:Z_W-1])) begin
      derotate = rounded[Z_W-1:0];
    end else begin
      derotate = rounded[SUM_W-1] ? Z_MIN : Z_MAX;
    end
  endfunction

  // ==========================================================================
  // Loop form, gains and rules at slot start
  // ==========================================================================
  // AUTO runs its PI loop on the acquisition gains until it tracks, and
  // AUTO_GAIN1 runs the gain-one loop until then.
  loop_mode_e                   slot_mode;
  logic                         acquisition_gains;
  logic                         slot_pi_mode;
  logic                         slot_power_statistic;
  logic                         slot_hold;
  logic       [PWR_SHIFT_W-1:0] slot_power_shift;
  logic       [VAR_SHIFT_W-1:0] slot_variance_shift;

  assign slot_mode = slot.ctl.cfg.loop_mode;
  assign acquisition_gains = slot_mode == LOOP_AUTO && !slot.state.tracking;
  assign slot_pi_mode = slot_mode == LOOP_TRK || slot_mode == LOOP_AUTO
                        || (slot_mode == LOOP_AUTO_GAIN1 && slot.state.tracking);
  assign slot_power_statistic = slot_mode == LOOP_TRK || slot_mode == LOOP_AUTO;

  // Codes above 256-QAM take the 16-QAM shifts, as they slice as 16-QAM
  always_comb begin
    slot_power_shift    = QAM_PWR_SHIFT[QAM16];
    slot_variance_shift = QAM_VAR_SHIFT[QAM16];
    for (int unsigned code = 0; code < $size(QAM_PWR_SHIFT); code++) begin
      if (slot.ctl.cfg.qam == qam_e'(code)) begin
        slot_power_shift    = QAM_PWR_SHIFT[code];
        slot_variance_shift = QAM_VAR_SHIFT[code];
      end
    end
  end

  // Plateau arming: with H = min(horizon, 4) and j the window index, the rule
  // is armed when H > 0, j >= H and (j - H) * 256 >= EQ_HOLD + PLATEAU_ARM.
  logic [HORIZON_W-1:0] horizon;
  logic [      ACQ_W:0] window_gap;
  logic [    ARM_W-1:0] arm_symbols;
  logic                 slot_plateau_armed;

  assign horizon = (cfg.glb.plateau_horizon > HORIZON_MAX) ? HORIZON_MAX : cfg.glb.plateau_horizon;
  assign window_gap = (ACQ_W + 1)'(slot.state.acq_windows) - (ACQ_W + 1)'(horizon);
  assign arm_symbols = ARM_W'(cfg.glb.eq_hold) + ARM_W'(cfg.glb.plateau_arm);
  assign slot_plateau_armed = (horizon != '0) && !window_gap[ACQ_W]
      && (ARM_COMPARE_W'({window_gap[ACQ_W-1:0], WINDOW_SHIFT'(0)})
          >= ARM_COMPARE_W'(arm_symbols));

  // Frequency search: the symbol searches up to the seed symbol and captures
  // from SEARCH_START for SEARCH_SYMBOLS symbols, while the loop, the
  // equalizer and the lock detector run as for any symbol
  logic             search_mode;
  logic [AGE_W-1:0] seed_age;
  logic [  AGE_W:0] capture_offset;
  logic             slot_searching;
  logic             slot_capturing;

  assign search_mode = slot_mode == LOOP_AUTO || slot_mode == LOOP_AUTO_GAIN1;
  assign seed_age = AGE_W'(cfg.glb.search_start) + SEED_DISTANCE;
  assign capture_offset = (AGE_W + 1)'(slot.state.age) - (AGE_W + 1)'(cfg.glb.search_start);
  assign slot_searching = search_mode && cfg.glb.search_en && slot.state.age <= seed_age;
  assign slot_capturing = slot_searching && !capture_offset[AGE_W]
                          && capture_offset[AGE_W-1:0] <= CAPTURE_LAST;

  assign slot_hold = slot.state.age < cfg.glb.eq_hold;

  // ==========================================================================
  // Slot headers and stage valids
  // ==========================================================================
  header_t                  header_in;
  header_t [     READS-1:0] header_read;
  logic    [RETIRE_STAGE:1] stage_valid;
  logic    [DETECT_STAGE:1] hold_q;

  always_comb begin
    header_in                  = '0;
    header_in.channel          = slot.channel;
    header_in.gen              = slot.ctl.gen;
    header_in.epoch            = slot.epoch;
    header_in.qam              = slot.ctl.cfg.qam;
    header_in.loop_mode        = slot_mode;
    header_in.power_shift      = slot_power_shift;
    header_in.variance_shift   = slot_variance_shift;
    header_in.pi_mode          = slot_pi_mode;
    header_in.increment        = slot_mode == LOOP_AUTO_GAIN1;
    header_in.power_statistic  = slot_power_statistic;
    header_in.plateau_armed    = slot_plateau_armed;
    header_in.loop_kp          = acquisition_gains ? slot.ctl.cfg.acq_kp : slot.ctl.cfg.loop_kp;
    header_in.loop_ki          = acquisition_gains ? slot.ctl.cfg.acq_ki : slot.ctl.cfg.loop_ki;
    header_in.seed_symbol      = slot_searching && slot.state.age == seed_age;
    header_in.capturing        = slot_capturing;
    header_in.capture_symbol   = capture_offset[SEARCH_D_W-1:0];
    header_in.capture_entry    = capture_offset[SEARCH_D_W+:SEARCH_N_W];
    header_in.state            = slot.state;
    header_in.state.pend_err   = '0;
    header_in.state.pend_flags = '0;
    header_in.state.pend_mu    = slot.state.locked ? slot.ctl.cfg.mu_trk : slot.ctl.cfg.mu_acq;
    header_in.state.pend_leak  = slot.ctl.cfg.leak;
  end

  sal_carrier_headers #(
      .header_t  (header_t),
      .LAST_STAGE(RETIRE_STAGE),
      .READS     (READS),
      .READ_STAGE(READ_STAGE)
  ) u_headers (
      .clk        (clk),
      .rst_n      (rst_n),
      .write      (slot.valid),
      .header     (header_in),
      .stage_valid(stage_valid),
      .read       (header_read)
  );

  always_ff @(posedge clk) begin
    hold_q <= {hold_q[DETECT_STAGE-1:1], slot_hold};
  end

  // ==========================================================================
  // Phasor, from slot start
  // ==========================================================================
  cplx_t                 phasor;
  cplx_t [PHASOR_HOLD:1] phasor_q;

  sal_phasor u_phasor (
      .clk   (clk),
      .angle (slot.state.theta[PHASE_W-1-:ANGLE_W]),
      .phasor(phasor)
  );

  always_ff @(posedge clk) begin
    phasor_q <= {phasor_q[PHASOR_HOLD-1:1], phasor};
  end

  // ==========================================================================
  // Derotation
  // ==========================================================================
  cplx_t                                  derotate_phasor;
  product_t                               z_cos_i_q;
  product_t                               z_sin_q_q;
  product_t                               z_cos_q_q;
  product_t                               z_sin_i_q;
  cplx_t                                  zd_q;
  cplx_t    [  Z_HOLD:1]                  z_q;
  cplx_t    [ ZD_HOLD:1]                  zd_hold_q;
  logic     [SAT_HOLD:1][SAT_COUNT_W-1:0] sat_count_q;

  assign derotate_phasor = phasor_q[DEROTATE_STAGE-PHASOR_LATENCY];

  always_ff @(posedge clk) begin
    z_cos_i_q <= filter_rsp.y.i * derotate_phasor.i;
    z_sin_q_q <= filter_rsp.y.q * derotate_phasor.q;
    z_cos_q_q <= filter_rsp.y.q * derotate_phasor.i;
    z_sin_i_q <= filter_rsp.y.i * derotate_phasor.q;
  end

  always_ff @(posedge clk) begin
    zd_q.i <= derotate(SUM_W'(z_cos_i_q) + SUM_W'(z_sin_q_q));
    zd_q.q <= derotate(SUM_W'(z_cos_q_q) - SUM_W'(z_sin_i_q));
  end

  always_ff @(posedge clk) begin
    z_q         <= {z_q[Z_HOLD-1:1], filter_rsp.y};
    sat_count_q <= {sat_count_q[SAT_HOLD-1:1], filter_rsp.sat_count};
    zd_hold_q   <= {zd_hold_q[ZD_HOLD-1:1], zd_q};
  end

  // ==========================================================================
  // Header reads
  // ==========================================================================
  // Every read returns the whole header, and each uses only some fields.
  // verilator lint_off UNUSEDSIGNAL
  header_t                       update_header;
  header_t                       retire_header;
  // verilator lint_on UNUSEDSIGNAL
  qam_e                          slice_qam;
  qam_e                          slice_qam_q;
  logic        [PWR_SHIFT_W-1:0] power_shift_q;
  logic signed [ EPS_MEAN_W-1:0] trial_lag_q;
  seed_entry_t                   seed_entry;
  logic                          seed_current_q;
  bin_t                          seed_bin_q;

  assign update_header = header_read[READ_UPDATE];
  assign retire_header = header_read[READ_RETIRE];
  assign slice_qam = header_read[READ_SLICE].qam;

  // The gain-one lag is read three cycles ahead of the trial slicer, which
  // forms its coefficients before Zd arrives. The constellation is read one
  // cycle ahead of the slicer and the power shift one ahead of the power
  // stage.
  always_ff @(posedge clk) begin
    slice_qam_q   <= slice_qam;
    power_shift_q <= header_read[READ_POWER].power_shift;
    trial_lag_q   <= header_read[READ_TRIAL].pi_mode ? '0 : header_read[READ_TRIAL].state.eps_mean;
  end

  // The seed table is read at the update stage and registered for the
  // lock detector, which writes the seed two cycles later.
  assign seed_entry = seed_table[update_header.channel];

  always_ff @(posedge clk) begin
    seed_current_q <= seed_entry.valid && seed_entry.epoch == update_header.epoch;
    seed_bin_q     <= seed_entry.bin;
  end

  // ==========================================================================
  // Slicer
  // ==========================================================================
  cplx_t                    decision;
  cplx_t                    beta;
  decided_t                 decided;
  decided_t [SYMBOL_HOLD:1] decided_q;

  sal_slicer u_slicer (
      .clk     (clk),
      .qam     (slice_qam_q),
      .zd      (zd_q),
      .decision(decision),
      .beta    (beta),
      .level_i (decided.level_i),
      .level_q (decided.level_q),
      .soft_i  (decided.soft_i),
      .soft_q  (decided.soft_q)
  );

  always_ff @(posedge clk) begin
    decided_q <= {decided_q[SYMBOL_HOLD-1:1], decided};
  end

  // ==========================================================================
  // Rotated-grid trial slicers
  // ==========================================================================
  logic [ POWER_W-1:0]              trial_power_pos;
  logic [ POWER_W-1:0]              trial_power_neg;
  logic [TRIAL_HOLD:1][POWER_W-1:0] trial_power_pos_q;
  logic [TRIAL_HOLD:1][POWER_W-1:0] trial_power_neg_q;

  sal_trial_slicer #(
      .POWER_W(POWER_W)
  ) u_trial_slicer (
      .clk        (clk),
      .rst_n      (rst_n),
      .lag        (trial_lag_q),
      .qam        (slice_qam_q),
      .zd         (zd_q),
      .power_shift(power_shift_q),
      .power_pos  (trial_power_pos),
      .power_neg  (trial_power_neg)
  );

  always_ff @(posedge clk) begin
    trial_power_pos_q <= {trial_power_pos_q[TRIAL_HOLD-1:1], trial_power_pos};
    trial_power_neg_q <= {trial_power_neg_q[TRIAL_HOLD-1:1], trial_power_neg};
  end

  // ==========================================================================
  // Phase detector, beside the flags
  // ==========================================================================
  angle_t                    phi;
  logic signed [ANGLE_W-1:0] eps;

  sal_detector u_detector (
      .clk     (clk),
      .zd      (zd_hold_q[ZD_HOLD]),
      .decision(decision),
      .phi     (phi),
      .eps     (eps)
  );

  // ==========================================================================
  // Stop-and-go flags and gated error
  // ==========================================================================
  cplx_t                             gated_error;
  logic  [         1:0]              flags;
  logic  [ POWER_W-1:0]              error_power;
  cplx_t [ERROR_HOLD:1]              gated_error_q;
  logic  [ERROR_HOLD:1][        1:0] flags_q;
  logic  [POWER_HOLD:1][POWER_W-1:0] error_power_q;

  sal_stop_and_go #(
      .POWER_W(POWER_W)
  ) u_stop_and_go (
      .clk        (clk),
      .z          (z_q[Z_HOLD]),
      .phasor     (phasor_q[PHASOR_HOLD]),
      .decision   (decision),
      .beta       (beta),
      .hold       (hold_q[DETECT_STAGE]),
      .gated_error(gated_error),
      .flags      (flags),
      .power_shift(power_shift_q),
      .error_power(error_power)
  );

  always_ff @(posedge clk) begin
    gated_error_q <= {gated_error_q[ERROR_HOLD-1:1], gated_error};
    flags_q       <= {flags_q[ERROR_HOLD-1:1], flags};
    error_power_q <= {error_power_q[POWER_HOLD-1:1], error_power};
  end

  // ==========================================================================
  // Fourth power and capture of the frequency search
  // ==========================================================================
  capture_sum_t                          capture_sum;
  capture_entry_t [CAPTURE_PER_WORD-2:0] capture_pending;
  logic                                  capture_done;
  capture_entry_t [CAPTURE_PER_WORD-1:0] capture_word;

  sal_search_capture #(
      .SUM_CYCLE(CAPTURE_SUM_STAGE - DEROTATE_STAGE)
  ) u_search_capture (
      .clk          (clk),
      .rst_n        (rst_n),
      .ring_weights (cfg.glb.search_ring),
      .z            (filter_rsp.y),
      .qam          (slice_qam),
      .valid        (stage_valid[UPDATE_STAGE]),
      .capturing    (update_header.capturing),
      .symbol       (update_header.capture_symbol),
      .entry        (update_header.capture_entry[ENTRY_INDEX_W-1:0]),
      .cap_sum      (update_header.state.cap_sum),
      .cap_word     (update_header.state.cap_word),
      .cap_sum_next (capture_sum),
      .cap_word_next(capture_pending),
      .word_done    (capture_done),
      .word         (capture_word)
  );

  // ==========================================================================
  // Phase loop and lock detector
  // ==========================================================================
  chan_state_t                  symbol_state;
  chan_state_t                  next_state;
  chan_state_t                  retire_state;
  logic                         declare;
  logic                         window_end;
  logic        [  PWR256_W-1:0] window_pwr;
  logic        [FLAG_SUM_W-1:0] window_flags;

  always_comb begin
    symbol_state            = update_header.state;
    symbol_state.pend_err   = gated_error_q[ERROR_HOLD];
    symbol_state.pend_flags = flags_q[ERROR_HOLD];
  end

  sal_lock_detector #(
      .POWER_W(POWER_W)
  ) u_lock_detector (
      .clk            (clk),
      .rst_n          (rst_n),
      .thresholds     (cfg.glb),
      .valid          (stage_valid[UPDATE_STAGE]),
      .state          (symbol_state),
      .loop_mode      (update_header.loop_mode),
      .pi_mode        (update_header.pi_mode),
      .increment      (update_header.increment),
      .seed_symbol    (update_header.seed_symbol),
      .power_statistic(update_header.power_statistic),
      .plateau_armed  (update_header.plateau_armed),
      .variance_shift (update_header.variance_shift),
      .loop_kp        (update_header.loop_kp),
      .loop_ki        (update_header.loop_ki),
      .phi            (phi),
      .eps            (eps),
      .error_power    (error_power_q[POWER_HOLD]),
      .trial_power_pos(trial_power_pos_q[TRIAL_HOLD]),
      .trial_power_neg(trial_power_neg_q[TRIAL_HOLD]),
      .sat_count      (sat_count_q[UPDATE_STAGE-DEROTATE_STAGE]),
      .seed_current   (seed_current_q),
      .seed_bin       (seed_bin_q),
      .next_state     (next_state),
      .declare        (declare),
      .window_end     (window_end),
      .window_pwr     (window_pwr),
      .window_flags   (window_flags)
  );

  always_comb begin
    retire_state          = next_state;
    retire_state.cap_sum  = capture_sum;
    retire_state.cap_word = capture_pending;
  end

  // ==========================================================================
  // Retire
  // ==========================================================================
  logic                                    retire_valid_q;
  chan_t                                   retire_channel_q;
  gen_t                                    retire_gen_q;
  chan_state_t                             retire_state_q;
  decided_t                                retire_decided_q;
  logic           [       SAT_COUNT_W-1:0] retire_sat_count_q;
  logic                                    retire_window_end_q;
  logic           [          PWR256_W-1:0] retire_window_pwr_q;
  logic           [        FLAG_SUM_W-1:0] retire_window_flags_q;
  logic                                    retire_declare_q;

  logic                                    capture_valid_q;
  chan_t                                   capture_channel_q;
  epoch_t                                  capture_epoch_q;
  logic           [CAPTURE_WORD_IDX_W-1:0] capture_index_q;
  logic                                    capture_last_q;
  capture_entry_t [  CAPTURE_PER_WORD-1:0] capture_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retire_valid_q  <= 1'b0;
      capture_valid_q <= 1'b0;
    end else begin
      retire_valid_q  <= stage_valid[RETIRE_STAGE];
      capture_valid_q <= stage_valid[RETIRE_STAGE] && capture_done;
    end
  end

  always_ff @(posedge clk) begin
    retire_channel_q      <= retire_header.channel;
    retire_gen_q          <= retire_header.gen;
    retire_state_q        <= retire_state;
    retire_decided_q      <= decided_q[SYMBOL_HOLD];
    retire_sat_count_q    <= sat_count_q[SAT_HOLD];
    retire_window_end_q   <= window_end;
    retire_window_pwr_q   <= window_pwr;
    retire_window_flags_q <= window_flags;
    retire_declare_q      <= declare;
  end

  // The word index is the entry index over four
  always_ff @(posedge clk) begin
    capture_channel_q <= retire_header.channel;
    capture_epoch_q   <= retire_header.epoch;
    capture_index_q   <= retire_header.capture_entry[SEARCH_N_W-1:ENTRY_INDEX_W];
    capture_last_q    <= retire_header.capture_entry == ENTRY_LAST;
    capture_data_q    <= capture_word;
  end

  always_comb begin
    retire               = '0;
    retire.valid         = retire_valid_q;
    retire.channel       = retire_channel_q;
    retire.gen           = retire_gen_q;
    retire.state         = retire_state_q;
    retire.symbol.lock   = retire_state_q.locked;
    retire.symbol.hard_i = retire_decided_q.level_i;
    retire.symbol.hard_q = retire_decided_q.level_q;
    retire.symbol.soft_i = retire_decided_q.soft_i;
    retire.symbol.soft_q = retire_decided_q.soft_q;
    retire.flags         = retire_state_q.pend_flags;
    retire.sat_count     = retire_sat_count_q;
    retire.window_end    = retire_window_end_q;
    retire.window_pwr    = retire_window_pwr_q;
    retire.window_flags  = retire_window_flags_q;
    retire.declare       = retire_declare_q;
  end

  always_comb begin
    capture_wr         = '0;
    capture_wr.valid   = capture_valid_q;
    capture_wr.channel = capture_channel_q;
    capture_wr.epoch   = capture_epoch_q;
    capture_wr.word    = capture_index_q;
    capture_wr.last    = capture_last_q;
    capture_wr.data    = capture_data_q;
  end

  // Only the header and state fields of the carrier are used here
  logic unused_inputs;
  assign unused_inputs = ^{cfg.chan, cfg.stat, slot.fresh, slot.ctl.init, slot.ctl.commit,
                           slot.ctl.cfg.rate, slot.ctl.cfg.ref_tap, slot.ctl.cfg.auto_reacq,
                           slot.state.pend_err, slot.state.pend_flags, slot.state.pend_mu,
                           slot.state.pend_leak, filter_rsp.valid};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [RETIRE_LATENCY:1] slot_history;
  logic [       LEVEL_W:0] decided_levels;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history <= '0;
    end else begin
      slot_history <= {slot_history[RETIRE_LATENCY-1:1], slot.valid};
    end
  end

  // Codes above 256-QAM are sliced as 16-QAM
  always_comb begin
    decided_levels = QAM_LEVELS[QAM16];
    for (int unsigned code = 0; code < $size(QAM_LEVELS); code++) begin
      if (header_read[READ_DETECT].qam == qam_e'(code)) begin
        decided_levels = QAM_LEVELS[code];
      end
    end
  end

  if (SLOT_CYCLES < 2 || SLOT_CYCLES > RETIRE_LATENCY) begin : g_spacing_check
    $error("sal_carrier: slot spacing %0d outside the slot history", SLOT_CYCLES);
  end

  slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> slot_history[SLOT_CYCLES-1:1] == '0);

  retire_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> ##RETIRE_LATENCY retire.valid);

  retire_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid |-> slot_history[RETIRE_LATENCY]);

  filter_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> ##FILTER_LATENCY filter_rsp.valid);

  filter_from_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   filter_rsp.valid |-> slot_history[FILTER_LATENCY]);

  eps_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[UPDATE_STAGE] |-> eps >= -EPS_LIMIT && eps <= EPS_LIMIT);

  level_i_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[DETECT_STAGE] |-> (LEVEL_W + 1)'(decided.level_i) < decided_levels);

  level_q_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[DETECT_STAGE] |-> (LEVEL_W + 1)'(decided.level_q) < decided_levels);

  // The search's seed must be in the table, and current, when the seed symbol
  // reads it
  seed_in_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[UPDATE_STAGE] && update_header.seed_symbol
                   |-> seed_entry.valid && seed_entry.epoch == update_header.epoch);

  // The 10-bit epoch of seed_in_time meets a stale entry again after 1,024
  // initializations. The checks below follow every channel's epoch in 32
  // bits, from the steps of its slots, and give the table entry the wide
  // epoch of the request it answers at each write that seed_written marks.
  // The strobe is followed rather than the entry's value, because a new
  // entry can equal the one it replaces.
  localparam int unsigned WIDE_EPOCH_W = 32;

  typedef logic [WIDE_EPOCH_W-1:0] wide_epoch_t;

  // Latest wide epoch with the given low bits, at or below the reference
  function automatic wide_epoch_t widen_epoch(input wide_epoch_t reference, input epoch_t epoch);
    return reference - WIDE_EPOCH_W'(epoch_t'(reference[EPOCH_W-1:0] - epoch));
  endfunction

  wide_epoch_t [NUM_CHANNELS-1:0] wide_epoch_q;
  logic        [NUM_CHANNELS-1:0] epoch_seen_q;
  wide_epoch_t [NUM_CHANNELS-1:0] request_epoch;
  wide_epoch_t [NUM_CHANNELS-1:0] request_epoch_q;
  logic        [NUM_CHANNELS-1:0] request_made;
  logic        [NUM_CHANNELS-1:0] request_made_q;
  wide_epoch_t [NUM_CHANNELS-1:0] entry_epoch;
  wide_epoch_t [NUM_CHANNELS-1:0] entry_epoch_q;
  logic        [NUM_CHANNELS-1:0] entry_known;
  logic        [NUM_CHANNELS-1:0] entry_known_q;
  wide_epoch_t                    slot_wide_epoch;
  wide_epoch_t                    update_wide_epoch;

  assign slot_wide_epoch = epoch_seen_q[slot.channel] ? widen_epoch(
      wide_epoch_q[slot.channel], slot.epoch - 1'b1
  ) + 1'b1 : WIDE_EPOCH_W'(slot.epoch);
  assign update_wide_epoch = widen_epoch(wide_epoch_q[update_header.channel], update_header.epoch);

  // The request's slot is the channel's latest, so its epoch is read
  // against the channel's wide epoch. A written entry answers the latest
  // request when its epoch matches, and no other.
  always_comb begin
    request_epoch = request_epoch_q;
    request_made  = request_made_q;
    if (capture_wr.valid && capture_wr.last) begin
      request_epoch[capture_wr.channel] =
          widen_epoch(wide_epoch_q[capture_wr.channel], capture_wr.epoch);
      request_made[capture_wr.channel] = 1'b1;
    end

    entry_epoch = entry_epoch_q;
    entry_known = entry_known_q;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (seed_written[channel]) begin
        entry_epoch[channel] = request_epoch[channel];
        entry_known[channel] = seed_table[channel].valid && request_made[channel]
            && seed_table[channel].epoch == request_epoch[channel][EPOCH_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wide_epoch_q    <= '0;
      epoch_seen_q    <= '0;
      request_epoch_q <= '0;
      request_made_q  <= '0;
      entry_epoch_q   <= '0;
      entry_known_q   <= '0;
    end else begin
      if (slot.valid) begin
        wide_epoch_q[slot.channel] <= slot_wide_epoch;
        epoch_seen_q[slot.channel] <= 1'b1;
      end
      request_epoch_q <= request_epoch;
      request_made_q  <= request_made;
      entry_epoch_q   <= entry_epoch;
      entry_known_q   <= entry_known;
    end
  end

  epoch_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid && epoch_seen_q[slot.channel]
                   |-> slot_wide_epoch - wide_epoch_q[slot.channel] <= WIDE_EPOCH_W'(1));

  seed_current_beyond_wrap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[UPDATE_STAGE] && update_header.seed_symbol
                   |-> entry_known[update_header.channel]
                   && entry_epoch[update_header.channel] == update_wide_epoch);

  capture_with_retire :
  assert property (@(posedge clk) disable iff (!rst_n) capture_wr.valid |-> retire.valid);

  // Initialization clears the loop, and only the symbol at A_SEED of a
  // searching mode reads the seed
  localparam int unsigned SEED_AGE_OFFSET = SEARCH_SYMBOLS - 1 + SEED_LATENCY;

  initial_loop_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid && slot.ctl.init != INIT_NONE
                   |-> slot.state.theta == '0 && slot.state.integ == '0);

  seed_symbol_at_seed_age :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid
                   |-> header_in.seed_symbol == (cfg.glb.search_en
                       && (slot_mode == LOOP_AUTO || slot_mode == LOOP_AUTO_GAIN1)
                       && 32'(slot.state.age) == 32'(cfg.glb.search_start) + SEED_AGE_OFFSET));

  // Lock detector output against the state at slot start. The lock seed is
  // the window's eps sum times four.
  localparam int unsigned EPS_SUM_W = $bits(slot.state.eps_sum);
  localparam int unsigned LOCK_SEED_SHIFT = 2;
  localparam int unsigned DETECTOR_SHIFT = PHASE_W - ANGLE_W;

  // The checks read only some fields of the starting state
  // verilator lint_off UNUSEDSIGNAL
  chan_state_t               check_start;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [ANGLE_W-1:0] eps_1_q;
  logic signed [ANGLE_W-1:0] eps_2_q;
  logic                      check_seed_current_q;
  bin_t                      check_seed_bin_q;
  logic signed [PHASE_W-1:0] detector_phase;
  logic signed [PHASE_W-1:0] integral_step;
  logic        [PHASE_W-1:0] integ_expected;
  logic        [PHASE_W-1:0] theta_expected;
  logic        [PHASE_W-1:0] search_seed_expected;
  logic        [PHASE_W-1:0] lock_seed_expected;
  logic                      check_held;
  logic                      check_seed_taken;
  logic                      check_seed_applied;
  logic                      check_tracking_set;
  logic                      check_window_add;
  logic        [  AGE_W-1:0] age_expected;

  always_ff @(posedge clk) begin
    eps_1_q              <= eps;
    eps_2_q              <= eps_1_q;
    check_seed_current_q <= seed_current_q;
    check_seed_bin_q     <= seed_bin_q;
  end

  assign check_start = retire_header.state;
  assign detector_phase = PHASE_W'(eps_2_q) <<< DETECTOR_SHIFT;
  assign integral_step = detector_phase >>> retire_header.loop_ki;
  assign integ_expected = check_start.integ + integral_step;
  assign theta_expected = retire_header.pi_mode
      ? check_start.theta + PHASE_W'(detector_phase >>> retire_header.loop_kp) + integ_expected
      : check_start.theta + detector_phase + (retire_header.increment ? check_start.integ : '0);
  assign search_seed_expected = PHASE_W'(check_seed_bin_q) <<< SEED_SHIFT;
  assign lock_seed_expected = PHASE_W'(EPS_SUM_W'(check_start.eps_sum + eps_2_q)) <<< LOCK_SEED_SHIFT;
  assign check_held = check_start.age < cfg.glb.eq_hold;
  assign check_seed_taken = retire_header.seed_symbol && check_seed_current_q;
  assign check_seed_applied = check_seed_taken && !check_start.locked;
  assign check_tracking_set = next_state.tracking && !check_start.tracking;
  assign check_window_add = retire_header.loop_mode == LOOP_AUTO_GAIN1 && !check_start.tracking
                          && (&check_start.win_count[SHORT_WINDOW_W-1:0]) && !declare
                          && !check_seed_applied;
  assign age_expected = (&check_start.age) ? check_start.age : check_start.age + 1'b1;

  // Only EQ_HOLD holds the equalizer, searching or not
  hold_clears_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_held
                   |-> next_state.pend_flags == '0 && next_state.pend_err == '0);

  tracking_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_start.tracking && !declare
                   |-> next_state.tracking);

  tracking_restored_by_declaration :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && declare
                   |-> next_state.tracking == (retire_header.loop_mode == LOOP_TRK));

  tracking_set_by_automatic_lock :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_tracking_set
                   |-> next_state.locked && !check_start.locked
                   && (retire_header.loop_mode == LOOP_AUTO
                       || retire_header.loop_mode == LOOP_AUTO_GAIN1));

  // The loop runs on every symbol, searching or not, and the seed leaves
  // its phase alone
  loop_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] |-> next_state.theta == theta_expected);

  pi_loop_keeps_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && retire_header.pi_mode && !check_seed_applied
                   |-> next_state.integ == integ_expected);

  gain_one_keeps_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && !retire_header.pi_mode && !check_seed_applied
                   && !check_window_add
                   |-> next_state.integ == check_start.integ);

  // A gain-one window end in AUTO_GAIN1, lock included, adds the window mean
  gain_one_window_adds_mean :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_window_add
                   |-> next_state.integ == check_start.integ + lock_seed_expected);

  seed_replaces_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_seed_applied
                   |-> next_state.integ == search_seed_expected);

  seed_marks_unlocked_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_seed_taken
                   |-> next_state.seed_bin == check_seed_bin_q
                   && next_state.seeded == (check_start.seeded || !check_start.locked));

  // A locked channel keeps the integrator its loop produced
  seed_skips_locked_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && check_seed_taken && check_start.locked
                   |-> next_state.integ == (retire_header.pi_mode ? integ_expected
                                                                  : check_start.integ));

  seed_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && !check_seed_taken
                   |-> next_state.seeded == check_start.seeded
                   && next_state.seed_bin == check_start.seed_bin);

  // The lock detector runs on every symbol, searching or not
  lock_detector_counts_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE]
                   |-> next_state.win_count == check_start.win_count + 1'b1
                   && window_end == (&check_start.win_count));

  capture_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && !retire_header.capturing
                   |-> !capture_done && capture_sum == check_start.cap_sum
                   && capture_pending == check_start.cap_word);

  age_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] |-> next_state.age == age_expected);

  history_shifts_at_window_end :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE]
                   |-> next_state.pwr_hist == (window_end
                       ? {check_start.pwr_hist[PWR_HIST_DEPTH-2:0], window_pwr}
                       : check_start.pwr_hist));

  // Trial sums against the state at slot start and the symbol's trial powers
  localparam int unsigned TRIAL_SUM_W = $bits(check_start.trial_pos64);

  logic [          2:1][POWER_W-1:0] check_trial_pos_q;
  logic [          2:1][POWER_W-1:0] check_trial_neg_q;
  logic                              check_window_short;
  logic [TRIAL_SUM_W:0]              trial_pos_expected;
  logic [TRIAL_SUM_W:0]              trial_neg_expected;

  always_ff @(posedge clk) begin
    check_trial_pos_q <= {check_trial_pos_q[1], trial_power_pos_q[TRIAL_HOLD]};
    check_trial_neg_q <= {check_trial_neg_q[1], trial_power_neg_q[TRIAL_HOLD]};
  end

  assign check_window_short = &check_start.win_count[SHORT_WINDOW_W-1:0];
  assign trial_pos_expected = (TRIAL_SUM_W + 1)'(check_start.trial_pos64)
                              + (TRIAL_SUM_W + 1)'(check_trial_pos_q[2]);
  assign trial_neg_expected = (TRIAL_SUM_W + 1)'(check_start.trial_neg64)
                              + (TRIAL_SUM_W + 1)'(check_trial_neg_q[2]);

  trial_sums_accumulate :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && !check_window_short
                   |-> (TRIAL_SUM_W + 1)'(next_state.trial_pos64) == trial_pos_expected
                   && (TRIAL_SUM_W + 1)'(next_state.trial_neg64) == trial_neg_expected);

  declare_clears_trial_run :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_valid[RETIRE_STAGE] && declare |-> next_state.trial_run == '0);
`endif

endmodule
