// ============================================================================
// tb_sal_model.sv: model check against the Python reference vectors
// ============================================================================

module tb_sal_model;

  import sal_pkg::*;
  import sal_model_pkg::*;

  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned FE_FIELDS = 12;
  localparam int unsigned ENGINE_SCALARS = 70;
  localparam int unsigned ENGINE_FIELDS = ENGINE_SCALARS + 4 * MODEL_TAPS;

  localparam string FE_NAMES[FE_FIELDS] = '{
      "count",
      "y0.i",
      "y0.q",
      "y1.i",
      "y1.q",
      "gain",
      "frac",
      "need",
      "on_time",
      "integ",
      "step_adj",
      "agc_count"
  };
  localparam int unsigned CHAIN_FIELDS = 8;
  localparam string CHAIN_NAMES[CHAIN_FIELDS] = '{
      "symbols",
      "hard_i",
      "hard_q",
      "soft_i",
      "soft_q",
      "lock",
      "flags",
      "theta"
  };
  localparam string ENGINE_NAMES[ENGINE_SCALARS] = '{
      "index",
      "init",
      "sat_count",
      "z.i",
      "z.q",
      "theta_in",
      "cos",
      "sin",
      "zd.i",
      "zd.q",
      "hard_i",
      "hard_q",
      "soft_i",
      "soft_q",
      "flags",
      "eps",
      "lock",
      "declare",
      "window_end",
      "window_pwr",
      "window_flags",
      "hold",
      "pi_loop",
      "pwr_stat",
      "armed",
      "lock_now",
      "seeded",
      "searching",
      "capture_done",
      "search_bin",
      "seed_applied",
      "theta",
      "integ",
      "pend_err.i",
      "pend_err.q",
      "pend_flags",
      "pend_mu",
      "pend_leak",
      "locked",
      "tracking",
      "win_count",
      "eps_sum",
      "eps_sq_sum",
      "var_sum",
      "pwr64",
      "trial_pos64",
      "trial_neg64",
      "pwr256",
      "pwr_hist[0]",
      "pwr_hist[1]",
      "pwr_hist[2]",
      "pwr_hist[3]",
      "age",
      "sat_sum",
      "flag_sum",
      "lock_run",
      "bad_run",
      "trial_run",
      "acq_windows",
      "eps_mean",
      "cap_sum.i",
      "cap_sum.q",
      "cap_word[0].i",
      "cap_word[0].q",
      "cap_word[1].i",
      "cap_word[1].q",
      "cap_word[2].i",
      "cap_word[2].q",
      "seeded",
      "seed_bin"
  };

  localparam string COVER_NAMES[33] = '{
      "declare",
      "locked",
      "saturation",
      "flags clear",
      "reacquire",
      "theta wrap",
      "auto tracking",
      "trk mode",
      "acq mode",
      "auto gain1 mode",
      "auto gear shift",
      "integrator seed",
      "equalizer hold",
      "plateau armed",
      "plateau declare",
      "rotated declare",
      "unlock declare",
      "tracking cleared",
      "trk declare",
      "trial lag",
      "variance shift",
      "mode reacquire",
      "deposit",
      "deposit at pick",
      "reserved qam",
      "fast start",
      "search capture",
      "search seed",
      "search seed locked",
      "search off",
      "gain1 increment lock",
      "timing integrator limit",
      "timing step limit"
  };

  string       vectors;
  int unsigned errors;

  function automatic int open_file(input string name, input string mode);
    int handle;
    handle = $fopen({vectors, "/", name}, mode);
    if (handle == 0) begin
      $fatal(1, "FAIL: cannot open %s/%s", vectors, name);
    end
    return handle;
  endfunction

  function automatic void note_error(input string message);
    errors++;
    $display("MISMATCH %s", message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
  endfunction

  // ==========================================================================
  // Front end
  // ==========================================================================
  // Register reset values, with the front-end settings of an R record
  function automatic global_cfg_t front_global(input int values[6]);
    global_cfg_t value;
    value = model_reset_global();
    value.agc_target = AGC_TARGET_W'(values[0]);
    value.agc_fast_len = AID_COUNT_W'(values[4]);
    value.agc_fast_shift = 5'(values[5]);
    return value;
  endfunction

  // The same raw samples go through a front-end model alone and through a
  // whole channel model
  task automatic check_front_end(output int unsigned samples, output int unsigned outputs,
                                 output int unsigned chained, ref int unsigned seen[string]);
    int              stim;
    int              golden;
    int              golden_chain;
    string           kind;
    int              values       [           6];
    longint          got          [   FE_FIELDS];
    longint          want;
    longint          chain_got    [CHAIN_FIELDS];
    t2_t             produced     [           $];
    sal_fe_model     fe;
    sal_chan_model   channel;
    chan_static_t    stat;
    sal_eng_result_t results      [           $];
    fe_state_t       state;

    stim = open_file("fe_in.txt", "r");
    golden = open_file("fe_exp.txt", "r");
    golden_chain = open_file("chan_exp.txt", "r");
    samples = 0;
    outputs = 0;
    chained = 0;
    while ($fscanf(
        stim, "%s", kind
    ) == 1) begin
      if (kind == "R") begin
        void'($fscanf(
            stim,
            "%d %d %d %d %d %d",
            values[0],
            values[1],
            values[2],
            values[3],
            values[4],
            values[5]
        ));
        fe = new(values[0], values[1], values[2], values[3], values[4], values[5]);
        stat = '0;
        stat.agc_shift = 5'(values[1]);
        stat.tr_kp = 5'(values[2]);
        stat.tr_ki = 5'(values[3]);
        channel = new(stat, front_global(values), model_reset_cfg());
        if (values[4] != 0) seen["fast start"]++;
        continue;
      end
      if (kind != "X") begin
        $fatal(1, "FAIL: fe_in.txt record %s", kind);
      end
      void'($fscanf(stim, "%d %d", values[0], values[1]));
      produced.delete();
      fe.push_sample(values[0], values[1], produced);
      state  = fe.state();

      got[0] = longint'(produced.size());
      for (int k = 0; k < 2; k++) begin
        got[1+2*k] = k < produced.size() ? sext(64'(produced[k].i), T2_W) : 0;
        got[2+2*k] = k < produced.size() ? sext(64'(produced[k].q), T2_W) : 0;
      end
      got[5]  = zext(64'(state.gain), AGC_GAIN_W);
      got[6]  = zext(64'(state.frac), NCO_W);
      got[7]  = zext(64'(state.need), 2);
      got[8]  = zext(64'(state.on_time), 1);
      got[9]  = sext(64'(state.integ), TR_INTEG_W);
      got[10] = sext(64'(state.step_adj), TR_INTEG_W);
      got[11] = zext(64'(state.agc_count), AID_COUNT_W);
      if (fe.integ == TR_INTEG_LIMIT_MODEL || fe.integ == -TR_INTEG_LIMIT_MODEL) begin
        seen["timing integrator limit"]++;
      end
      if (fe.step_adj == TR_STEP_LIMIT_MODEL || fe.step_adj == -TR_STEP_LIMIT_MODEL) begin
        seen["timing step limit"]++;
      end
      if (state.hist[0].i != T2_W'(fe.hist_i[0]) || state.prev.q != T2_W'(fe.prev_q)
          || state.mid.i != T2_W'(fe.mid_i) || state.hist[3].q != T2_W'(fe.hist_q[3])) begin
        $fatal(1, "FAIL: packed front-end state disagrees with the model fields");
      end
      for (int f = 0; f < FE_FIELDS; f++) begin
        if ($fscanf(golden, "%d", want) != 1) begin
          $fatal(1, "FAIL: fe_exp.txt ends early at sample %0d", samples);
        end
        if (got[f] != want) begin
          note_error(
              $sformatf(
              "front end sample %0d %s expected %0d got %0d", samples, FE_NAMES[f], want, got[f]));
        end
      end

      results.delete();
      channel.push_sample(values[0], values[1], results);
      chain_got = '{default: 0};
      chain_got[0] = longint'(results.size());
      if (results.size() != 0) begin
        chain_got[1] = zext(64'(results[$].symbol.hard_i), LEVEL_W);
        chain_got[2] = zext(64'(results[$].symbol.hard_q), LEVEL_W);
        chain_got[3] = sext(64'(results[$].symbol.soft_i), SOFT_W);
        chain_got[4] = sext(64'(results[$].symbol.soft_q), SOFT_W);
        chain_got[5] = zext(64'(results[$].symbol.lock), 1);
        chain_got[6] = zext(64'(results[$].flags), 2);
        chain_got[7] = zext(64'(results[$].theta_after), PHASE_W);
      end
      for (int f = 0; f < CHAIN_FIELDS; f++) begin
        if ($fscanf(golden_chain, "%d", want) != 1) begin
          $fatal(1, "FAIL: chan_exp.txt ends early at sample %0d", samples);
        end
        if (chain_got[f] != want) begin
          note_error($sformatf(
                     "channel sample %0d %s expected %0d got %0d",
                     samples,
                     CHAIN_NAMES[f],
                     want,
                     chain_got[f]
                     ));
        end
      end
      samples++;
      outputs += produced.size();
      chained += results.size();
    end
    $fclose(stim);
    $fclose(golden);
    $fclose(golden_chain);
  endtask

  // ==========================================================================
  // Engine
  // ==========================================================================
  function automatic void engine_values(input sal_eng_result_t r, input sal_engine_model engine,
                                        ref longint got[ENGINE_FIELDS]);
    chan_state_t s;
    s = r.state;
    got = '{default: 0};
    got[0] = longint'(r.index);
    got[1] = longint'(r.init);
    got[2] = zext(64'(r.sat_count), SAT_COUNT_W);
    got[3] = sext(64'(r.z.i), Z_W);
    got[4] = sext(64'(r.z.q), Z_W);
    got[5] = zext(64'(r.theta_before), PHASE_W);
    got[6] = sext(64'(r.phasor_cos), 16);
    got[7] = sext(64'(r.phasor_sin), 16);
    got[8] = sext(64'(r.zd.i), Z_W);
    got[9] = sext(64'(r.zd.q), Z_W);
    got[10] = zext(64'(r.symbol.hard_i), LEVEL_W);
    got[11] = zext(64'(r.symbol.hard_q), LEVEL_W);
    got[12] = sext(64'(r.symbol.soft_i), SOFT_W);
    got[13] = sext(64'(r.symbol.soft_q), SOFT_W);
    got[14] = zext(64'(r.flags), 2);
    got[15] = sext(64'(r.eps), 16);
    got[16] = zext(64'(r.symbol.lock), 1);
    got[17] = zext(64'(r.declare), 1);
    got[18] = zext(64'(r.window_end), 1);
    got[19] = zext(64'(r.window_pwr), PWR256_W);
    got[20] = zext(64'(r.window_flags), 10);
    got[21] = zext(64'(r.hold), 1);
    got[22] = zext(64'(r.pi_loop), 1);
    got[23] = zext(64'(r.pwr_stat), 1);
    got[24] = zext(64'(r.armed), 1);
    got[25] = zext(64'(r.lock_now), 1);
    got[26] = zext(64'(r.seeded), 1);
    got[27] = zext(64'(r.searching), 1);
    got[28] = zext(64'(r.capture_done), 1);
    got[29] = sext(64'(r.search_bin), SEARCH_N_W);
    got[30] = zext(64'(r.seed_applied), 1);
    got[31] = zext(64'(s.theta), PHASE_W);
    got[32] = zext(64'(s.integ), PHASE_W);
    got[33] = sext(64'(s.pend_err.i), ERR_W);
    got[34] = sext(64'(s.pend_err.q), ERR_W);
    got[35] = zext(64'(s.pend_flags), 2);
    got[36] = zext(64'(s.pend_mu), 5);
    got[37] = zext(64'(s.pend_leak), 4);
    got[38] = zext(64'(s.locked), 1);
    got[39] = zext(64'(s.tracking), 1);
    got[40] = zext(64'(s.win_count), 8);
    got[41] = sext(64'(s.eps_sum), 22);
    got[42] = zext(64'(s.eps_sq_sum), 29);
    got[43] = zext(64'(s.var_sum), 26);
    got[44] = zext(64'(s.pwr64), 28);
    got[45] = zext(64'(s.trial_pos64), 28);
    got[46] = zext(64'(s.trial_neg64), 28);
    got[47] = zext(64'(s.pwr256), PWR256_W);
    got[48] = zext(64'(s.pwr_hist[0]), PWR256_W);
    got[49] = zext(64'(s.pwr_hist[1]), PWR256_W);
    got[50] = zext(64'(s.pwr_hist[2]), PWR256_W);
    got[51] = zext(64'(s.pwr_hist[3]), PWR256_W);
    got[52] = zext(64'(s.age), AGE_W);
    got[53] = zext(64'(s.sat_sum), 16);
    got[54] = zext(64'(s.flag_sum), 10);
    got[55] = zext(64'(s.lock_run), 2);
    got[56] = zext(64'(s.bad_run), 2);
    got[57] = zext(64'(s.trial_run), 2);
    got[58] = zext(64'(s.acq_windows), 8);
    got[59] = sext(64'(s.eps_mean), EPS_MEAN_W);
    got[60] = sext(64'(s.cap_sum.i), CAPTURE_SUM_W);
    got[61] = sext(64'(s.cap_sum.q), CAPTURE_SUM_W);
    for (int j = 0; j < CAPTURE_PER_WORD - 1; j++) begin
      got[62+2*j] = sext(64'(s.cap_word[j].i), CAPTURE_W);
      got[63+2*j] = sext(64'(s.cap_word[j].q), CAPTURE_W);
    end
    got[68] = zext(64'(s.seeded), 1);
    got[69] = sext(64'(s.seed_bin), SEARCH_N_W);
    for (int j = 0; j < MODEL_TAPS; j++) begin
      got[ENGINE_SCALARS+2*j] = engine.tap_i[j];
      got[ENGINE_SCALARS+2*j+1] = engine.tap_q[j];
      got[ENGINE_SCALARS+2*MODEL_TAPS+2*j] = engine.delay_i[j];
      got[ENGINE_SCALARS+2*MODEL_TAPS+2*j+1] = engine.delay_q[j];
    end
  endfunction

  function automatic string engine_name(input int unsigned field);
    if (field < ENGINE_SCALARS) begin
      return ENGINE_NAMES[field];
    end
    if (field < ENGINE_SCALARS + 2 * MODEL_TAPS) begin
      return $sformatf("tap[%0d].%s", (field - ENGINE_SCALARS) / 2,
                       field % 2 == ENGINE_SCALARS % 2 ? "i" : "q");
    end
    return $sformatf(
        "delay[%0d].%s",
        (field - ENGINE_SCALARS - 2 * MODEL_TAPS) / 2,
        field % 2 == ENGINE_SCALARS % 2 ? "i" : "q"
    );
  endfunction

  function automatic void read_values(input int stim, input string kind, input int unsigned count,
                                      ref int values[96]);
    for (int unsigned k = 0; k < count; k++) begin
      if ($fscanf(stim, "%d", values[k]) != 1) begin
        $fatal(1, "FAIL: eng_in.txt record %s has fewer than %0d values", kind, count);
      end
    end
  endfunction

  task automatic check_engine(output int unsigned symbols, ref int unsigned seen[string]);
    int                            stim;
    int                            golden;
    string                         kind;
    int                            values       [           96];
    longint                        got          [ENGINE_FIELDS];
    longint                        want;
    chan_static_t                  stat;
    global_cfg_t                   glb;
    chan_cfg_t                     cfg;
    t2_t                           older;
    t2_t                           newer;
    sal_chan_model                 channel;
    sal_eng_result_t               result;
    sal_deposit_t                  deposit;
    tap_t                          readback     [   MODEL_TAPS];
    bit                            changing;
    bit                            was_locked;
    bit                            was_seeded;
    bit                            seed_symbol;
    bit                            was_tracking;
    bit                            window_end64;
    longint                        lag;
    longint                        var_shift;
    logic            [PHASE_W-1:0] increment;

    stim = open_file("eng_in.txt", "r");
    golden = open_file("eng_exp.txt", "r");
    stat = '0;
    glb = model_reset_global();
    cfg = '0;
    channel = new(stat, glb, cfg);
    symbols = 0;
    while ($fscanf(
        stim, "%s", kind
    ) == 1) begin
      case (kind)
        "G": begin
          read_values(stim, kind, 13, values);
          glb.lock_var = 24'(values[0]);
          glb.unlock_var = 26'(values[1]);
          glb.lock_pwr = 28'(values[2]);
          glb.unlock_pwr = 30'(values[3]);
          glb.plateau_shift = 4'(values[4]);
          glb.sat_limit = 16'(values[5]);
          glb.acq_timeout = 8'(values[6]);
          glb.eq_hold = AID_COUNT_W'(values[7]);
          glb.plateau_arm = PLATEAU_ARM_W'(values[8]);
          glb.plateau_horizon = 3'(values[9]);
          glb.search_en = values[10] != 0;
          glb.search_ring = values[11] != 0;
          glb.search_start = SEARCH_START_W'(values[12]);
          channel.set_global(glb);
        end
        "C": begin
          read_values(stim, kind, 11, values);
          cfg.qam = qam_e'(values[0]);
          cfg.mu_acq = 5'(values[1]);
          cfg.mu_trk = 5'(values[2]);
          cfg.leak = 4'(values[3]);
          cfg.ref_tap = TAP_IDX_W'(values[4]);
          cfg.loop_mode = loop_mode_e'(values[5]);
          cfg.loop_kp = 4'(values[6]);
          cfg.loop_ki = 5'(values[7]);
          cfg.acq_kp = 4'(values[8]);
          cfg.acq_ki = 5'(values[9]);
          cfg.auto_reacq = values[10] != 0;
          channel.apply_cfg(cfg);
        end
        "I": begin
          read_values(stim, kind, 1, values);
          channel.apply_init(init_e'(values[0]));
        end
        "D": begin
          read_values(stim, kind, 5, values);
          deposit.write_phase = values[1] != 0;
          deposit.theta = PHASE_W'(values[2]);
          deposit.integ = PHASE_W'(values[3]);
          deposit.write_taps = values[4] != 0;
          if (deposit.write_taps) begin
            int tap_values[96];
            read_values(stim, kind, 2 * MODEL_TAPS, tap_values);
            for (int j = 0; j < MODEL_TAPS; j++) begin
              deposit.taps[j].i = TAP_W'(tap_values[2*j]);
              deposit.taps[j].q = TAP_W'(tap_values[2*j+1]);
            end
          end
          if (values[0] != 0) begin
            channel.schedule_deposit(deposit, channel.symbols);
            seen["deposit at pick"]++;
          end else begin
            channel.deposit(deposit);
            seen["deposit"]++;
            channel.read_taps(readback);
            if (deposit.write_taps && readback != deposit.taps) begin
              note_error($sformatf("taps read after the deposit before symbol %0d differ", symbols
                         ));
            end
          end
        end
        "S": begin
          void'($fscanf(stim, "%d %d %d %d", values[0], values[1], values[2], values[3]));
          older = '{i: T2_W'(values[0]), q: T2_W'(values[1])};
          newer = '{i: T2_W'(values[2]), q: T2_W'(values[3])};
          was_locked = channel.engine.st.locked;
          was_seeded = channel.engine.st.seeded;
          seed_symbol = longint'(channel.engine.st.age) == longint'(glb.search_start)
              + longint'(SEARCH_SYMBOLS) - 1 + longint'(SEED_LATENCY);
          was_tracking = channel.engine.st.tracking;
          window_end64 = channel.engine.st.win_count[5:0] == 6'd63;
          lag = sext(64'(channel.engine.st.eps_mean), EPS_MEAN_W);
          changing = channel.cfg_due && (channel.cfg_next.loop_mode != channel.cfg.loop_mode
              || channel.cfg_next.qam != channel.cfg.qam);
          result = channel.push_pair(older, newer);
          engine_values(result, channel.engine, got);
          for (int f = 0; f < ENGINE_FIELDS; f++) begin
            if ($fscanf(golden, "%d", want) != 1) begin
              $fatal(1, "FAIL: eng_exp.txt ends early at symbol %0d", symbols);
            end
            if (got[f] != want) begin
              note_error(
                  $sformatf(
                  "engine symbol %0d %s expected %0d got %0d", symbols, engine_name(f), want, got[f]
                  ));
            end
          end
          // Gain-one form against the running sum of detector outputs and
          // the fixed increment, searching or not, and the seed of an
          // unlocked channel only
          increment = channel.cfg.loop_mode == LOOP_AUTO_GAIN1 ? result.integ_before : '0;
          if (!result.pi_loop && result.theta_after
              != PHASE_W'(result.theta_before + PHASE_W'(longint'(result.eps) * 256) + increment))
              begin
            note_error($sformatf("engine symbol %0d theta is not the running sum of eps", symbols));
          end
          seed_symbol = seed_symbol && result.searching && result.init == INIT_NONE;
          if (result.seed_applied && (!seed_symbol || was_locked)) begin
            note_error($sformatf("engine symbol %0d seeds outside an unlocked seed symbol", symbols
                       ));
          end
          if (result.seed_applied && !result.seeded && result.state.integ != sal_search_model::seed(
                  result.state.seed_bin
              )) begin
            note_error($sformatf("engine symbol %0d integ is not the seed", symbols));
          end
          if (seed_symbol && was_locked && result.state.seeded != was_seeded) begin
            note_error($sformatf("engine symbol %0d seeds a locked channel", symbols));
          end
          if (result.capture_done) seen["search capture"]++;
          if (result.seed_applied) seen["search seed"]++;
          if (seed_symbol && was_locked) seen["search seed locked"]++;
          if (!glb.search_en && (channel.cfg.loop_mode == LOOP_AUTO
              || channel.cfg.loop_mode == LOOP_AUTO_GAIN1)) begin
            seen["search off"]++;
          end
          if (result.seeded && result.state.seeded && result.integ_before != '0) begin
            seen["gain1 increment lock"]++;
          end
          if (result.declare) seen["declare"]++;
          if (result.symbol.lock) seen["locked"]++;
          if (result.sat_count != 0) seen["saturation"]++;
          if (result.state.pend_flags == 2'b00) seen["flags clear"]++;
          if (result.init == INIT_REACQ) seen["reacquire"]++;
          if (result.theta_after < result.theta_before && result.eps > 0) seen["theta wrap"]++;
          if (channel.cfg.loop_mode == LOOP_AUTO && result.state.tracking) seen["auto tracking"]++;
          if (channel.cfg.loop_mode == LOOP_TRK) seen["trk mode"]++;
          if (channel.cfg.loop_mode == LOOP_ACQ) seen["acq mode"]++;
          if (channel.cfg.loop_mode == LOOP_AUTO_GAIN1) seen["auto gain1 mode"]++;
          if (channel.cfg.loop_mode == LOOP_AUTO && result.lock_now) seen["auto gear shift"]++;
          if (result.seeded) seen["integrator seed"]++;
          if (result.hold) seen["equalizer hold"]++;
          if (result.armed) seen["plateau armed"]++;
          if (result.armed && result.declare) seen["plateau declare"]++;
          if (result.declare && !result.window_end) seen["rotated declare"]++;
          if (was_locked && result.init == INIT_NONE && result.declare) seen["unlock declare"]++;
          if (changing && result.init == INIT_REACQ) seen["mode reacquire"]++;
          if (result.declare && result.state.tracking != (channel.cfg.loop_mode == LOOP_TRK)) begin
            note_error($sformatf(
                       "engine symbol %0d declares with tracking at %0b in loop mode %s",
                       symbols,
                       result.state.tracking,
                       channel.cfg.loop_mode.name()
                       ));
          end
          if (result.declare && result.init == INIT_NONE && !channel.cfg.auto_reacq
              && channel.cfg.loop_mode == LOOP_TRK) begin
            seen["trk declare"]++;
          end
          if (result.declare && result.init == INIT_NONE && was_tracking && !channel.cfg.auto_reacq
              && channel.cfg.loop_mode != LOOP_TRK) begin
            seen["tracking cleared"]++;
          end
          if (!result.pi_loop && lag != 0 && result.init == INIT_NONE) seen["trial lag"]++;
          var_shift = QAM_VAR_SHIFT_MODEL[qam_code(channel.cfg.qam)];
          if (window_end64 && result.init == INIT_NONE && !result.pwr_stat && var_shift != 0) begin
            seen["variance shift"]++;
          end
          if (int'(channel.cfg.qam) > 4) seen["reserved qam"]++;
          symbols++;
        end
        default: $fatal(1, "FAIL: eng_in.txt record %s", kind);
      endcase
    end
    if ($fscanf(golden, "%d", want) == 1) begin
      $fatal(1, "FAIL: eng_exp.txt has more symbols than eng_in.txt");
    end
    $fclose(stim);
    $fclose(golden);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned samples;
    int unsigned outputs;
    int unsigned chained;
    int unsigned symbols;
    int unsigned seen[string];
    int unsigned min_samples;
    int unsigned min_symbols;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      $fatal(1, "FAIL: +vectors=DIR not given");
    end
    check_front_end(samples, outputs, chained, seen);
    $display("front end: %0d samples, %0d T/2 outputs, %0d symbols end to end", samples, outputs,
             chained);
    check_engine(symbols, seen);
    $display("engine: %0d symbols", symbols);
    foreach (seen[name]) begin
      $display("  %-14s %0d", name, seen[name]);
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    foreach (COVER_NAMES[k]) begin
      if (!seen.exists(COVER_NAMES[k])) begin
        $fatal(1, "FAIL: vectors never reach %s", COVER_NAMES[k]);
      end
    end
    if (!$value$plusargs("min_samples=%d", min_samples)) begin
      min_samples = 20000;
    end
    if (!$value$plusargs("min_symbols=%d", min_symbols)) begin
      min_symbols = 60000;
    end
    if (samples < min_samples || symbols < min_symbols) begin
      $fatal(1, "FAIL: only %0d samples and %0d symbols checked", samples, symbols);
    end
    $display("PASS");
    $finish;
  end

endmodule
