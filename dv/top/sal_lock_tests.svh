// ============================================================================
// sal_lock_tests.svh: lock detector tests of the gain-one modes
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
localparam longint unsigned HOLD_LIMIT = 2000;
localparam longint unsigned CONVERGE_SYMBOL = 2500;

// The false state is forced two windows after lock, before the first
// 256-symbol window of the lock ends.
localparam longint unsigned GAIN1_SETTLE = 128;
localparam logic [11:0] REG_LOCK_VAR = 12'h044;

function automatic bit lock_is_test();
  return test_name inside {"noise_hiqam", "declare_gain1", "acq_lag72", "false_conv"};
endfunction

// ==========================================================================
// Configuration
// ==========================================================================
// noise_hiqam and false_conv alternate ACQ and AUTO_GAIN1 over their
// channels. declare_gain1 runs AUTO_GAIN1 with auto_reacq clear, the first
// two channels given the taps state and the others a burst of noise.
function automatic void lock_configure();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    case (test_name)
      "noise_hiqam": begin
        acq_role[c] = ROLE_NOISE;
        acq_start_mode[c] = c % 2 == 0 ? LOOP_ACQ : LOOP_AUTO_GAIN1;
      end
      "declare_gain1": begin
        acq_role[c] = c < 2 ? ROLE_ROTATE_LOCKED : ROLE_NOISE_BURST;
        acq_start_mode[c] = LOOP_AUTO_GAIN1;
        stim[c].cfg0[24] = 1'b0;
      end
      "acq_lag72": begin
        acq_role[c] = ROLE_ROTATE_LOCKED;
        acq_start_mode[c] = LOOP_ACQ;
      end
      default: begin
        acq_role[c] = ROLE_ROTATE_ACQ;
        acq_start_mode[c] = c % 2 == 0 ? LOOP_ACQ : LOOP_AUTO_GAIN1;
      end
    endcase
  end
endfunction

// ==========================================================================
// Helpers
// ==========================================================================
// A declaration at a 64-symbol boundary that follows one rotated window is
// taken as the rotated-grid rule. The trace holds the state after each
// symbol, so the run count is read from the symbol before.
function automatic string lock_rule(input int unsigned channel, input longint unsigned index);
  chan_state_t prior;
  chan_state_t later;
  if (index == 0) begin
    return "unknown";
  end
  prior = board.trace[channel][index-1].state;
  later = board.trace[channel][index].state;
  if (prior.trial_run == 2'd1 && later.win_count[5:0] == 6'd0) begin
    return "rotated_grid";
  end
  if (board.trace[channel][index].window_end && prior.bad_run == 2'd1) begin
    return prior.locked ? "unlock" : "plateau";
  end
  return "saturation_or_timeout";
endfunction

function automatic longint lock_next_rise(input int unsigned channel, input longint unsigned from);
  foreach (acq_rises[channel][k]) begin
    if (acq_rises[channel][k] >= from) begin
      return longint'(acq_rises[channel][k]);
    end
  end
  return -1;
endfunction

// Rotation of the 256-symbol window ending at last, printed only
function automatic void lock_print_window(input int unsigned channel, input longint unsigned last,
                                          input string label);
  real degrees;
  real strength;
  if (last < 255 || last >= 64'(board.trace[channel].size())) begin
    return;
  end
  acq_window_rotation(channel, last, degrees, strength);
  $display("MEASURE ch%02d %s window_end %0d rotation %0.1f off_grid %0.1f strength %0.2f",
           channel, label, last, degrees, acq_off_grid(degrees), strength);
endfunction

// ==========================================================================
// Noise on the denser constellations
// ==========================================================================
// Every lock shown on noise must end in a declaration within HOLD_LIMIT
// symbols of its first locked symbol.
task automatic test_noise_hiqam();
  longint unsigned total;
  longint declared;
  longint unsigned held;

  acq_start();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] != ROLE_NOISE) begin
      continue;
    end
    total = 64'(board.trace[c].size());
    $display(
        "OUTCOME ch%02d qam %0d mode %s symbols %0d locks %0d declarations %0d locked_at_end %0d",
        c, stim[c].constellation, acq_start_mode[c].name(), total, acq_rises[c].size(),
        acq_declares(c), acq_lock_shown[c]);
    foreach (acq_rises[c][k]) begin
      declared = acq_next_declare(c, acq_rises[c][k]);
      held = declared >= 0 ? 64'(declared) - acq_rises[c][k] : total - acq_rises[c][k];
      $display("MEASURE ch%02d noise_lock from %0d held %0d symbols, %s", c, acq_rises[c][k], held,
               declared >= 0 ? $sformatf("declared at %0d by %s", declared, lock_rule(
                                         c, 64'(declared))) : "not declared");
      if (held > HOLD_LIMIT) begin
        acq_fail($sformatf(
                 "channel %0d (%0d-QAM noise, %s): lock from symbol %0d held %0d symbols",
                 c,
                 stim[c].constellation,
                 acq_start_mode[c].name(),
                 acq_rises[c][k],
                 held
                 ));
      end
    end
  end
endtask

// ==========================================================================
// Declaration in AUTO_GAIN1 with auto_reacq clear
// ==========================================================================
// After the declaration the channel must run the gain-one form (STATUS
// tracking clear, no PI symbol) until it locks again, and that lock must
// hold for HOLD_LIMIT symbols without a declaration, on the grid. A taps
// state may instead be pulled back to the grid.
task automatic test_declare_gain1();
  int unsigned phase[NUM_CHANNELS];
  logic [31:0] saved[NUM_CHANNELS][$];
  logic [31:0] status[NUM_CHANNELS];
  longint declared[NUM_CHANNELS];
  bit pending;
  longint unsigned index;
  longint found;
  string alt_dir;

  if (!$value$plusargs("stim_alt=%s", alt_dir)) begin
    fail("declare_gain1 needs +stim_alt with the noise streams");
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    phase[c] = acq_role[c] inside {ROLE_ROTATE_LOCKED, ROLE_NOISE_BURST} ? 0 : 3;
    declared[c] = -1;
    status[c] = '0;
    if (phase[c] == 3) begin
      continue;
    end
    acq_load_tx(c);
    if (acq_role[c] == ROLE_NOISE_BURST) begin
      acq_alt[c] = new(c);
      if (!acq_alt[c].load($sformatf("%s/ch%02d_samples.hex", alt_dir, c))) begin
        fail($sformatf("no noise stream for channel %0d", c));
      end
      saved[c] = stim[c].samples;
    end
  end

  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (phase[c] == 3) begin
        continue;
      end
      pending = 1'b1;

      // Lock held, then the false state
      if (phase[c] == 0) begin
        if (!source.remaining(c)) begin
          acq_fail($sformatf("channel %0d never held lock for %0d symbols", c, GAIN1_SETTLE));
          phase[c] = 3;
        end else if (acq_lock_shown[c] && acq_beats[c] - acq_lock_since[c] >= GAIN1_SETTLE) begin
          if (acq_role[c] == ROLE_ROTATE_LOCKED) begin
            acq_deposit_rotation(c, index);
            acq_onset[c] = longint'(index);
          end else begin
            acq_onset[c] = longint'(acq_splice(c));
            $display("SPLICE channel %0d noise from symbol %0d", c, acq_onset[c]);
          end
          phase[c] = 1;
        end
        continue;
      end

      // Declaration seen, STATUS read before any relock can qualify
      found = acq_next_declare(c, 64'(acq_onset[c]));
      if (found < 0 && 64'(board.trace[c].size()) <= 64'(acq_onset[c]) + DECLARE_LIMIT
          && source.remaining(
              c
          )) begin
        continue;
      end
      if (found >= 0) begin
        declared[c] = found;
        apb_read(chan_reg(c, REG_STATUS), status[c]);
        $display("STATUS channel %0d 0x%02h after the declaration at symbol %0d, %0d symbols out",
                 c, status[c][7:0], found, board.trace[c].size());
      end

      // Signal back after the noise burst, from the same sample on
      if (acq_role[c] == ROLE_NOISE_BURST) begin
        index = 64'(source.next_sample[c]);
        for (int unsigned k = source.next_sample[c]; k < stim[c].samples.size(); k++) begin
          stim[c].samples[k] = saved[c][k];
        end
        $display("SPLICE channel %0d signal again from symbol %0d", c, index / 2);
      end
      phase[c] = 3;
    end
  end while (pending);
  acq_finish();

  // A taps state that the PI loop pulls back to the grid is not declared,
  // as in top_false_lock, and leaves no declaration to follow
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] == ROLE_ROTATE_LOCKED && acq_onset[c] >= 0 && declared[c] < 0) begin
      acq_check_rotation(c);
    end else if (acq_role[c] inside {ROLE_ROTATE_LOCKED, ROLE_NOISE_BURST} && acq_onset[c] >= 0)
        begin
      lock_check_redeclare(c, declared[c], status[c]);
    end
  end
endtask

function automatic void lock_check_redeclare(input int unsigned channel, input longint declared,
                                             input logic [31:0] status);
  longint relock;
  longint next_declare;
  longint unsigned total;
  longint unsigned pi_symbols;
  longint unsigned lost;
  string name;

  name = $sformatf(
      "channel %0d (%s, onset %0d)",
      channel,
      acq_role[channel] == ROLE_NOISE_BURST ? "noise burst" : "taps state",
      acq_onset[channel]
  );
  total = 64'(board.trace[channel].size());
  if (declared < 0) begin
    acq_fail($sformatf("%s: not declared within %0d symbols", name, DECLARE_LIMIT));
    return;
  end
  $display("MEASURE ch%02d declared %0d after %0d symbols by %s", channel, declared,
           declared - acq_onset[channel], lock_rule(channel, 64'(declared)));
  if (status[STATUS_TRACKING] || status[STATUS_LOCKED]) begin
    acq_fail($sformatf(
             "%s: STATUS 0x%02h after the declaration, tracking and locked clear expected",
             name,
             status[7:0]
             ));
  end

  relock = lock_next_rise(channel, 64'(declared) + 1);
  pi_symbols = 0;
  for (longint unsigned k = 64'(declared) + 1; k < (relock >= 0 ? 64'(relock) : total); k++) begin
    pi_symbols += board.trace[channel][k].pi_loop ? 1 : 0;
  end
  $display("MEASURE ch%02d relock %0d, %0d symbols in PI form before it", channel, relock,
           pi_symbols);
  if (pi_symbols != 0) begin
    acq_fail($sformatf(
             "%s: %0d symbols in PI form between the declaration and the relock", name, pi_symbols
             ));
  end
  if (relock < 0) begin
    acq_fail($sformatf("%s: no lock after the declaration at symbol %0d", name, declared));
    return;
  end
  if (64'(relock) + HOLD_LIMIT > total) begin
    acq_fail($sformatf(
             "%s: relock at symbol %0d leaves under %0d symbols to check", name, relock, HOLD_LIMIT
             ));
    return;
  end

  next_declare = acq_next_declare(channel, 64'(relock));
  lost = 0;
  for (longint unsigned k = 64'(relock); k < 64'(relock) + HOLD_LIMIT; k++) begin
    if (!board.trace[channel][k].symbol.lock) begin
      lost = k;
      break;
    end
  end
  $display("MEASURE ch%02d after_relock next_declaration %0d first_unlocked %0d", channel,
           next_declare, lost);
  if (next_declare >= 0 && next_declare < relock + longint'(HOLD_LIMIT)) begin
    acq_fail($sformatf("%s: relocked at %0d and declared again at %0d", name, relock, next_declare
             ));
  end
  if (lost != 0) begin
    acq_fail($sformatf("%s: relocked at %0d and lost lock at %0d", name, relock, lost));
  end
  acq_check_true_lock(channel, 64'(relock) + 511, name);
endfunction

// ==========================================================================
// Taps state after lock in ACQ
// ==========================================================================
// The state is forced only on a true lock, once the last 256-symbol window
// sits on the grid without a slip, because the lock shown by ACQ at these
// offsets can slip a quarter turn every few hundred symbols. The gain-one
// loop takes a static turn out within a symbol, so the state must be
// declared or back on the grid within DECLARE_LIMIT symbols, as after a PI
// lock.
function automatic bit lock_on_grid(input int unsigned channel);
  real degrees;
  real strength;
  longint unsigned last;
  last = 64'(board.trace[channel].size());
  if (last < 256 || last % 64 != 0) begin
    return 1'b0;
  end
  acq_window_rotation(channel, last - 1, degrees, strength);
  return strength >= SLIP_STRENGTH && acq_magnitude(acq_off_grid(degrees)) <= ROTATION_TOLERANCE;
endfunction

task automatic test_acq_lag72();
  bit done[NUM_CHANNELS];
  bit pending;
  longint unsigned index;
  longint unsigned checked[NUM_CHANNELS];

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = acq_role[c] != ROLE_ROTATE_LOCKED;
    checked[c] = 0;
    if (!done[c]) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (!source.remaining(c)) begin
        acq_fail($sformatf("channel %0d never held a true lock for %0d symbols", c, LOCK_SETTLE));
        done[c] = 1'b1;
      end else if (acq_settled(c) && 64'(board.trace[c].size()) != checked[c]) begin
        checked[c] = 64'(board.trace[c].size());
        if (lock_on_grid(c)) begin
          acq_deposit_rotation(c, index);
          acq_onset[c] = longint'(index);
          done[c] = 1'b1;
        end
      end
    end
  end while (pending);
  acq_finish();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] != ROLE_ROTATE_LOCKED || acq_onset[c] < 0) begin
      continue;
    end
    lock_print_window(c, 64'(acq_onset[c]) - 1, "before_force");
    lock_print_window(c, 64'(acq_onset[c]) + 511, "after_force");
    $display("OUTCOME ch%02d cfo_hz %s first_lock %0d forced %0d declarations at%s", c, acq_header(
             c, "cfo_hz"), acq_first_lock[c], acq_onset[c], acq_declare_list(c));
    acq_check_rotation(c);
  end
endtask

// ==========================================================================
// Converged constellation turned before lock
// ==========================================================================
// The state must be declared or back on the grid within DECLARE_LIMIT
// symbols, as after lock. A gain-one loop can turn it back onto the grid
// before the rotated-grid rule sees two windows.
// LOCK_VAR is set to zero so that no eps-variance window qualifies. LOCK_PWR
// keeps its reset value, because it also bounds the trial power of the
// rotated-grid rule. Global thresholds are static, so every channel is
// disabled for the write and enabled again before the first sample.
task automatic lock_clear_lock_var();
  global_cfg_t glb;
  logic [15:0] enabled_now;

  apb_write(REG_ENABLE, 32'h0);
  apb_expect(REG_ENABLE, 32'h0, "ENABLE after the disable");
  apb_write(REG_LOCK_VAR, 32'h0);
  apb_expect(REG_LOCK_VAR, 32'h0, "LOCK_VAR");
  enabled_now = '0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (enabled[c]) begin
      enabled_now[c] = 1'b1;
      apb_write(REG_ENABLE, 32'(enabled_now));
    end
  end
  apb_expect(REG_ENABLE, 32'(enabled), "ENABLE after the enable");
  apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");

  glb = global_reset();
  glb.lock_var = '0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      board.add_channel(stim[c], glb);
    end
  end
endtask

task automatic test_false_conv();
  bit done[NUM_CHANNELS];
  bit pending;
  longint unsigned index;

  lock_clear_lock_var();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = acq_role[c] != ROLE_ROTATE_ACQ;
    if (!done[c]) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (pick_count[c] >= CONVERGE_SYMBOL) begin
        acq_deposit_rotation(c, index);
        acq_onset[c] = longint'(index);
        done[c] = 1'b1;
      end
    end
  end while (pending);
  acq_finish();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] != ROLE_ROTATE_ACQ || acq_onset[c] < 0) begin
      continue;
    end
    lock_print_window(c, 64'(acq_onset[c]) - 1, "before_force");
    lock_print_window(c, 64'(acq_onset[c]) + 255, "after_force");
    $display("OUTCOME ch%02d cfo_hz %s mode %s forced %0d first_lock %0d declarations at%s", c,
             acq_header(c, "cfo_hz"), acq_start_mode[c].name(), acq_onset[c], acq_first_lock[c],
             acq_declare_list(c));
    if (acq_first_lock[c] >= 0) begin
      acq_fail($sformatf(
               "channel %0d locked at symbol %0d with LOCK_VAR at zero", c, acq_first_lock[c]));
    end
    if (acq_next_declare(c, 0) >= 0 && acq_next_declare(c, 0) < acq_onset[c]) begin
      acq_fail(
          $sformatf(
          "channel %0d declared at symbol %0d, before the forced state", c, acq_next_declare(c, 0)
          ));
    end
    if (acq_next_declare(c, 64'(acq_onset[c])) >= 0) begin
      $display("MEASURE ch%02d declared by %s", c, lock_rule(c, 64'(acq_next_declare(
                                                             c, 64'(acq_onset[c])))));
    end
    acq_check_rotation(c);
  end
endtask

task automatic lock_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "noise_hiqam": test_noise_hiqam();
    "declare_gain1": test_declare_gain1();
    "acq_lag72": test_acq_lag72();
    "false_conv": test_false_conv();
    default: handled = 1'b0;
  endcase
endtask
/* verilator lint_on UNUSEDSIGNAL */
