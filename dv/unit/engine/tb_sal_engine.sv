// ============================================================================
// tb_sal_engine.sv: equalizer and carrier against the channel model
// ============================================================================

module tb_sal_engine;

  import sal_pkg::*;
  import sal_model_pkg::*;

  localparam int unsigned DRAIN_CYCLES = 60;

  // Traffic phases: slots, percent of slots filled, channels used, percent of
  // commits with a small step size, per-mille of picks with a requested
  // initialization, threshold style (-1 random, see random_thresholds)
  localparam int unsigned PHASES = 10;
  localparam int unsigned PHASE_SLOTS[PHASES] = '{
      16000,
      11000,
      16000,
      12000,
      11000,
      16000,
      6000,
      9500,
      8000,
      22000
  };
  localparam int unsigned PHASE_FILL[PHASES] = '{100, 100, 100, 40, 100, 90, 100, 100, 100, 100};
  localparam int unsigned PHASE_CHANNELS[PHASES] = '{16, 1, 16, 16, 2, 16, 16, 8, 8, 8};
  localparam int unsigned PHASE_SMALL_MU[PHASES] = '{10, 0, 40, 10, 10, 5, 0, 0, 0, 0};
  localparam int unsigned PHASE_INIT[PHASES] = '{2, 0, 4, 0, 1, 3, 0, 0, 0, 0};
  localparam int PHASE_THRESHOLDS[PHASES] = '{-1, 1, 0, -1, 1, 3, 5, 6, 7, 8};
  localparam int GRID_THRESHOLDS = 6;
  localparam int ROTATED_THRESHOLDS = 7;
  localparam int SEARCH_THRESHOLDS = 8;
  localparam int unsigned SEARCH_START_MAX = 40;
  localparam int unsigned SEED_DISTANCE = SEARCH_SYMBOLS - 1 + SEED_LATENCY;
  localparam int unsigned WORD_SYMBOLS = SEARCH_D * CAPTURE_PER_WORD;
  localparam real QUARTER_TURN = 3.14159265358979 / 2.0;
  localparam real TRIAL_ANGLE = 3.14159265358979 / 10.0;
  localparam int unsigned TOTAL_SLOTS = PHASE_SLOTS.sum();
  localparam int unsigned WATCHDOG_CYCLES = TOTAL_SLOTS * SLOT_CYCLES + PHASES * DRAIN_CYCLES
      + 1000;
  localparam int unsigned TURNAROUND = 33;
  localparam int unsigned REREAD_GAP = TURNAROUND - PREFETCH_CYCLES;
  localparam int unsigned MAX_ERRORS = 10;

  logic                           clk;
  logic                           rst_n;
  sal_cfg_t                       cfg;
  slot_t                          slot;
  row_rd_t                        row_rd;
  row_wb_t                        row_wb;
  filter_rsp_t                    filter_rsp;
  retire_t                        retire;
  seed_entry_t [NUM_CHANNELS-1:0] seed_table;
  logic        [NUM_CHANNELS-1:0] seed_written;
  capture_wr_t                    capture_wr;

  sal_equalizer #(
      .slot_t  (slot_t),
      .row_rd_t(row_rd_t),
      .row_wb_t(row_wb_t),
      .rsp_t   (filter_rsp_t)
  ) u_equalizer (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .row_rd    (row_rd),
      .row_wb    (row_wb),
      .filter_rsp(filter_rsp)
  );

  sal_carrier #(
      .slot_t      (slot_t),
      .rsp_t       (filter_rsp_t),
      .retire_t    (retire_t),
      .capture_wr_t(capture_wr_t),
      .seed_entry_t(seed_entry_t)
  ) u_carrier (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .slot        (slot),
      .filter_rsp  (filter_rsp),
      .seed_table  (seed_table),
      .seed_written(seed_written),
      .retire      (retire),
      .capture_wr  (capture_wr)
  );

  // ==========================================================================
  // Clock, watchdog and reset
  // ==========================================================================
  `include "sal_unit_clock.svh"

  // ==========================================================================
  // One symbol in flight
  // ==========================================================================
  // The linter does not follow class members written through handles.
  // verilator lint_off DECLFILENAME
  // verilator lint_off UNUSEDSIGNAL
  // verilator lint_off UNDRIVEN
  class slot_record;
    chan_t           channel;
    int unsigned     index;
    int unsigned     pick;
    slot_t           header;
    ctx_row_t        rows         [NUM_ROWS];
    sal_eng_result_t result;
    ctx_row_t        expected_rows[NUM_ROWS];
    bit              row_written  [NUM_ROWS];
    int unsigned     first_write;
    int unsigned     writes;

    function int unsigned start();
      return pick + PREFETCH_CYCLES;
    endfunction
  endclass
  // verilator lint_on UNDRIVEN
  // verilator lint_on UNUSEDSIGNAL
  // verilator lint_on DECLFILENAME

  // ==========================================================================
  // Context manager stand-in: context copy, state copy and requests
  // ==========================================================================
  ctx_row_t        context_ram      [NUM_CHANNELS] [NUM_ROWS];
  chan_state_t     state_array      [NUM_CHANNELS];
  chan_cfg_t       active_cfg       [NUM_CHANNELS];
  gen_t            generation       [NUM_CHANNELS];
  init_e           init_due         [NUM_CHANNELS];
  bit              in_flight        [NUM_CHANNELS];
  int unsigned     last_pick        [NUM_CHANNELS];
  bit              picked_before    [NUM_CHANNELS];
  int unsigned     symbol_index     [NUM_CHANNELS];
  sal_engine_model model            [NUM_CHANNELS];
  epoch_t          search_epoch     [NUM_CHANNELS];
  search_capture_t captured         [NUM_CHANNELS];
  slot_record      flight           [           $];
  slot_record      write_queue      [           $];
  global_cfg_t     glb;

  // Search start, static for the run
  int unsigned     search_start;

  // Source shape per channel
  string           style            [NUM_CHANNELS];
  real             rotation         [NUM_CHANNELS];
  real             phase_angle      [NUM_CHANNELS];
  real             scale            [NUM_CHANNELS];
  real             noise            [NUM_CHANNELS];

  // Phase settings
  int unsigned     fill_percent;
  int unsigned     channel_limit;
  int unsigned     small_mu_percent;
  int unsigned     init_permille;
  bit              grid_phase;
  bit              fixed_phase;
  chan_cfg_t       grid_cfg         [NUM_CHANNELS];
  bit              grid_commit      [NUM_CHANNELS];

  // Statistics
  int unsigned     errors;
  int unsigned     wb_latency;
  bit              wb_latency_known;
  int unsigned     hits             [string];

  function automatic void fail_case(input string message);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
  endfunction

  function automatic real gaussian();
    real sum;
    sum = 0.0;
    for (int k = 0; k < 12; k++) begin
      sum += real'($urandom_range(65535)) / 65536.0;
    end
    return sum - 6.0;
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ==========================================================================
  // Random configuration and stimulus
  // ==========================================================================
  // Styles: 0 locks easily and never unlocks, 1 and 2 declare often, 3 has
  // the reset values, 4 is random, 5 puts every threshold at zero so that
  // constant inputs meet the comparisons at equality, 6 leaves the plateau
  // rule as the only way to declare and keeps a channel with eps noise from
  // locking, 7 sets LOCK_PWR where a constellation turned by 18 degrees
  // passes on a trial grid and fails on the normal one, 8 lets a clean
  // channel lock and keeps a noisy one from locking. Every style keeps the
  // search enabled from the run's start age. The equalizer hold
  // stays short where the rules must act within a phase of about a thousand
  // symbols per channel.
  function automatic global_cfg_t random_thresholds(input int kind);
    global_cfg_t value;
    value = glb;
    case (kind < 0 ? int'($urandom_range(
        4
    )) : kind)
      0: begin
        value.lock_var = 24'($urandom_range(24'hFFFFFF, 65536));
        value.unlock_var = '1;
        value.lock_pwr = 28'($urandom_range(28'hFFFFFFF, 1 << 20));
        value.unlock_pwr = '1;
        value.plateau_shift = 4'($urandom_range(15));
        value.sat_limit = '1;
        value.acq_timeout = 8'($urandom_range(255, 8));
        value.eq_hold = AID_COUNT_W'($urandom_range(300));
        value.plateau_arm = PLATEAU_ARM_W'($urandom_range(1023));
        value.plateau_horizon = 3'($urandom());
      end
      1, 2: begin
        value.lock_var = 24'($urandom());
        value.unlock_var = 26'($urandom_range(4095));
        value.lock_pwr = 28'($urandom());
        value.unlock_pwr = 30'($urandom_range(16383));
        value.plateau_shift = 4'($urandom_range(15));
        value.sat_limit = 16'($urandom_range(199));
        value.acq_timeout = 8'($urandom_range(3));
        value.eq_hold = chance(50) ? '0 : AID_COUNT_W'($urandom_range(40));
        value.plateau_arm = chance(50) ? '0 : PLATEAU_ARM_W'($urandom_range(600));
        value.plateau_horizon = 3'($urandom_range(7, 1));
      end
      8: begin
        value.lock_var = 24'(1 << 12);
        value.unlock_var = '1;
        value.lock_pwr = 28'(1 << 16);
        value.unlock_pwr = '1;
        value.sat_limit = '1;
        value.acq_timeout = '1;
        value.eq_hold = AID_COUNT_W'($urandom_range(300));
        value.plateau_horizon = '0;
      end
      7: begin
        value.lock_var = '0;
        value.unlock_var = '1;
        value.lock_pwr = 28'($urandom_range(1 << 17));
        value.unlock_pwr = '1;
        value.sat_limit = '1;
        value.acq_timeout = '1;
        value.eq_hold = '0;
        value.plateau_arm = '0;
        value.plateau_horizon = '0;
      end
      6: begin
        value.lock_var = '0;
        value.unlock_var = '1;
        value.lock_pwr = 28'($urandom());
        value.unlock_pwr = '1;
        value.plateau_shift = 4'($urandom_range(15));
        value.sat_limit = '1;
        value.acq_timeout = '1;
        value.eq_hold = '0;
        value.plateau_arm = '0;
        value.plateau_horizon = 3'd1;
      end
      5: begin
        value.lock_var = '0;
        value.unlock_var = '0;
        value.lock_pwr = '0;
        value.unlock_pwr = '0;
        value.plateau_shift = '0;
        value.sat_limit = '0;
        value.acq_timeout = '0;
        value.eq_hold = '0;
        value.plateau_arm = '0;
        value.plateau_horizon = 3'd1;
      end
      3: begin
        value = model_reset_global();
      end
      default: begin
        value.lock_var = 24'($urandom());
        value.unlock_var = 26'($urandom());
        value.lock_pwr = 28'($urandom());
        value.unlock_pwr = 30'($urandom());
        value.plateau_shift = 4'($urandom());
        value.sat_limit = 16'($urandom());
        value.acq_timeout = 8'($urandom());
        value.eq_hold = AID_COUNT_W'($urandom());
        value.plateau_arm = PLATEAU_ARM_W'($urandom());
        value.plateau_horizon = 3'($urandom());
      end
    endcase
    value.search_en = 1'b1;
    value.search_start = SEARCH_START_W'(search_start);
    return value;
  endfunction

  function automatic chan_cfg_t random_cfg();
    chan_cfg_t value;
    value = chan_cfg_t'({$urandom(), $urandom()});
    value.qam = qam_e'($urandom_range(4));
    value.mu_acq = 5'($urandom_range(20, 8));
    value.mu_trk = 5'($urandom_range(22, 8));
    if (chance(small_mu_percent)) begin
      value.mu_acq = 5'($urandom_range(3));
      value.mu_trk = 5'($urandom_range(3));
    end else if (chance(10)) begin
      value.mu_acq = 5'($urandom_range(31, 20));
      value.mu_trk = 5'($urandom_range(31, 20));
    end
    value.leak = chance(75) ? 4'd0 : 4'($urandom_range(15, 1));
    value.ref_tap = TAP_IDX_W'($urandom_range(NUM_TAPS - 1));
    value.loop_mode = loop_mode_e'($urandom_range(3));
    value.loop_kp = 4'($urandom_range(15));
    value.loop_ki = 5'($urandom_range(31));
    value.acq_kp = 4'($urandom_range(15));
    value.acq_ki = 5'($urandom_range(31));
    value.auto_reacq = 1'($urandom_range(1));
    return value;
  endfunction

  function automatic void restyle(input chan_t channel);
    case ($urandom_range(
        6
    ))
      0, 1, 2: style[channel] = "clean";
      3: style[channel] = "noisy";
      4: style[channel] = "random";
      5: style[channel] = "big";
      default: style[channel] = "zero";
    endcase
    case ($urandom_range(
        2
    ))
      0: rotation[channel] = 0.0;
      1: rotation[channel] = (real'($urandom_range(1000)) - 500.0) / 10000.0;
      default: rotation[channel] = (real'($urandom_range(1000)) - 500.0) / 1666.0;
    endcase
    scale[channel] = 0.7 + real'($urandom_range(600)) / 1000.0;
    case ($urandom_range(
        3
    ))
      0: noise[channel] = 0.0;
      1: noise[channel] = 2.0;
      2: noise[channel] = 10.0;
      default: noise[channel] = 40.0;
    endcase
  endfunction

  function automatic logic signed [T2_W-1:0] clip12(input real value);
    if (value > 2047.0) begin
      return T2_W'(2047);
    end
    if (value < -2048.0) begin
      return T2_W'(-2048);
    end
    return T2_W'($rtoi(value));
  endfunction

  // Constellation points at the equalizer input, where unity taps give Z = 16 x
  function automatic t2_t source_sample(input chan_t channel, input int level_i, input int level_q,
                                        input qam_e qam);
    real unit;
    real sigma;
    real point_i;
    real point_q;
    t2_t sample;
    case (style[channel])
      "random": return t2_t'($urandom());
      "big": begin
        sample.i = chance(50) ? T2_W'($urandom()) : (chance(50) ? T2_W'(2047) : T2_W'(-2048));
        sample.q = chance(50) ? T2_W'($urandom()) : (chance(50) ? T2_W'(2047) : T2_W'(-2048));
        return sample;
      end
      "zero":   return '0;
      default: begin
      end
    endcase
    unit = real'(QAM_G[int'(qam)]) / 16.0 * scale[channel];
    sigma = noise[channel] * (style[channel] == "noisy" ? 6.0 : 1.0);
    point_i = unit * real'(level_i);
    point_q = unit * real'(level_q);
    sample.i = clip12(
        point_i * $cos(
            phase_angle[channel]
        ) - point_q * $sin(
            phase_angle[channel]) + sigma * gaussian()
    );
    sample.q = clip12(
        point_q * $cos(
            phase_angle[channel]
        ) + point_i * $sin(
            phase_angle[channel]) + sigma * gaussian()
    );
    return sample;
  endfunction

  // Grid style: inner points at the nearest sample to v G / 16, so that the
  // decision error stays well below the 32 units that would make q nonzero
  function automatic t2_pair_t grid_pair(input qam_e qam);
    int       grid;
    int       level_i;
    int       level_q;
    t2_pair_t pair;
    grid = int'(QAM_G[int'(qam)]);
    level_i = chance(50) ? 1 : -1;
    level_q = chance(50) ? 1 : -1;
    pair.newer.i = T2_W'((level_i * grid + 8) >>> 4);
    pair.newer.q = T2_W'((level_q * grid + 8) >>> 4);
    pair.older = pair.newer;
    return pair;
  endfunction

  function automatic t2_pair_t source_pair(input chan_t channel, input qam_e qam);
    int       levels;
    int       corner;
    int       level_i;
    int       level_q;
    t2_pair_t pair;
    if (style[channel] == "grid") begin
      return grid_pair(qam);
    end
    levels = int'(QAM_L[int'(qam)]);
    corner = int'(QAM_CORNER[int'(qam)]);
    do begin
      level_i = 2 * int'($urandom_range(levels - 1)) - levels + 1;
      level_q = 2 * int'($urandom_range(levels - 1)) - levels + 1;
    end while (corner != 0 && (level_i >= corner || -level_i >= corner) &&
               (level_q >= corner || -level_q >= corner));
    phase_angle[channel] += rotation[channel];
    pair.older = source_sample(channel, level_i, level_q, qam);
    pair.newer = source_sample(channel, level_i, level_q, qam);
    return pair;
  endfunction

  // ==========================================================================
  // Pick, prefetch and initialization
  // ==========================================================================
  function automatic chan_state_t initial_state(input loop_mode_e mode);
    chan_state_t value;
    value = '0;
    value.pwr_hist = '1;
    value.tracking = mode == LOOP_TRK;
    return value;
  endfunction

  // Row r as the context manager presents it, with the initial taps and, for
  // a full initialization, a zero delay line substituted
  function automatic ctx_row_t read_row(input slot_record record, input int unsigned r);
    ctx_row_t data;
    data = context_ram[record.channel][r];
    if (record.header.ctl.init != INIT_NONE) begin
      for (int k = 0; k < ROW_TAPS; k++) begin
        data.taps[k] = '0;
        if (ROW_TAPS * r + k == int'(record.header.ctl.cfg.ref_tap)) begin
          data.taps[k].i = TAP_W'(TAP_UNITY);
        end
        if (record.header.ctl.init == INIT_FULL) begin
          data.delay[k] = '0;
        end
      end
    end
    return data;
  endfunction

  task automatic pick_channel(input chan_t channel);
    slot_record  record;
    chan_cfg_t   cfg_next;
    chan_state_t prior;
    bit          commit;

    // Requests sampled at the pick
    if (fixed_phase) begin
      commit = grid_commit[channel];
      cfg_next = commit ? grid_cfg[channel] : active_cfg[channel];
      grid_commit[channel] = 1'b0;
    end else begin
      commit   = chance(2);
      cfg_next = commit ? random_cfg() : active_cfg[channel];
      // Most commits keep the mode and constellation, so that windows complete
      if (commit && chance(96)) begin
        cfg_next.loop_mode = active_cfg[channel].loop_mode;
        cfg_next.qam       = active_cfg[channel].qam;
      end
    end
    if ($urandom_range(999) < init_permille) begin
      init_due[channel]   = INIT_FULL;
      generation[channel] = generation[channel] + 1'b1;
    end else if ($urandom_range(999) < init_permille && init_due[channel] == INIT_NONE) begin
      init_due[channel] = INIT_REACQ;
    end
    // A committed change of loop mode or constellation reacquires
    if (commit && init_due[channel] == INIT_NONE
        && (cfg_next.loop_mode != active_cfg[channel].loop_mode
            || cfg_next.qam != active_cfg[channel].qam)) begin
      init_due[channel] = INIT_REACQ;
      hits["mode change reacquire"]++;
    end
    if (chance(1) && !fixed_phase) begin
      restyle(channel);
    end

    // Every applied initialization starts a new search epoch
    if (init_due[channel] != INIT_NONE) begin
      search_epoch[channel] = search_epoch[channel] + 1'b1;
    end

    record = new();
    record.channel = channel;
    record.index = symbol_index[channel];
    record.pick = cycle;
    record.header.valid = 1'b1;
    record.header.channel = channel;
    record.header.epoch = search_epoch[channel];
    record.header.ctl.gen = generation[channel];
    record.header.ctl.init = init_due[channel];
    record.header.ctl.commit = commit;
    record.header.ctl.cfg = cfg_next;
    record.header.state = (init_due[channel] == INIT_NONE) ? state_array[channel] :
        initial_state(cfg_next.loop_mode);
    record.header.fresh = source_pair(channel, cfg_next.qam);

    // Expected symbol
    model[channel].set_cfg(cfg_next);
    if (init_due[channel] != INIT_NONE) begin
      model[channel].init(init_due[channel], int'(cfg_next.ref_tap));
    end
    prior = model[channel].st;
    record.result =
        model[channel].symbol(record.header.fresh.older, record.header.fresh.newer, glb);
    if (grid_phase) begin
      note_plateau(record.result, prior);
    end
    record.result.init = init_due[channel];
    for (int r = 0; r < NUM_ROWS; r++) begin
      record.expected_rows[r] = model[channel].row(r);
    end

    // Control applies the pick at the end of the pick cycle
    if (picked_before[channel] && cycle == last_pick[channel] + TURNAROUND) begin
      hits["back to back"]++;
    end
    active_cfg[channel] = cfg_next;
    init_due[channel] = INIT_NONE;
    in_flight[channel] = 1'b1;
    last_pick[channel] = cycle;
    picked_before[channel] = 1'b1;
    symbol_index[channel]++;
    flight.push_back(record);
    write_queue.push_back(record);
    note_cover(record);
  endtask

  // The plateau rule's horizon and arming, as the algorithm states them
  function automatic int horizon();
    return (glb.plateau_horizon > 3'(PWR_HIST_DEPTH)) ? PWR_HIST_DEPTH : int'(glb.plateau_horizon);
  endfunction

  function automatic bit plateau_armed(input logic [7:0] acq_windows);
    int window;
    window = int'(acq_windows);
    return horizon() > 0 && window >= horizon()
        && (window - horizon()) * 256 >= int'(glb.eq_hold) + int'(glb.plateau_arm);
  endfunction

  // A declaration that only the equality case of the plateau rule produces:
  // the window is bad at equality, the run of bad windows reaches two, and
  // neither the saturation limit nor the timeout declares
  // verilator lint_off UNUSEDSIGNAL
  function automatic void note_plateau(input sal_eng_result_t result, input chan_state_t prior);
    longint reference;
    longint limit;
    longint saturation;
    bit     armed;
    bit     quiet;
    if (!result.window_end) begin
      return;
    end
    hits["grid window"]++;
    if (result.window_pwr == 0) hits["grid zero window"]++;
    reference = longint'(prior.pwr_hist[horizon()-1]);
    limit = reference - (reference >> glb.plateau_shift);
    saturation = longint'(prior.sat_sum) + longint'(result.sat_count);
    armed = plateau_armed(prior.acq_windows);
    quiet = saturation <= longint'(glb.sat_limit)
        && longint'(prior.acq_windows) + 1 < longint'(glb.acq_timeout);
    if (result.declare && !prior.locked && prior.bad_run == 2'd1 && armed
        && longint'(result.window_pwr) == limit && quiet) begin
      hits["plateau equality"]++;
    end
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Search timing by the symbol's age at slot start, as the algorithm states it
  function automatic bit searching(input slot_record record);
    loop_mode_e mode;
    mode = record.header.ctl.cfg.loop_mode;
    return (mode == LOOP_AUTO || mode == LOOP_AUTO_GAIN1) && glb.search_en
        && int'(record.header.state.age) <= search_start + SEED_DISTANCE;
  endfunction

  function automatic bit seed_symbol(input slot_record record);
    return searching(record) && int'(record.header.state.age) == search_start + SEED_DISTANCE;
  endfunction

  // Capture position, or -1 outside the capture
  function automatic int capture_offset(input slot_record record);
    int offset;
    offset = int'(record.header.state.age) - int'(search_start);
    if (!searching(record) || offset < 0 || offset >= SEARCH_SYMBOLS) begin
      return -1;
    end
    return offset;
  endfunction

  function automatic void note_cover(input slot_record record);
    sal_eng_result_t             result;
    logic            [AGE_W-1:0] age;
    loop_mode_e                  mode;
    string                       name;
    bit                          unlocked;
    bit                          armed;
    bit                          lock_edge;
    result = record.result;
    age = record.header.state.age;
    mode = record.header.ctl.cfg.loop_mode;
    unlocked = !record.header.state.locked;
    armed = plateau_armed(record.header.state.acq_windows);
    lock_edge = result.state.locked && unlocked;
    name = $sformatf("qam %0d", record.header.ctl.cfg.qam);
    hits[name]++;
    name = $sformatf("mode %s", mode.name());
    hits[name]++;
    if (result.flags == 2'b00) hits["both flags clear"]++;
    if (result.sat_count != 0) hits["tap saturation"]++;
    if (result.sat_count > 8) hits["wide saturation"]++;
    if (result.theta_after < result.theta_before && result.eps > 0) hits["theta wrap up"]++;
    if (result.theta_after > result.theta_before && result.eps < 0) hits["theta wrap down"]++;
    if (result.init == INIT_FULL) hits["init full"]++;
    if (result.init == INIT_REACQ) hits["init reacquire"]++;
    if (result.declare) hits["declare"]++;
    if (result.declare && !result.window_end) hits["rotated-grid declare"]++;
    if (result.state.trial_run == 2'd1) hits["rotated-grid window"]++;
    if (result.window_end) hits["window end"]++;
    if (result.symbol.lock) hits["locked"]++;
    if (result.state.tracking && !record.header.state.tracking) hits["auto tracking"]++;
    if (record.header.ctl.commit) hits["commit"]++;
    if (age < glb.eq_hold) hits["equalizer hold"]++;
    if (glb.eq_hold != 0 && age == glb.eq_hold) hits["hold release"]++;
    if (age == '1) hits["age saturated"]++;
    if (result.window_end && unlocked && armed) hits["plateau armed"]++;
    if (result.window_end && unlocked && !armed) hits["plateau disarmed"]++;
    if (lock_edge && mode == LOOP_AUTO) hits["auto lock"]++;
    if (lock_edge && mode == LOOP_AUTO_GAIN1) hits["gain-one lock seed"]++;
    if (lock_edge && mode == LOOP_TRK) hits["tracking lock"]++;
    if (seed_symbol(record)) begin
      hits[unlocked?"seed unlocked" : "seed while locked"]++;
      if (lock_edge) hits["seed and lock"]++;
    end
    if (lock_edge && searching(record) && !seed_symbol(record)) hits["lock while searching"]++;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic string who(input slot_record record);
    return $sformatf("channel %0d symbol %0d", record.channel, record.index);
  endfunction

  function automatic void compare(input slot_record record, input string field,
                                  input logic [63:0] expected, input logic [63:0] got);
    if (expected !== got) begin
      fail_case($sformatf(
                "%s %s expected %0d got %0d", who(record), field, $signed(expected), $signed(got)));
    end
  endfunction

  task automatic check_filter(input slot_record record);
    compare(record, "filter_rsp.y.i", 64'(record.result.z.i), 64'(filter_rsp.y.i));
    compare(record, "filter_rsp.y.q", 64'(record.result.z.q), 64'(filter_rsp.y.q));
    compare(record, "filter_rsp.sat_count", 64'(record.result.sat_count),
            64'(filter_rsp.sat_count));
  endtask

  task automatic check_retire(input slot_record record);
    sal_eng_result_t expected;
    expected = record.result;
    compare(record, "retire.channel", 64'(record.channel), 64'(retire.channel));
    compare(record, "retire.gen", 64'(record.header.ctl.gen), 64'(retire.gen));
    compare(record, "symbol.hard_i", 64'(expected.symbol.hard_i), 64'(retire.symbol.hard_i));
    compare(record, "symbol.hard_q", 64'(expected.symbol.hard_q), 64'(retire.symbol.hard_q));
    compare(record, "symbol.soft_i", 64'(expected.symbol.soft_i), 64'(retire.symbol.soft_i));
    compare(record, "symbol.soft_q", 64'(expected.symbol.soft_q), 64'(retire.symbol.soft_q));
    compare(record, "symbol.lock", 64'(expected.symbol.lock), 64'(retire.symbol.lock));
    compare(record, "flags", 64'(expected.flags), 64'(retire.flags));
    compare(record, "sat_count", 64'(expected.sat_count), 64'(retire.sat_count));
    compare(record, "declare", 64'(expected.declare), 64'(retire.declare));
    compare(record, "window_end", 64'(expected.window_end), 64'(retire.window_end));
    if (expected.window_end) begin
      compare(record, "window_pwr", 64'(expected.window_pwr), 64'(retire.window_pwr));
      compare(record, "window_flags", 64'(expected.window_flags), 64'(retire.window_flags));
    end
    compare(record, "state.theta", 64'(expected.state.theta), 64'(retire.state.theta));
    compare(record, "state.integ", 64'(expected.state.integ), 64'(retire.state.integ));
    compare(record, "state.pend_err.i", 64'(expected.state.pend_err.i),
            64'(retire.state.pend_err.i));
    compare(record, "state.pend_err.q", 64'(expected.state.pend_err.q),
            64'(retire.state.pend_err.q));
    compare(record, "state.pend_flags", 64'(expected.state.pend_flags),
            64'(retire.state.pend_flags));
    compare(record, "state.pend_mu", 64'(expected.state.pend_mu), 64'(retire.state.pend_mu));
    compare(record, "state.pend_leak", 64'(expected.state.pend_leak), 64'(retire.state.pend_leak));
    compare(record, "state.locked", 64'(expected.state.locked), 64'(retire.state.locked));
    compare(record, "state.tracking", 64'(expected.state.tracking), 64'(retire.state.tracking));
    compare(record, "state.win_count", 64'(expected.state.win_count), 64'(retire.state.win_count));
    compare(record, "state.eps_sum", 64'(expected.state.eps_sum), 64'(retire.state.eps_sum));
    compare(record, "state.eps_sq_sum", 64'(expected.state.eps_sq_sum),
            64'(retire.state.eps_sq_sum));
    compare(record, "state.var_sum", 64'(expected.state.var_sum), 64'(retire.state.var_sum));
    compare(record, "state.pwr64", 64'(expected.state.pwr64), 64'(retire.state.pwr64));
    compare(record, "state.trial_pos64", 64'(expected.state.trial_pos64),
            64'(retire.state.trial_pos64));
    compare(record, "state.trial_neg64", 64'(expected.state.trial_neg64),
            64'(retire.state.trial_neg64));
    compare(record, "state.pwr256", 64'(expected.state.pwr256), 64'(retire.state.pwr256));
    for (int k = 0; k < PWR_HIST_DEPTH; k++) begin
      compare(record, $sformatf("state.pwr_hist[%0d]", k), 64'(expected.state.pwr_hist[k]),
              64'(retire.state.pwr_hist[k]));
    end
    compare(record, "state.age", 64'(expected.state.age), 64'(retire.state.age));
    compare(record, "state.sat_sum", 64'(expected.state.sat_sum), 64'(retire.state.sat_sum));
    compare(record, "state.flag_sum", 64'(expected.state.flag_sum), 64'(retire.state.flag_sum));
    compare(record, "state.lock_run", 64'(expected.state.lock_run), 64'(retire.state.lock_run));
    compare(record, "state.bad_run", 64'(expected.state.bad_run), 64'(retire.state.bad_run));
    compare(record, "state.trial_run", 64'(expected.state.trial_run), 64'(retire.state.trial_run));
    compare(record, "state.acq_windows", 64'(expected.state.acq_windows),
            64'(retire.state.acq_windows));
  endtask

  // A capture word comes with the retire of the symbol that ends it. Its
  // entries are kept per channel, and the word that ends the capture writes
  // the seed table with the peak of those entries.
  task automatic check_capture(input slot_record record);
    int              offset;
    int unsigned     word;
    int unsigned     entry;
    bit              expected_valid;
    bin_t            bin;
    // The peak's power is not checked here
    // verilator lint_off UNUSEDSIGNAL
    longint unsigned power;
    // verilator lint_on UNUSEDSIGNAL
    offset = capture_offset(record);
    expected_valid = offset >= 0 && offset % WORD_SYMBOLS == WORD_SYMBOLS - 1;
    if (capture_wr.valid !== expected_valid) begin
      fail_case($sformatf(
                "%s capture_wr.valid %b, expected %b", who(record), capture_wr.valid, expected_valid
                ));
      return;
    end
    if (!expected_valid) begin
      return;
    end
    word = offset / WORD_SYMBOLS;
    compare(record, "capture_wr.channel", 64'(record.channel), 64'(capture_wr.channel));
    compare(record, "capture_wr.epoch", 64'(record.header.epoch), 64'(capture_wr.epoch));
    compare(record, "capture_wr.word", 64'(word), 64'(capture_wr.word));
    compare(record, "capture_wr.last", 64'(word == CAPTURE_WORDS - 1), 64'(capture_wr.last));
    for (int j = 0; j < CAPTURE_PER_WORD; j++) begin
      entry = word * CAPTURE_PER_WORD + j;
      compare(record, $sformatf("capture entry %0d.i", entry),
              64'(model[record.channel].entries[entry].i), 64'(capture_wr.data[j].i));
      compare(record, $sformatf("capture entry %0d.q", entry),
              64'(model[record.channel].entries[entry].q), 64'(capture_wr.data[j].q));
      captured[record.channel][entry] = capture_wr.data[j];
    end
    hits[glb.search_ring?"capture ring weights" : "capture plain"]++;
    if (word == CAPTURE_WORDS - 1) begin
      bin = sal_search_model::peak(captured[record.channel], power);
      seed_table[record.channel] = '{valid: 1'b1, epoch: capture_wr.epoch, bin: bin};
      seed_written[record.channel] = 1'b1;
      hits["capture last"]++;
    end
  endtask

  // Row write-backs come in three consecutive cycles per slot, in slot order,
  // at a fixed latency, and land before the channel's rows can be read again.
  task automatic check_row_write();
    slot_record  record;
    int unsigned r;
    if (write_queue.size() == 0) begin
      fail_case("row_wb valid with no slot waiting for a write-back");
      return;
    end
    record = write_queue[0];
    r = int'(row_wb.row);
    if (row_wb.channel !== record.channel || r >= NUM_ROWS || record.row_written[r]) begin
      fail_case($sformatf(
                "%s row_wb channel %0d row %0d out of turn", who(record), row_wb.channel, row_wb.row
                ));
      return;
    end
    if (record.writes == 0) begin
      record.first_write = cycle;
      if (!wb_latency_known) begin
        wb_latency = cycle - record.start();
        wb_latency_known = 1'b1;
      end else if (cycle - record.start() != wb_latency) begin
        fail_case($sformatf(
                  "%s row_wb latency %0d, earlier slots %0d",
                  who(
                      record
                  ),
                  cycle - record.start(),
                  wb_latency
                  ));
      end
    end else if (cycle != record.first_write + record.writes) begin
      fail_case($sformatf("%s row_wb cycles not consecutive", who(record)));
    end
    if (cycle < record.start() + r || cycle >= record.start() + REREAD_GAP + r) begin
      fail_case($sformatf(
                "%s row %0d written at slot cycle %0d", who(record), r, cycle - record.start()));
    end
    for (int k = 0; k < ROW_TAPS; k++) begin
      compare(record, $sformatf("tap[%0d].i", ROW_TAPS * r + k),
              64'(record.expected_rows[r].taps[k].i), 64'(row_wb.data.taps[k].i));
      compare(record, $sformatf("tap[%0d].q", ROW_TAPS * r + k),
              64'(record.expected_rows[r].taps[k].q), 64'(row_wb.data.taps[k].q));
      compare(record, $sformatf("delay[%0d].i", ROW_TAPS * r + k),
              64'(record.expected_rows[r].delay[k].i), 64'(row_wb.data.delay[k].i));
      compare(record, $sformatf("delay[%0d].q", ROW_TAPS * r + k),
              64'(record.expected_rows[r].delay[k].q), 64'(row_wb.data.delay[k].q));
    end
    context_ram[record.channel][r] = row_wb.data;
    record.row_written[r] = 1'b1;
    record.writes++;
    if (record.writes == NUM_ROWS) begin
      void'(write_queue.pop_front());
    end
  endtask

  // ==========================================================================
  // One cycle, run in the low clock phase
  // ==========================================================================
  task automatic run_cycle(input bit allow_picks);
    chan_t                  candidates    [$];
    slot_record             header_record;
    slot_record             row_record;
    slot_record             filter_record;
    slot_record             retire_record;
    logic       [ROW_W-1:0] row_number;

    // A seed write strobe lasts one cycle
    seed_written = '0;

    // Active configuration as registered by Control
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cfg.chan[c] = active_cfg[c];
    end
    cfg.glb = glb;

    // Pick in phase-0 cycles, among channels neither in flight nor too recent
    if (allow_picks && cycle % SLOT_CYCLES == 0 && chance(fill_percent)) begin
      for (int c = 0; c < channel_limit; c++) begin
        if (!in_flight[c] && (!picked_before[c] || cycle >= last_pick[c] + TURNAROUND)) begin
          candidates.push_back(chan_t'(c));
        end
      end
      if (candidates.size() != 0) begin
        pick_channel(candidates[$urandom_range(candidates.size()-1)]);
      end
    end

    // Prefetch reads, then the slot header and rows of this cycle
    header_record = null;
    row_record = null;
    filter_record = null;
    retire_record = null;
    row_number = 0;
    foreach (flight[k]) begin
      if (cycle >= flight[k].pick && cycle < flight[k].pick + NUM_ROWS) begin
        flight[k].rows[cycle-flight[k].pick] = read_row(flight[k], cycle - flight[k].pick);
      end
      if (cycle == flight[k].start()) begin
        header_record = flight[k];
      end
      if (cycle >= flight[k].start() && cycle < flight[k].start() + NUM_ROWS) begin
        row_record = flight[k];
        row_number = ROW_W'(cycle - flight[k].start());
      end
      if (cycle == flight[k].start() + FILTER_LATENCY) begin
        filter_record = flight[k];
      end
      if (cycle == flight[k].start() + RETIRE_LATENCY) begin
        retire_record = flight[k];
      end
    end

    // Idle inputs carry random data with valid low
    if (header_record != null) begin
      slot = header_record.header;
    end else begin
      for (int k = 0; k < $bits(slot_t) / 32 + 1; k++) begin
        slot = (slot << 32) | slot_t'($urandom());
      end
      slot.valid = 1'b0;
    end
    row_rd.valid = 1'b0;
    row_rd.row   = ROW_W'($urandom());
    for (int k = 0; k < ROW_TAPS; k++) begin
      row_rd.data.taps[k]  = tap_t'({$urandom(), $urandom()});
      row_rd.data.delay[k] = t2_t'($urandom());
    end
    if (row_record != null) begin
      row_rd.valid = 1'b1;
      row_rd.row   = row_number;
      row_rd.data  = row_record.rows[int'(row_number)];
    end
    // Outputs of this cycle
    #1;
    if (filter_rsp.valid !== (filter_record != null)) begin
      fail_case($sformatf(
                "filter_rsp.valid %b, expected %b", filter_rsp.valid, filter_record != null));
    end else if (filter_record != null) begin
      check_filter(filter_record);
    end

    if (row_wb.valid === 1'b1) begin
      check_row_write();
    end else if (row_wb.valid !== 1'b0) begin
      fail_case("row_wb.valid unknown");
    end
    if (write_queue.size() != 0 && cycle >= write_queue[0].start() + REREAD_GAP + NUM_ROWS) begin
      fail_case($sformatf("%s row write-back missing", who(write_queue[0])));
      void'(write_queue.pop_front());
    end

    if (retire.valid !== (retire_record != null)) begin
      fail_case($sformatf("retire.valid %b, expected %b", retire.valid, retire_record != null));
    end else if (retire_record == null && capture_wr.valid !== 1'b0) begin
      fail_case($sformatf("capture_wr.valid %b without a retire", capture_wr.valid));
    end else if (retire_record != null) begin
      check_retire(retire_record);
      check_capture(retire_record);
      state_array[retire_record.channel] = retire.state;
      in_flight[retire_record.channel]   = 1'b0;
      if (retire.declare && retire_record.header.ctl.cfg.auto_reacq
          && init_due[retire_record.channel] == INIT_NONE) begin
        init_due[retire_record.channel] = INIT_REACQ;
        hits["auto reacquire"]++;
      end
      void'(flight.pop_front());
    end

    @(negedge clk);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned seed;
    string       required[$];

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    cfg = '0;
    for (int k = 0; k < $bits(sal_cfg_t) / 32 + 1; k++) begin
      cfg = (cfg << 32) | sal_cfg_t'($urandom());
    end
    glb = cfg.glb;
    search_start = $urandom_range(SEARCH_START_MAX);
    glb.search_en = 1'b1;
    glb.search_start = SEARCH_START_W'(search_start);
    seed_table = '0;
    seed_written = '0;
    small_mu_percent = 10;
    init_permille = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      model[c] = new();
      active_cfg[c] = random_cfg();
      generation[c] = gen_t'($urandom());
      search_epoch[c] = epoch_t'($urandom());
      init_due[c] = INIT_FULL;
      in_flight[c] = 1'b0;
      picked_before[c] = 1'b0;
      symbol_index[c] = 0;
      for (int k = 0; k < $bits(chan_state_t) / 32 + 1; k++) begin
        state_array[c] = (state_array[c] << 32) | chan_state_t'($urandom());
      end
      phase_angle[c] = real'($urandom_range(6283)) / 1000.0;
      restyle(chan_t'(c));
      for (int r = 0; r < NUM_ROWS; r++) begin
        for (int k = 0; k < ROW_TAPS; k++) begin
          context_ram[c][r].taps[k]  = tap_t'({$urandom(), $urandom()});
          context_ram[c][r].delay[k] = t2_t'($urandom());
        end
      end
    end
    slot   = '0;
    row_rd = '0;

    apply_reset();
    while (cycle % SLOT_CYCLES != 0) @(negedge clk);

    // Phases: global thresholds change only while nothing is in flight
    for (int phase = 0; phase < PHASES; phase++) begin
      glb = random_thresholds(PHASE_THRESHOLDS[phase]);
      // SEARCH_RING may change under a running capture here, which the
      // carrier and the model both follow symbol by symbol
      glb.search_ring = phase == 0 ? 1'b0 : phase == PHASES - 1 ? 1'b1 : 1'($urandom_range(1));
      fill_percent = PHASE_FILL[phase];
      channel_limit = PHASE_CHANNELS[phase];
      small_mu_percent = PHASE_SMALL_MU[phase];
      init_permille = PHASE_INIT[phase];
      grid_phase = PHASE_THRESHOLDS[phase] == GRID_THRESHOLDS;
      fixed_phase = grid_phase || PHASE_THRESHOLDS[phase] == ROTATED_THRESHOLDS
          || PHASE_THRESHOLDS[phase] == SEARCH_THRESHOLDS;
      // Grid channels are committed and fully initialized at their first pick.
      // On these three grids the rounding leaves a spread of eps that keeps
      // LOCK_VAR = 0 out of reach, and a reference tap of 0 or 1 gives the
      // first window zero power, so the third window declares.
      if (grid_phase) begin
        for (int c = 0; c < channel_limit; c++) begin
          grid_cfg[c] = random_cfg();
          case ($urandom_range(
              2
          ))
            0: grid_cfg[c].qam = QAM32;
            1: grid_cfg[c].qam = QAM128;
            default: grid_cfg[c].qam = QAM256;
          endcase
          grid_cfg[c].mu_acq = 5'($urandom_range(31, 20));
          grid_cfg[c].mu_trk = 5'($urandom_range(31, 20));
          grid_cfg[c].leak = '0;
          grid_cfg[c].ref_tap = TAP_IDX_W'($urandom_range(1));
          grid_cfg[c].loop_mode = chance(50) ? LOOP_ACQ : LOOP_AUTO_GAIN1;
          grid_commit[c] = 1'b1;
          init_due[c] = INIT_FULL;
          generation[c] = generation[c] + 1'b1;
          style[c] = "grid";
        end
      end
      // Rotated channels start 18 degrees off a quarter turn, in a PI loop
      // too slow to move them within the phase and with the equalizer nearly
      // frozen. One channel in four stays on the grid or runs a gain-one loop.
      if (PHASE_THRESHOLDS[phase] == ROTATED_THRESHOLDS) begin
        for (int c = 0; c < channel_limit; c++) begin
          grid_cfg[c] = random_cfg();
          grid_cfg[c].mu_acq = 5'd31;
          grid_cfg[c].mu_trk = 5'd31;
          grid_cfg[c].leak = '0;
          grid_cfg[c].loop_mode = chance(50) ? LOOP_TRK : LOOP_AUTO;
          grid_cfg[c].loop_kp = 4'd15;
          grid_cfg[c].loop_ki = 5'd31;
          grid_cfg[c].acq_kp = 4'd15;
          grid_cfg[c].acq_ki = 5'd31;
          grid_commit[c] = 1'b1;
          init_due[c] = INIT_FULL;
          generation[c] = generation[c] + 1'b1;
          style[c] = "clean";
          rotation[c] = 0.0;
          scale[c] = 1.0;
          noise[c] = chance(50) ? 0.0 : 2.0;
          phase_angle[c] = real'($urandom_range(3)) * QUARTER_TURN +
              (chance(50) ? TRIAL_ANGLE : -TRIAL_ANGLE);
          if (c % 4 == 3) begin
            phase_angle[c] = 0.0;
            if (chance(50)) begin
              grid_cfg[c].loop_mode = LOOP_ACQ;
            end
          end
        end
      end
      // Searching channels start afresh and run through the seed. Even
      // channels are clean and can lock before the seed, and odd channels
      // are too noisy to lock.
      if (PHASE_THRESHOLDS[phase] == SEARCH_THRESHOLDS) begin
        for (int c = 0; c < channel_limit; c++) begin
          grid_cfg[c] = random_cfg();
          grid_cfg[c].loop_mode = chance(50) ? LOOP_AUTO : LOOP_AUTO_GAIN1;
          grid_cfg[c].mu_acq = 5'($urandom_range(14, 10));
          grid_cfg[c].mu_trk = 5'($urandom_range(16, 12));
          grid_cfg[c].leak = '0;
          grid_commit[c] = 1'b1;
          init_due[c] = INIT_FULL;
          generation[c] = generation[c] + 1'b1;
          style[c] = c % 2 == 0 ? "clean" : "noisy";
          rotation[c] = chance(50) ? 0.0 : (real'($urandom_range(100)) - 50.0) / 10000.0;
          scale[c] = 1.0;
          noise[c] = c % 2 == 0 ? 0.0 : 40.0;
        end
      end
      if (PHASE_THRESHOLDS[phase] == 5) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          style[c] = chance(50) ? "zero" : "clean";
          noise[c] = 0.0;
          rotation[c] = 0.0;
        end
      end
      $display("phase %0d: fill %0d%%, %0d channels, lock_var %0d unlock_pwr %0d acq_timeout %0d",
               phase, fill_percent, channel_limit, glb.lock_var, glb.unlock_pwr, glb.acq_timeout);
      repeat (PHASE_SLOTS[phase] * SLOT_CYCLES) begin
        run_cycle(1'b1);
      end
      repeat (DRAIN_CYCLES) run_cycle(1'b0);
      if (flight.size() != 0 || write_queue.size() != 0) begin
        fail_case($sformatf("%0d symbols still in flight after the drain", flight.size()));
      end
      if (grid_phase && !hits.exists("plateau equality")) begin
        $fatal(1, "FAIL: phase %0d never declared on a plateau equality", phase);
      end
    end

    foreach (hits[name]) begin
      $display("  %-18s %0d", name, hits[name]);
    end
    $display("row write-back at slot cycle %0d, filter_rsp at %0d, retire at %0d", wb_latency,
             FILTER_LATENCY, RETIRE_LATENCY);
    required = '{
        "qam 0",
        "qam 1",
        "qam 2",
        "qam 3",
        "qam 4",
        "mode LOOP_ACQ",
        "mode LOOP_TRK",
        "mode LOOP_AUTO",
        "mode LOOP_AUTO_GAIN1",
        "equalizer hold",
        "hold release",
        "plateau armed",
        "plateau disarmed",
        "auto lock",
        "gain-one lock seed",
        "mode change reacquire",
        "both flags clear",
        "tap saturation",
        "theta wrap up",
        "theta wrap down",
        "init full",
        "init reacquire",
        "declare",
        "rotated-grid window",
        "rotated-grid declare",
        "window end",
        "locked",
        "auto tracking",
        "commit",
        "auto reacquire",
        "back to back",
        "capture plain",
        "capture ring weights",
        "capture last",
        "seed unlocked",
        "seed while locked",
        "lock while searching"
    };
    foreach (required[k]) begin
      if (!hits.exists(required[k]) || hits[required[k]] == 0) begin
        $fatal(1, "FAIL: stimulus never reached %s", required[k]);
      end
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
