// ============================================================================
// sal_control_regs.sv: configuration sets, channel requests and picks
// ============================================================================

module sal_control_regs
  import sal_pkg::*;
#(
    parameter type pick_t = sal_pkg::pick_t,
    parameter type pick_ctl_t = sal_pkg::pick_ctl_t
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  logic               [       REG_W-1:0]                                write_data,
    input  logic                                                                 enable_write,
    input  logic               [NUM_CHANNELS-1:0]                                enable_accept,
    input  logic               [NUM_CHANNELS-1:0]                                commit_accept,
    input  logic                                                                 chan_reset_write,
    input  logic                                                                 reacq_write,
    input  logic               [NUM_CHANNELS-1:0]                                declared,
    input  logic               [NUM_CHANNELS-1:0][     CFG_WORDS-1:0]            cfg_write,
    input  logic               [NUM_CHANNELS-1:0]                                part_write,
    input  logic               [NUM_CHANNELS-1:0]                                front_write,
    input  global_cfg_strobe_t                                                   global_write,
    input  pick_t                                                                pick,
    output pick_ctl_t                                                            pick_ctl,
    output sal_cfg_t                                                             cfg,
    output chan_ctl_t                                                            chan_ctl,
    output logic               [NUM_CHANNELS-1:0]                                pending,
    output logic               [NUM_CHANNELS-1:0]                                init_requested,
    output logic               [NUM_CHANNELS-1:0][        RATE_W-1:0]            shadow_rate,
    output logic               [NUM_CHANNELS-1:0][        RATE_W-1:0]            current_rate,
    output logic               [  RATE_SUM_W-1:0]                                rate_cap,
    output logic               [NUM_CHANNELS-1:0][    CHAN_WORDS-1:0][REG_W-1:0] chan_words,
    output global_cfg_words_t                                                    global_words,
    output logic               [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0]            symbols,
    output logic               [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0]            applied
);

  // --------------------------------------------------------------------------
  // Register fields
  // --------------------------------------------------------------------------
  localparam int unsigned QAM_W = $bits(qam_e);
  localparam int unsigned LOOP_MODE_W = $bits(loop_mode_e);

  localparam int unsigned CFG0_RATE = 0;
  localparam int unsigned CFG0_QAM = 16;
  localparam int unsigned CFG0_LOOP_MODE = 20;
  localparam int unsigned CFG0_AUTO_REACQ = 24;
  localparam int unsigned CFG1_MU_ACQ = 0;
  localparam int unsigned CFG1_MU_TRK = 8;
  localparam int unsigned CFG1_LEAK = 16;
  localparam int unsigned CFG1_REF_TAP = 24;
  localparam int unsigned CFG2_LOOP_KP = 0;
  localparam int unsigned CFG2_LOOP_KI = 8;
  localparam int unsigned CFG2_ACQ_KP = 16;
  localparam int unsigned CFG2_ACQ_KI = 24;
  localparam int unsigned PART_BASE = 0;
  localparam int unsigned PART_SIZE = 16;
  localparam int unsigned FRONT_AGC_SHIFT = 0;
  localparam int unsigned FRONT_TR_KP = 8;
  localparam int unsigned FRONT_TR_KI = 16;
  localparam int unsigned MISC_PLATEAU_SHIFT = 0;
  localparam int unsigned MISC_ACQ_TIMEOUT = 8;
  localparam int unsigned FAST_LEN = 0;
  localparam int unsigned FAST_SHIFT = 16;
  localparam int unsigned PLATEAU_ARM = 0;
  localparam int unsigned PLATEAU_HORIZON = 16;
  localparam int unsigned SEARCH_EN = 0;
  localparam int unsigned SEARCH_RING = 1;
  localparam int unsigned SEARCH_START = 16;

  // --------------------------------------------------------------------------
  // Reset values
  // --------------------------------------------------------------------------
  localparam chan_cfg_t CHAN_CFG_RESET = '{
      rate: '0,
      qam: QAM32,
      mu_acq: 5'd15,
      mu_trk: 5'd16,
      leak: 4'd0,
      ref_tap: TAP_IDX_W'(7),
      loop_mode: LOOP_AUTO,
      loop_kp: 4'd4,
      loop_ki: 5'd10,
      acq_kp: 4'd1,
      acq_ki: 5'd7,
      auto_reacq: 1'b1
  };

  localparam logic [PART_SIZE_W-1:0] PART_SIZE_RESET = PART_SIZE_W'(128);

  localparam global_cfg_t GLOBAL_CFG_RESET = '{
      agc_target: AGC_TARGET_W'(320000),
      lock_var: 24'd10240,
      unlock_var: 26'd49152,
      lock_pwr: 28'd81920,
      unlock_pwr: 30'd524288,
      plateau_shift: 4'd4,
      sat_limit: 16'd64,
      acq_timeout: 8'd64,
      block_timeout: 16'd1024,
      agc_fast_len: AID_COUNT_W'(256),
      agc_fast_shift: 5'd10,
      eq_hold: AID_COUNT_W'(256),
      plateau_arm: PLATEAU_ARM_W'(12288),
      plateau_horizon: 3'd4,
      search_en: 1'b1,
      search_ring: 1'b0,
      search_start: SEARCH_START_W'(256)
  };

  function automatic chan_static_t static_reset(input int unsigned channel);
    static_reset = '{
        part_base: SAMPLE_ADDR_W'(channel * PART_SIZE_RESET),
        part_size: PART_SIZE_RESET,
        agc_shift: 5'd14,
        tr_kp: 5'd8,
        tr_ki: 5'd16
    };
  endfunction

  // --------------------------------------------------------------------------
  // Word packing
  // --------------------------------------------------------------------------
  function automatic logic [REG_W-1:0] cfg_word(input chan_cfg_t value, input int unsigned word);
    cfg_word = '0;
    case (word)
      CHAN_CFG0: begin
        cfg_word[CFG0_RATE+:RATE_W]           = value.rate;
        cfg_word[CFG0_QAM+:QAM_W]             = value.qam;
        cfg_word[CFG0_LOOP_MODE+:LOOP_MODE_W] = value.loop_mode;
        cfg_word[CFG0_AUTO_REACQ]             = value.auto_reacq;
      end
      CHAN_CFG1: begin
        cfg_word[CFG1_MU_ACQ+:$bits(value.mu_acq)] = value.mu_acq;
        cfg_word[CFG1_MU_TRK+:$bits(value.mu_trk)] = value.mu_trk;
        cfg_word[CFG1_LEAK+:$bits(value.leak)]     = value.leak;
        cfg_word[CFG1_REF_TAP+:TAP_IDX_W]          = value.ref_tap;
      end
      default: begin
        cfg_word[CFG2_LOOP_KP+:$bits(value.loop_kp)] = value.loop_kp;
        cfg_word[CFG2_LOOP_KI+:$bits(value.loop_ki)] = value.loop_ki;
        cfg_word[CFG2_ACQ_KP+:$bits(value.acq_kp)]   = value.acq_kp;
        cfg_word[CFG2_ACQ_KI+:$bits(value.acq_ki)]   = value.acq_ki;
      end
    endcase
  endfunction

  function automatic chan_cfg_t cfg_written(
      input chan_cfg_t value, input logic [CFG_WORDS-1:0] select, input logic [REG_W-1:0] data);
    cfg_written = value;
    if (select[CHAN_CFG0]) begin
      cfg_written.rate       = data[CFG0_RATE+:RATE_W];
      cfg_written.qam        = qam_e'(data[CFG0_QAM+:QAM_W]);
      cfg_written.loop_mode  = loop_mode_e'(data[CFG0_LOOP_MODE+:LOOP_MODE_W]);
      cfg_written.auto_reacq = data[CFG0_AUTO_REACQ];
    end
    if (select[CHAN_CFG1]) begin
      cfg_written.mu_acq  = data[CFG1_MU_ACQ+:$bits(value.mu_acq)];
      cfg_written.mu_trk  = data[CFG1_MU_TRK+:$bits(value.mu_trk)];
      cfg_written.leak    = data[CFG1_LEAK+:$bits(value.leak)];
      cfg_written.ref_tap = data[CFG1_REF_TAP+:TAP_IDX_W];
    end
    if (select[CHAN_CFG2]) begin
      cfg_written.loop_kp = data[CFG2_LOOP_KP+:$bits(value.loop_kp)];
      cfg_written.loop_ki = data[CFG2_LOOP_KI+:$bits(value.loop_ki)];
      cfg_written.acq_kp  = data[CFG2_ACQ_KP+:$bits(value.acq_kp)];
      cfg_written.acq_ki  = data[CFG2_ACQ_KI+:$bits(value.acq_ki)];
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channel requests
  // --------------------------------------------------------------------------
  logic      [NUM_CHANNELS-1:0] enabled_q;
  logic      [NUM_CHANNELS-1:0] chan_reset_q;
  gen_t      [NUM_CHANNELS-1:0] gen_q;
  logic      [NUM_CHANNELS-1:0] pending_q;
  logic      [NUM_CHANNELS-1:0] init_full_q;
  logic      [NUM_CHANNELS-1:0] init_reacq_q;
  chan_cfg_t [NUM_CHANNELS-1:0] shadow_q;
  chan_cfg_t [NUM_CHANNELS-1:0] active_q;
  chan_cfg_t [NUM_CHANNELS-1:0] pending_cfg_q;

  logic      [NUM_CHANNELS-1:0] request_bits;
  logic      [NUM_CHANNELS-1:0] disabled;
  logic      [NUM_CHANNELS-1:0] enabled_next;
  logic      [NUM_CHANNELS-1:0] picked;
  logic      [NUM_CHANNELS-1:0] commit_applied;
  logic      [NUM_CHANNELS-1:0] init_applied;
  logic      [NUM_CHANNELS-1:0] full_set;
  logic      [NUM_CHANNELS-1:0] reacq_set;
  logic      [NUM_CHANNELS-1:0] mode_change;

  assign request_bits = write_data[NUM_CHANNELS-1:0];
  assign disabled     = enable_write ? enabled_q & ~request_bits : '0;
  assign enabled_next = (enabled_q & ~disabled) | enable_accept;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      picked[c]    = pick.valid && pick.channel == chan_t'(c);
      reacq_set[c] = declared[c] && active_q[c].auto_reacq;
    end
  end

  // The active set cannot change while a commit is pending, so a change of
  // mode or constellation is found per channel ahead of the pick.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      mode_change[c] = pending_q[c] && (pending_cfg_q[c].loop_mode != active_q[c].loop_mode
          || pending_cfg_q[c].qam != active_q[c].qam);
    end
  end

  // A request raised in the cycle of a pick survives that pick. The full
  // initialization of a reset is raised at the end of the reset cycle, when
  // the generation advances, so a pick in the reset cycle cannot take it.
  assign commit_applied = picked & pending_q;
  assign init_applied   = picked & (init_full_q | init_reacq_q | mode_change);
  assign full_set       = enable_accept | (chan_reset_q & enabled_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enabled_q    <= '0;
      chan_reset_q <= '0;
      gen_q        <= '0;
      pending_q    <= '0;
      init_full_q  <= '0;
      init_reacq_q <= '0;
    end else begin
      enabled_q    <= enabled_next;
      chan_reset_q <= (chan_reset_write ? request_bits & enabled_q : '0) | disabled;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        gen_q[c] <= gen_q[c] + gen_t'(chan_reset_q[c]);
      end
      pending_q <= ((pending_q & ~picked) | commit_accept) & enabled_next;
      init_full_q <= ((init_full_q & ~picked) | full_set) & enabled_next;
      init_reacq_q <= ((init_reacq_q & ~picked) | reacq_set
          | (reacq_write ? request_bits & enabled_q : '0)) & enabled_next;
    end
  end

  // --------------------------------------------------------------------------
  // Shadow, pending and active sets
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_q <= {NUM_CHANNELS{CHAN_CFG_RESET}};
      active_q <= {NUM_CHANNELS{CHAN_CFG_RESET}};
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        shadow_q[c] <= cfg_written(shadow_q[c], cfg_write[c], write_data);
        if (enable_accept[c]) begin
          active_q[c] <= shadow_q[c];
        end else if (commit_applied[c]) begin
          active_q[c] <= pending_cfg_q[c];
        end
      end
    end
  end

  // Qualified by pending_q, so no reset is needed.
  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (commit_accept[c]) begin
        pending_cfg_q[c] <= shadow_q[c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Static and global fields
  // --------------------------------------------------------------------------
  chan_static_t [NUM_CHANNELS-1:0] static_q;
  global_cfg_t                     global_q;
  logic         [  RATE_SUM_W-1:0] rate_cap_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        static_q[c] <= static_reset(c);
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (part_write[c]) begin
          static_q[c].part_base <= write_data[PART_BASE+:SAMPLE_ADDR_W];
          static_q[c].part_size <= write_data[PART_SIZE+:PART_SIZE_W];
        end
        if (front_write[c]) begin
          static_q[c].agc_shift <= write_data[FRONT_AGC_SHIFT+:$bits(static_q[c].agc_shift)];
          static_q[c].tr_kp     <= write_data[FRONT_TR_KP+:$bits(static_q[c].tr_kp)];
          static_q[c].tr_ki     <= write_data[FRONT_TR_KI+:$bits(static_q[c].tr_ki)];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_q   <= GLOBAL_CFG_RESET;
      rate_cap_q <= RATE_CAP_RESET;
    end else begin
      if (global_write[GLOBAL_RATE_CAP]) begin
        rate_cap_q <= write_data[RATE_SUM_W-1:0];
      end
      if (global_write[GLOBAL_BLOCK_TIMEOUT]) begin
        global_q.block_timeout <= write_data[$bits(global_q.block_timeout)-1:0];
      end
      if (global_write[GLOBAL_AGC_TARGET]) begin
        global_q.agc_target <= write_data[AGC_TARGET_W-1:0];
      end
      if (global_write[GLOBAL_LOCK_VAR]) begin
        global_q.lock_var <= write_data[$bits(global_q.lock_var)-1:0];
      end
      if (global_write[GLOBAL_UNLOCK_VAR]) begin
        global_q.unlock_var <= write_data[$bits(global_q.unlock_var)-1:0];
      end
      if (global_write[GLOBAL_LOCK_PWR]) begin
        global_q.lock_pwr <= write_data[$bits(global_q.lock_pwr)-1:0];
      end
      if (global_write[GLOBAL_UNLOCK_PWR]) begin
        global_q.unlock_pwr <= write_data[$bits(global_q.unlock_pwr)-1:0];
      end
      if (global_write[GLOBAL_LOCK_MISC]) begin
        global_q.plateau_shift <= write_data[MISC_PLATEAU_SHIFT+:$bits(global_q.plateau_shift)];
        global_q.acq_timeout   <= write_data[MISC_ACQ_TIMEOUT+:$bits(global_q.acq_timeout)];
      end
      if (global_write[GLOBAL_SAT_LIMIT]) begin
        global_q.sat_limit <= write_data[$bits(global_q.sat_limit)-1:0];
      end
      if (global_write[GLOBAL_AGC_FAST]) begin
        global_q.agc_fast_len   <= write_data[FAST_LEN+:AID_COUNT_W];
        global_q.agc_fast_shift <= write_data[FAST_SHIFT+:$bits(global_q.agc_fast_shift)];
      end
      if (global_write[GLOBAL_EQ_HOLD]) begin
        global_q.eq_hold <= write_data[AID_COUNT_W-1:0];
      end
      if (global_write[GLOBAL_PLATEAU]) begin
        global_q.plateau_arm     <= write_data[PLATEAU_ARM+:PLATEAU_ARM_W];
        global_q.plateau_horizon <= write_data[PLATEAU_HORIZON+:$bits(global_q.plateau_horizon)];
      end
      if (global_write[GLOBAL_SEARCH]) begin
        global_q.search_en    <= write_data[SEARCH_EN];
        global_q.search_ring  <= write_data[SEARCH_RING];
        global_q.search_start <= write_data[SEARCH_START+:SEARCH_START_W];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Symbol counters
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0] symbols_q;
  logic [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0] applied_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbols_q <= '0;
      applied_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (enable_accept[c] || chan_reset_q[c]) begin
          symbols_q[c] <= '0;
        end else if (picked[c]) begin
          symbols_q[c] <= symbols_q[c] + 1'b1;
        end
        if (commit_applied[c] || init_applied[c]) begin
          applied_q[c] <= symbols_q[c];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pick
  // --------------------------------------------------------------------------
  always_comb begin
    pick_ctl = '0;
    pick_ctl.gen = gen_q[pick.channel];
    pick_ctl.commit = pick.valid && pending_q[pick.channel];
    pick_ctl.cfg = pending_q[pick.channel] ? pending_cfg_q[pick.channel] : active_q[pick.channel];
    if (!pick.valid) begin
      pick_ctl.init = INIT_NONE;
    end else if (init_full_q[pick.channel]) begin
      pick_ctl.init = INIT_FULL;
    end else if (init_reacq_q[pick.channel] || mode_change[pick.channel]) begin
      pick_ctl.init = INIT_REACQ;
    end else begin
      pick_ctl.init = INIT_NONE;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign cfg.chan            = active_q;
  assign cfg.stat            = static_q;
  assign cfg.glb             = global_q;
  assign chan_ctl.active     = enabled_q;
  assign chan_ctl.chan_reset = chan_reset_q;
  assign chan_ctl.gen        = gen_q;
  assign pending             = pending_q;
  assign init_requested      = init_full_q | init_reacq_q;
  assign rate_cap            = rate_cap_q;
  assign symbols             = symbols_q;
  assign applied             = applied_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      shadow_rate[c]  = shadow_q[c].rate;
      current_rate[c] = pending_q[c] ? pending_cfg_q[c].rate : active_q[c].rate;
      chan_words[c]   = '0;
      for (int unsigned word = 0; word < CFG_WORDS; word++) begin
        chan_words[c][CHAN_CFG0+word]    = cfg_word(shadow_q[c], word);
        chan_words[c][CHAN_ACTIVE0+word] = cfg_word(active_q[c], word);
      end
      chan_words[c][CHAN_PART][PART_BASE+:SAMPLE_ADDR_W] = static_q[c].part_base;
      chan_words[c][CHAN_PART][PART_SIZE+:PART_SIZE_W] = static_q[c].part_size;
      chan_words[c][CHAN_FRONT][FRONT_AGC_SHIFT+:$bits(static_q[c].agc_shift)] =
          static_q[c].agc_shift;
      chan_words[c][CHAN_FRONT][FRONT_TR_KP+:$bits(static_q[c].tr_kp)] = static_q[c].tr_kp;
      chan_words[c][CHAN_FRONT][FRONT_TR_KI+:$bits(static_q[c].tr_ki)] = static_q[c].tr_ki;
    end
  end

  always_comb begin
    global_words = '0;
    global_words[GLOBAL_RATE_CAP][RATE_SUM_W-1:0] = rate_cap_q;
    global_words[GLOBAL_BLOCK_TIMEOUT][$bits(global_q.block_timeout)-1:0] = global_q.block_timeout;
    global_words[GLOBAL_AGC_TARGET][AGC_TARGET_W-1:0] = global_q.agc_target;
    global_words[GLOBAL_LOCK_VAR][$bits(global_q.lock_var)-1:0] = global_q.lock_var;
    global_words[GLOBAL_UNLOCK_VAR][$bits(global_q.unlock_var)-1:0] = global_q.unlock_var;
    global_words[GLOBAL_LOCK_PWR][$bits(global_q.lock_pwr)-1:0] = global_q.lock_pwr;
    global_words[GLOBAL_UNLOCK_PWR][$bits(global_q.unlock_pwr)-1:0] = global_q.unlock_pwr;
    global_words[GLOBAL_LOCK_MISC][MISC_PLATEAU_SHIFT+:$bits(global_q.plateau_shift)] =
        global_q.plateau_shift;
    global_words[GLOBAL_LOCK_MISC][MISC_ACQ_TIMEOUT+:$bits(global_q.acq_timeout)] =
        global_q.acq_timeout;
    global_words[GLOBAL_SAT_LIMIT][$bits(global_q.sat_limit)-1:0] = global_q.sat_limit;
    global_words[GLOBAL_AGC_FAST][FAST_LEN+:AID_COUNT_W] = global_q.agc_fast_len;
    global_words[GLOBAL_AGC_FAST][FAST_SHIFT+:$bits(global_q.agc_fast_shift)] =
        global_q.agc_fast_shift;
    global_words[GLOBAL_EQ_HOLD][AID_COUNT_W-1:0] = global_q.eq_hold;
    global_words[GLOBAL_PLATEAU][PLATEAU_ARM+:PLATEAU_ARM_W] = global_q.plateau_arm;
    global_words[GLOBAL_PLATEAU][PLATEAU_HORIZON+:$bits(global_q.plateau_horizon)] =
        global_q.plateau_horizon;
    global_words[GLOBAL_SEARCH][SEARCH_EN] = global_q.search_en;
    global_words[GLOBAL_SEARCH][SEARCH_RING] = global_q.search_ring;
    global_words[GLOBAL_SEARCH][SEARCH_START+:SEARCH_START_W] = global_q.search_start;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  pending_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (pending_q & ~enabled_q) == '0);

  init_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((init_full_q | init_reacq_q) & ~enabled_q) == '0);

  one_commit_per_pick :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(commit_applied));

  pick_applies_own_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_ctl.commit |-> commit_applied[pick.channel]);

  mode_commit_initializes :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_ctl.commit && (pick_ctl.cfg.loop_mode != active_q[pick.channel].loop_mode
                   || pick_ctl.cfg.qam != active_q[pick.channel].qam) |->
                   pick_ctl.init != INIT_NONE);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel_assertions
    gen_advances_on_reset :
    assert property (@(posedge clk) disable iff (!rst_n) chan_reset_q[c] |=> gen_q[c] == $past(
        gen_q[c]
    ) + 1'b1);

    gen_holds_otherwise :
    assert property (@(posedge clk) disable iff (!rst_n) !chan_reset_q[c] |=> gen_q[c] == $past(
        gen_q[c]
    ));

    reset_is_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) chan_reset_q[c] |=> !chan_reset_q[c]);

    enable_needs_disabled :
    assert property (@(posedge clk) disable iff (!rst_n) enable_accept[c] |-> !enabled_q[c]);

    commit_needs_enabled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     commit_accept[c] |-> enabled_q[c] && !pending_q[c]);

    admitted_rates_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     enabled_q[c] |-> current_rate[c] >= RATE_MIN && current_rate[c] <= RATE_MAX);

    pending_set_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pending_q[c] && !commit_accept[c] |=> $stable(
        pending_cfg_q[c]
    ));
  end
`endif

endmodule
