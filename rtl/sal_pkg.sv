// ============================================================================
// sal_pkg.sv: shared sizes, configuration and transaction types
// ============================================================================

package sal_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned CH_W = $clog2(NUM_CHANNELS);
  localparam int unsigned GEN_W = 4;

  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned T2_W = 12;
  localparam int unsigned TAP_W = 18;
  localparam int unsigned Z_W = 16;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned SOFT_W = 12;
  localparam int unsigned LEVEL_W = 4;
  localparam int unsigned PHASE_W = 24;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned PHASOR_W = 16;
  localparam int unsigned LOOP_KP_W = 4;
  localparam int unsigned LOOP_KI_W = 5;

  localparam int unsigned NUM_TAPS = 48;
  localparam int unsigned ROW_TAPS = 16;
  localparam int unsigned NUM_ROWS = NUM_TAPS / ROW_TAPS;
  localparam int unsigned ROW_W = $clog2(NUM_ROWS);
  localparam int unsigned TAP_IDX_W = $clog2(NUM_TAPS);
  localparam int unsigned SAT_COUNT_W = $clog2(2 * NUM_TAPS + 1);

  localparam int unsigned SAMPLE_RAM_DEPTH = 2048;
  localparam int unsigned SAMPLE_ADDR_W = $clog2(SAMPLE_RAM_DEPTH);
  localparam int unsigned PART_SIZE_W = SAMPLE_ADDR_W + 1;
  localparam int unsigned SAMPLE_RD_LATENCY = 2;

  localparam int unsigned T2_FIFO_DEPTH = 4;
  localparam int unsigned T2_COUNT_W = $clog2(T2_FIFO_DEPTH + 1);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned SINK_CREDIT_W = 6;

  localparam int unsigned SLOT_CYCLES = 3;
  localparam int unsigned PREFETCH_CYCLES = 3;
  localparam int unsigned FILTER_LATENCY = 12;
  localparam int unsigned RETIRE_LATENCY = 27;
  localparam int unsigned FE_PASS_LATENCY_MAX = 14;
  localparam int unsigned ISSUE_WAIT_MAX = 64;

  // Rates are symbols per clock cycle in units of 2^-20
  localparam int unsigned RATE_W = 16;
  localparam int unsigned RATE_FRAC_W = 20;
  localparam int unsigned RATE_SUM_W = RATE_W + CH_W;
  localparam int unsigned CREDIT_W = RATE_FRAC_W + 3;
  localparam logic [RATE_W-1:0] RATE_MIN = RATE_W'(1573);  // 0.5 Msym/s
  localparam logic [RATE_W-1:0] RATE_MAX = RATE_W'(25165);  // 8.0 Msym/s
  localparam logic [RATE_SUM_W-1:0] RATE_CAP_RESET = RATE_SUM_W'(301989);  // 96 Msym/s
  localparam logic [CREDIT_W-1:0] CREDIT_ONE = CREDIT_W'(1) << RATE_FRAC_W;
  localparam logic [CREDIT_W-1:0] CREDIT_BURST = CREDIT_W'(4) << RATE_FRAC_W;

  // Lock detector and start-up aids
  localparam int unsigned PWR256_W = 30;
  localparam int unsigned FLAG_SUM_W = 10;
  localparam int unsigned PWR_HIST_DEPTH = 4;
  localparam int unsigned SHORT_WINDOW_W = 6;  // 64-symbol lock windows
  localparam int unsigned AGE_W = 12;
  localparam int unsigned EPS_MEAN_W = 12;
  localparam int unsigned AID_COUNT_W = 12;
  localparam int unsigned PLATEAU_ARM_W = 16;

  // Frequency search
  localparam int unsigned SEARCH_N = 256;
  localparam int unsigned SEARCH_N_W = $clog2(SEARCH_N);
  localparam int unsigned SEARCH_D = 4;
  localparam int unsigned SEARCH_D_W = $clog2(SEARCH_D);
  localparam int unsigned SEARCH_SYMBOLS = SEARCH_N * SEARCH_D;
  localparam int unsigned SEARCH_START_W = 10;
  localparam int unsigned SEED_LATENCY = 704;
  localparam int unsigned SEARCH_CYCLES_MAX = 1280;
  localparam int unsigned SEED_SHIFT = PHASE_W - $clog2(4 * SEARCH_SYMBOLS);
  localparam int unsigned EPOCH_W = 10;
  localparam int unsigned FOURTH_W = 16;
  localparam int unsigned CAPTURE_SUM_W = 18;
  localparam int unsigned CAPTURE_W = 8;
  localparam int unsigned CAPTURE_SHIFT = 5;
  localparam int unsigned CAPTURE_PER_WORD = 4;
  localparam int unsigned CAPTURE_WORDS = SEARCH_N / CAPTURE_PER_WORD;
  localparam int unsigned CAPTURE_WORD_IDX_W = $clog2(CAPTURE_WORDS);
  localparam int unsigned CAPTURE_DEPTH = NUM_CHANNELS * CAPTURE_WORDS;
  localparam int unsigned FFT_W = 16;
  localparam int unsigned FFT_IN_SHIFT = 7;
  localparam int unsigned TWIDDLE_W = 16;
  localparam int unsigned BIN_POWER_W = 2 * FFT_W - 1;
  localparam int unsigned RING_W = 6;
  localparam int unsigned RING_K_W = 11;
  localparam int unsigned NUM_RINGS = 1 << RING_W;

  // --------------------------------------------------------------------------
  // Algorithm constants
  // --------------------------------------------------------------------------
  localparam int unsigned AGC_GAIN_W = 18;
  localparam logic [AGC_GAIN_W-1:0] AGC_GAIN_RESET = AGC_GAIN_W'(16384);
  localparam int unsigned AGC_TARGET_W = 24;
  localparam int unsigned NCO_W = 32;
  localparam int unsigned TR_INTEG_W = 32;
  localparam int unsigned TR_INTEG_LIMIT = 1 << 24;
  localparam int unsigned TR_STEP_LIMIT = 1 << 28;
  localparam int unsigned FARROW_SIXTH = 10923;

  localparam int unsigned CORDIC_STAGES = 14;
  localparam int unsigned CORDIC_XY_W = 18;
  localparam int unsigned VECTOR_XY_W = 20;
  localparam int unsigned VECTOR_SHIFT = 12;
  localparam logic signed [CORDIC_XY_W-1:0] CORDIC_GAIN_INIT = CORDIC_XY_W'(39797);
  localparam logic signed [PHASOR_W-1:0] PHASOR_ONE = PHASOR_W'(16384);
  localparam logic signed [TAP_W-1:0] TAP_ONE = TAP_W'(65536);

  // Rotated-grid trial points at +-18 degrees, Q15
  localparam logic signed [15:0] TRIAL_COS = 16'sd31164;
  localparam logic signed [15:0] TRIAL_SIN = 16'sd10126;

  // Trial constants times pi, for the first-order turn by the gain-one lag
  localparam logic [16:0] TRIAL_SIN_PI = 17'd31812;
  localparam logic [16:0] TRIAL_COS_PI = 17'd97905;

  typedef logic [ANGLE_W-1:0] angle_t;
  localparam angle_t [CORDIC_STAGES-1:0] CORDIC_ATAN = '{
      13: ANGLE_W'(1),
      12: ANGLE_W'(3),
      11: ANGLE_W'(5),
      10: ANGLE_W'(10),
      9: ANGLE_W'(20),
      8: ANGLE_W'(41),
      7: ANGLE_W'(81),
      6: ANGLE_W'(163),
      5: ANGLE_W'(326),
      4: ANGLE_W'(651),
      3: ANGLE_W'(1297),
      2: ANGLE_W'(2555),
      1: ANGLE_W'(4836),
      0: ANGLE_W'(8192)
  };

  // --------------------------------------------------------------------------
  // Enumerations
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    QAM16  = 3'd0,
    QAM32  = 3'd1,
    QAM64  = 3'd2,
    QAM128 = 3'd3,
    QAM256 = 3'd4
  } qam_e;

  typedef enum logic [1:0] {
    LOOP_ACQ        = 2'd0,
    LOOP_TRK        = 2'd1,
    LOOP_AUTO       = 2'd2,
    LOOP_AUTO_GAIN1 = 2'd3
  } loop_mode_e;

  typedef enum logic [1:0] {
    INIT_NONE  = 2'd0,
    INIT_FULL  = 2'd1,
    INIT_REACQ = 2'd2
  } init_e;

  // Grid unit, Sato beta and levels per axis, indexed by qam_e
  localparam int unsigned NUM_QAM = 5;

  localparam logic [Z_W-1:0] QAM_GRID[NUM_QAM] = '{
      Z_W'(2862),
      Z_W'(2024),
      Z_W'(1397),
      Z_W'(1000),
      Z_W'(694)
  };
  localparam logic [Z_W-1:0] QAM_BETA[NUM_QAM] = '{
      Z_W'(7155),
      Z_W'(8096),
      Z_W'(7334),
      Z_W'(7455),
      Z_W'(7374)
  };
  localparam logic [LEVEL_W:0] QAM_LEVELS[NUM_QAM] = '{5'd4, 5'd6, 5'd8, 5'd12, 5'd16};

  // Ring index scale per constellation, round(2^32 / (8 G^2))
  localparam logic [RING_K_W-1:0] QAM_RING_K[NUM_QAM] = '{
      RING_K_W'(66),
      RING_K_W'(131),
      RING_K_W'(275),
      RING_K_W'(537),
      RING_K_W'(1115)
  };

  // Ring weights of the fourth power: 2'b01 is +1, 2'b11 is -1, 2'b00 is 0.
  // Ring r holds the points with |a|^2 = 8r + 2 grid units squared, and its
  // weight is the sign of the sum of Re(a^4) over them.
  typedef logic [NUM_QAM-1:0][NUM_RINGS-1:0][1:0] ring_sign_table_t;

  function automatic ring_sign_table_t ring_sign_table();
    ring_sign_table_t weights;
    int               sums      [NUM_RINGS];
    int               levels;
    int               magnitude;
    int               real_part;
    bit               corner;
    for (int code = 0; code < NUM_QAM; code++) begin
      levels = int'(QAM_LEVELS[code]);
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        sums[ring] = 0;
      end
      for (int i = 1 - levels; i < levels; i += 2) begin
        for (int q = 1 - levels; q < levels; q += 2) begin
          magnitude = i * i + q * q;
          real_part = (i * i - q * q) * (i * i - q * q) - 4 * i * i * q * q;
          corner = (code == 1 && i * i == 25 && q * q == 25) || (code == 3 && i * i >= 81 && q * q >= 81);
          if (!corner) begin
            sums[(magnitude-2)/8] += real_part;
          end
        end
      end
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        weights[code][ring] = (sums[ring] > 0) ? 2'b01 : (sums[ring] < 0) ? 2'b11 : 2'b00;
      end
    end
    return weights;
  endfunction

  localparam ring_sign_table_t QAM_RING_SIGN = ring_sign_table();

  // Decision-error power shift per constellation, to 32-QAM grid units
  localparam int unsigned ERR_POWER_W = 21;
  localparam int unsigned PWR_SHIFT_W = 4;
  localparam logic [PWR_SHIFT_W-1:0] QAM_PWR_SHIFT[NUM_QAM] = '{4'd11, 4'd10, 4'd9, 4'd8, 4'd7};

  // Eps-variance shift per constellation, to the scale of 16- and 32-QAM
  localparam int unsigned VAR_SHIFT_W = 2;
  localparam logic [VAR_SHIFT_W-1:0] QAM_VAR_SHIFT[NUM_QAM] = '{2'd0, 2'd0, 2'd1, 2'd2, 2'd3};

  // --------------------------------------------------------------------------
  // Data types
  // --------------------------------------------------------------------------
  typedef logic [CH_W-1:0] chan_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [EPOCH_W-1:0] epoch_t;
  typedef logic signed [SEARCH_N_W-1:0] bin_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] q;
    logic signed [SAMPLE_W-1:0] i;
  } sample_t;

  typedef struct packed {
    logic signed [T2_W-1:0] q;
    logic signed [T2_W-1:0] i;
  } t2_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] q;
    logic signed [TAP_W-1:0] i;
  } tap_t;

  typedef struct packed {
    logic signed [Z_W-1:0] q;
    logic signed [Z_W-1:0] i;
  } cplx_t;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  // Shadowed per-channel fields, applied at the channel's pick
  typedef struct packed {
    logic [RATE_W-1:0]    rate;
    qam_e                 qam;
    logic [4:0]           mu_acq;
    logic [4:0]           mu_trk;
    logic [3:0]           leak;
    logic [TAP_IDX_W-1:0] ref_tap;
    loop_mode_e           loop_mode;
    logic [LOOP_KP_W-1:0] loop_kp;
    logic [LOOP_KI_W-1:0] loop_ki;
    logic [LOOP_KP_W-1:0] acq_kp;
    logic [LOOP_KI_W-1:0] acq_ki;
    logic                 auto_reacq;
  } chan_cfg_t;

  // Static per-channel fields, writable only while the channel is disabled
  typedef struct packed {
    logic [SAMPLE_ADDR_W-1:0] part_base;
    logic [PART_SIZE_W-1:0]   part_size;
    logic [4:0]               agc_shift;
    logic [4:0]               tr_kp;
    logic [4:0]               tr_ki;
  } chan_static_t;

  // Global fields, writable only while every channel is disabled
  typedef struct packed {
    logic [AGC_TARGET_W-1:0]   agc_target;
    logic [23:0]               lock_var;
    logic [25:0]               unlock_var;
    logic [27:0]               lock_pwr;
    logic [PWR256_W-1:0]       unlock_pwr;
    logic [3:0]                plateau_shift;
    logic [15:0]               sat_limit;
    logic [7:0]                acq_timeout;
    logic [15:0]               block_timeout;
    logic [AID_COUNT_W-1:0]    agc_fast_len;
    logic [4:0]                agc_fast_shift;
    logic [AID_COUNT_W-1:0]    eq_hold;
    logic [PLATEAU_ARM_W-1:0]  plateau_arm;
    logic [2:0]                plateau_horizon;
    logic                      search_en;
    logic                      search_ring;
    logic [SEARCH_START_W-1:0] search_start;
  } global_cfg_t;

  // The block's configuration as seen by the units
  typedef struct packed {
    chan_cfg_t [NUM_CHANNELS-1:0]    chan;
    chan_static_t [NUM_CHANNELS-1:0] stat;
    global_cfg_t                     glb;
  } sal_cfg_t;

  // --------------------------------------------------------------------------
  // Per-channel control from Control
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_CHANNELS-1:0] active;      // enabled and accepting samples
    logic [NUM_CHANNELS-1:0] chan_reset;  // one-cycle per-channel reset
    gen_t [NUM_CHANNELS-1:0] gen;         // reset generation
  } chan_ctl_t;

  // A retire in its channel's reset cycle is stale although its generation
  // still matches, because the generation advances only at the end of that
  // cycle. Every unit that acts on a retire decides through this function.
  // The active flags of the control struct are not needed here.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic retire_is_live(input logic valid, input chan_t channel, input gen_t gen,
                                          input chan_ctl_t chan_ctl);
    return valid && gen == chan_ctl.gen[channel] && !chan_ctl.chan_reset[channel];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // --------------------------------------------------------------------------
  // Ingress and front end
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    chan_t channel;
  } sample_req_t;

  typedef struct packed {
    logic    valid;
    sample_t sample;
  } sample_rsp_t;

  typedef struct packed {
    logic  valid;
    chan_t channel;
  } t2_pop_req_t;

  typedef struct packed {
    t2_t newer;
    t2_t older;
  } t2_pair_t;

  typedef struct packed {
    logic [AGC_GAIN_W-1:0]        gain;
    t2_t [3:0]                    hist;
    logic [NCO_W-1:0]             frac;
    logic [1:0]                   need;
    logic                         on_time;
    t2_t                          prev;
    t2_t                          mid;
    logic signed [TR_INTEG_W-1:0] integ;
    logic signed [TR_INTEG_W-1:0] step_adj;
    logic [AID_COUNT_W-1:0]       agc_count;
  } fe_state_t;

  // --------------------------------------------------------------------------
  // Scheduler pick and engine slot
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic  valid;
    chan_t channel;
  } pick_t;

  // Sampled by Control at the pick and carried with the symbol
  typedef struct packed {
    gen_t      gen;
    init_e     init;
    logic      commit;
    chan_cfg_t cfg;
  } pick_ctl_t;

  typedef struct packed {
    tap_t [ROW_TAPS-1:0] taps;
    t2_t [ROW_TAPS-1:0]  delay;
  } ctx_row_t;

  // Frequency search capture
  typedef struct packed {
    logic signed [CAPTURE_SUM_W-1:0] q;
    logic signed [CAPTURE_SUM_W-1:0] i;
  } capture_sum_t;

  typedef struct packed {
    logic signed [CAPTURE_W-1:0] q;
    logic signed [CAPTURE_W-1:0] i;
  } capture_entry_t;

  // Channel state held in the state array
  typedef struct packed {
    logic [PHASE_W-1:0]                      theta;
    logic [PHASE_W-1:0]                      integ;
    cplx_t                                   pend_err;
    logic [1:0]                              pend_flags;
    logic [4:0]                              pend_mu;
    logic [3:0]                              pend_leak;
    logic                                    locked;
    logic                                    tracking;
    logic [7:0]                              win_count;
    logic signed [21:0]                      eps_sum;
    logic [28:0]                             eps_sq_sum;
    logic [25:0]                             var_sum;
    logic [27:0]                             pwr64;
    logic [27:0]                             trial_pos64;
    logic [27:0]                             trial_neg64;
    logic [PWR256_W-1:0]                     pwr256;
    logic [PWR_HIST_DEPTH-1:0][PWR256_W-1:0] pwr_hist;
    logic [AGE_W-1:0]                        age;
    logic [15:0]                             sat_sum;
    logic [FLAG_SUM_W-1:0]                   flag_sum;
    logic [1:0]                              lock_run;
    logic [1:0]                              bad_run;
    logic [1:0]                              trial_run;
    logic [7:0]                              acq_windows;
    logic signed [EPS_MEAN_W-1:0]            eps_mean;
    capture_sum_t                            cap_sum;
    capture_entry_t [CAPTURE_PER_WORD-2:0]   cap_word;
    logic                                    seeded;
    bin_t                                    seed_bin;
  } chan_state_t;

  // Slot header handed from the context manager to the engine and carrier
  typedef struct packed {
    logic        valid;
    chan_t       channel;
    pick_ctl_t   ctl;
    epoch_t      epoch;
    chan_state_t state;
    t2_pair_t    fresh;
  } slot_t;

  typedef struct packed {
    logic             valid;
    logic [ROW_W-1:0] row;
    ctx_row_t         data;
  } row_rd_t;

  typedef struct packed {
    logic             valid;
    chan_t            channel;
    logic [ROW_W-1:0] row;
    ctx_row_t         data;
  } row_wb_t;

  typedef struct packed {
    logic                   valid;
    cplx_t                  y;
    logic [SAT_COUNT_W-1:0] sat_count;
  } filter_rsp_t;

  // --------------------------------------------------------------------------
  // Output symbol and retire
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                     lock;
    logic [LEVEL_W-1:0]       hard_q;
    logic [LEVEL_W-1:0]       hard_i;
    logic signed [SOFT_W-1:0] soft_q;
    logic signed [SOFT_W-1:0] soft_i;
  } symbol_t;

  typedef struct packed {
    logic                   valid;
    chan_t                  channel;
    gen_t                   gen;
    chan_state_t            state;
    symbol_t                symbol;
    logic [1:0]             flags;
    logic [SAT_COUNT_W-1:0] sat_count;
    logic                   window_end;
    logic [PWR256_W-1:0]    window_pwr;
    logic [FLAG_SUM_W-1:0]  window_flags;
    logic                   declare;
  } retire_t;

  // --------------------------------------------------------------------------
  // Frequency search
  // --------------------------------------------------------------------------
  // One whole capture word, written at the retire of the symbol that ends it.
  // The word that ends the capture also queues the channel's request.
  typedef struct packed {
    logic                                  valid;
    chan_t                                 channel;
    epoch_t                                epoch;
    logic [CAPTURE_WORD_IDX_W-1:0]         word;
    logic                                  last;
    capture_entry_t [CAPTURE_PER_WORD-1:0] data;
  } capture_wr_t;

  typedef struct packed {
    logic   valid;
    epoch_t epoch;
    bin_t   bin;
  } seed_entry_t;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------
  localparam int unsigned REG_W = 32;

  // Global words, by byte offset divided by four
  localparam int unsigned GLOBAL_ID = 0;
  localparam int unsigned GLOBAL_ENABLE = 1;
  localparam int unsigned GLOBAL_CHAN_RESET = 2;
  localparam int unsigned GLOBAL_REACQ = 3;
  localparam int unsigned GLOBAL_COMMIT = 4;
  localparam int unsigned GLOBAL_PENDING = 5;
  localparam int unsigned GLOBAL_LOCK = 6;
  localparam int unsigned GLOBAL_BLOCKED = 7;
  localparam int unsigned GLOBAL_IRQ_STATUS = 8;
  localparam int unsigned GLOBAL_IRQ_ENABLE = 9;
  localparam int unsigned GLOBAL_OVF_FLAGS = 10;
  localparam int unsigned GLOBAL_ADMIT_ERR = 11;
  localparam int unsigned GLOBAL_PART_ERR = 12;
  localparam int unsigned GLOBAL_DECLARED = 13;
  localparam int unsigned GLOBAL_RATE_CAP = 14;
  localparam int unsigned GLOBAL_BLOCK_TIMEOUT = 15;
  localparam int unsigned GLOBAL_AGC_TARGET = 16;
  localparam int unsigned GLOBAL_LOCK_VAR = 17;
  localparam int unsigned GLOBAL_UNLOCK_VAR = 18;
  localparam int unsigned GLOBAL_LOCK_PWR = 19;
  localparam int unsigned GLOBAL_UNLOCK_PWR = 20;
  localparam int unsigned GLOBAL_LOCK_MISC = 21;
  localparam int unsigned GLOBAL_SAT_LIMIT = 22;
  localparam int unsigned GLOBAL_AGC_FAST = 23;
  localparam int unsigned GLOBAL_EQ_HOLD = 24;
  localparam int unsigned GLOBAL_PLATEAU = 25;
  localparam int unsigned GLOBAL_SEARCH = 26;

  // Channel words
  localparam int unsigned CHAN_CFG0 = 0;
  localparam int unsigned CHAN_CFG1 = 1;
  localparam int unsigned CHAN_CFG2 = 2;
  localparam int unsigned CHAN_ACTIVE0 = 3;
  localparam int unsigned CHAN_PART = 6;
  localparam int unsigned CHAN_FRONT = 7;
  localparam int unsigned CHAN_COUNTERS = 8;
  localparam int unsigned CHAN_MER = 13;
  localparam int unsigned CHAN_UPDATE_RATE = 14;
  localparam int unsigned CHAN_STATUS = 15;
  localparam int unsigned CFG_WORDS = 3;
  localparam int unsigned CHAN_WORDS = CHAN_COUNTERS;

  // Counters from CHAN_COUNTERS upwards, and retire status widths
  localparam int unsigned COUNT_OVERFLOW = 0;
  localparam int unsigned COUNT_DISCARD = 1;
  localparam int unsigned COUNT_DROP = 2;
  localparam int unsigned COUNT_DECLARE = 3;
  localparam int unsigned COUNT_SAT = 4;
  localparam int unsigned NUM_COUNTERS = 5;
  localparam int unsigned COUNTER_W = 16;
  localparam int unsigned MER_W = 30;
  localparam int unsigned UPDATE_RATE_W = 10;
  localparam int unsigned SYMBOL_COUNT_W = 32;

  // Global configuration words, indexed by word
  typedef logic [GLOBAL_SEARCH:GLOBAL_RATE_CAP] global_cfg_strobe_t;
  typedef logic [GLOBAL_SEARCH:GLOBAL_RATE_CAP][REG_W-1:0] global_cfg_words_t;

  // --------------------------------------------------------------------------
  // Per-channel events counted by Control
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_CHANNELS-1:0] overflow;
    logic [NUM_CHANNELS-1:0] discard;
  } ingress_events_t;

  typedef struct packed {
    logic [NUM_CHANNELS-1:0][1:0] drop;     // symbols dropped this cycle
    logic [NUM_CHANNELS-1:0]      blocked;
  } egress_events_t;

endpackage
