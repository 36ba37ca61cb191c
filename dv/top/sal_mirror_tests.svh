// ============================================================================
// sal_mirror_tests.svh: mirror pairs after a full initialization
// ============================================================================

// Channel numbers are passed as int and only some result fields are read.
/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
localparam longint unsigned MIRROR_WINDOW = 64;
localparam longint unsigned MIRROR_RETIRE_REPORTS = 5;

// Phasor error and angle table rounding of the fixed-point bounds in the
// algorithm specification, and the detector's input shift
localparam real MIRROR_PHASOR_ERROR = 4.084e-4;
localparam real MIRROR_TABLE_ERROR = 2.677;
localparam real MIRROR_INPUT_SCALE = 4096.0;
localparam real MIRROR_CORDIC_STAGES = 13.0;
localparam real MIRROR_PI = 3.14159265358979;
localparam real MIRROR_ANGLE_UNITS = 65536.0 / (2.0 * MIRROR_PI);

function automatic bit mirror_is_test();
  return test_name == "mirror";
endfunction

function automatic bit mirror_profile();
  if (!mirror_is_test()) begin
    return 1'b0;
  end
  case_name = test_name;
  sink.consume_percent = 25;
  sink.stall_permille = 0;
  sink.credit_gap_percent = 20;
  return 1'b1;
endfunction

// ==========================================================================
// Configuration
// ==========================================================================
// Runs after the reset and before the enables, since SEARCH is static. Every
// channel runs AUTO_GAIN1 with the search off, so its integrator holds zero
// through the first window.
task automatic mirror_prepare();
  global_cfg_t glb;
  logic [31:0] search;
  if (!mirror_is_test()) begin
    return;
  end
  search = {6'd0, 10'(SEARCH_START_RESET), 15'd0, 1'b0};
  apb_write(REG_SEARCH, search);
  apb_expect(REG_SEARCH, search, "SEARCH");
  glb = global_reset();
  glb.search_en = 1'b0;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    stim[c].cfg0[21:20] = 2'(LOOP_AUTO_GAIN1);
    board.trace_on[c]   = 1'b1;
    board.add_channel(stim[c], glb);
  end
endtask

// ==========================================================================
// Checks
// ==========================================================================
function automatic real mirror_magnitude(input longint value_i, input longint value_q);
  return $sqrt(real'(value_i) * real'(value_i) + real'(value_q) * real'(value_q));
endfunction

// Angle error of one member's detector output in radians, from the phasor,
// the rounding of Zd, the >>> 12 of u, the truncating CORDIC stages and the
// last residual. The angle table adds MIRROR_TABLE_ERROR units on top.
function automatic real mirror_detector_error(input real zd, input real decision);
  real radius;
  radius = zd * decision / MIRROR_INPUT_SCALE;
  return $asin(
      MIRROR_PHASOR_ERROR
  ) + $asin(
      $sqrt(2.0) / (2.0 * zd)
  ) + $asin(
      $sqrt(2.0) / radius
  ) + 2.0 * MIRROR_CORDIC_STAGES * $asin(
      $sqrt(2.0) / (radius - (MIRROR_CORDIC_STAGES + 1.0) * $sqrt(2.0))
  ) + $atan(
      2.0 ** (-MIRROR_CORDIC_STAGES)
  );
endfunction

// Pair members must hold the same seed and offset, the odd one conjugated
function automatic void mirror_check_case(input int unsigned channel);
  if (stim[channel+1] == null || acq_header(
          channel, "conjugate"
      ) != "false" || acq_header(
          channel + 1, "conjugate"
      ) != "true" || acq_header(
          channel, "seed"
      ) != acq_header(
          channel + 1, "seed"
      ) || acq_header(
          channel, "cfo_hz"
      ) != acq_header(
          channel + 1, "cfo_hz"
      )) begin
    acq_fail($sformatf("channels %0d and %0d are not a mirror pair", channel, channel + 1));
  end
endfunction

// Equalizer output and detector rule on the symbols after the
// initialization, and RTL retire records against the model
function automatic void mirror_check_channel(input int unsigned channel);
  longint unsigned empty;
  longint unsigned differ;
  chan_cfg_t cfg;
  sal_model_pkg::sal_eng_result_t result;

  cfg   = stim[channel].chan_cfg();
  empty = 64'(cfg.ref_tap) / 2 + 1;
  if (64'(board.trace[channel].size()) < MIRROR_WINDOW) begin
    acq_fail($sformatf(
             "channel %0d: model ran %0d symbols, the first window needs %0d",
             channel,
             board.trace[channel].size(),
             MIRROR_WINDOW
             ));
    return;
  end
  for (longint unsigned k = 0; k < MIRROR_WINDOW; k++) begin
    result = board.trace[channel][k];
    if ((k != 0 && result.init != INIT_NONE) || result.pi_loop || result.integ_before != '0) begin
      acq_fail($sformatf(
               "channel %0d symbol %0d: init %0d pi_loop %0d integrator 0x%06h in the first window",
               channel,
               k,
               result.init,
               result.pi_loop,
               result.integ_before
               ));
      return;
    end
    if (k < empty && (result.z != '0 || result.eps != '0)) begin
      acq_fail($sformatf(
               "channel %0d symbol %0d: Z %0d %0d eps %0d from the empty delay line",
               channel,
               k,
               result.z.i,
               result.z.q,
               result.eps
               ));
    end
  end

  differ = 0;
  foreach (board.trace[channel][k]) begin
    result = board.trace[channel][k];
    if (k >= acq_retired[channel].size() || acq_retired[channel][k].flags != result.flags
        || acq_retired[channel][k].state != result.state) begin
      if (differ < MIRROR_RETIRE_REPORTS) begin
        acq_fail($sformatf(
                 "channel %0d symbol %0d: RTL flags or state differ from the model", channel, k));
      end
      differ++;
    end
  end
  if (acq_retired[channel].size() != board.trace[channel].size()) begin
    acq_fail($sformatf(
             "channel %0d: %0d symbols retired by the RTL, %0d by the model",
             channel,
             acq_retired[channel].size(),
             board.trace[channel].size()
             ));
  end
  $display("MEASURE ch%02d symbols %0d empty_line_symbols %0d retire_differ %0d", channel,
           board.trace[channel].size(), empty, differ);
endfunction

// The gain-one phase is the running sum of eps, so each member's first
// window sum is its phase after the window. Without the fault the two
// phases cancel except for the mirror error of the last symbol. That error is
// bounded by the mirror error of Z and each member's detector rounding, once
// the two decisions are mirrored.
function automatic void mirror_check_pair(input int unsigned channel);
  sal_model_pkg::sal_eng_result_t first;
  sal_model_pkg::sal_eng_result_t second;
  longint sum_first;
  longint sum_second;
  longint levels;
  longint grid;
  longint level_i;
  longint level_q;
  real decision;
  real z_first;
  real z_error;
  real error;
  real bound;
  bit mirrored;

  sum_first  = 0;
  sum_second = 0;
  for (longint unsigned k = 0; k < MIRROR_WINDOW; k++) begin
    sum_first += longint'(board.trace[channel][k].eps);
    sum_second += longint'(board.trace[channel+1][k].eps);
  end
  first = board.trace[channel][MIRROR_WINDOW-1];
  second = board.trace[channel+1][MIRROR_WINDOW-1];
  levels = sal_model_pkg::QAM_L[stim[channel].qam_code()];
  grid = sal_model_pkg::QAM_G[stim[channel].qam_code()];
  mirrored = first.symbol.hard_i == second.symbol.hard_i
      && longint'(second.symbol.hard_q) == levels - 1 - longint'(first.symbol.hard_q);
  if (!mirrored) begin
    acq_fail($sformatf(
             "pair %0d and %0d: window eps sums %0d and %0d, decisions at symbol %0d not mirrored",
             channel,
             channel + 1,
             sum_first,
             sum_second,
             MIRROR_WINDOW - 1
             ));
    return;
  end

  // Bound from the last symbol
  level_i = 2 * longint'(first.symbol.hard_i) - levels + 1;
  level_q = 2 * longint'(first.symbol.hard_q) - levels + 1;
  decision = real'(grid) * mirror_magnitude(level_i, level_q);
  z_first = mirror_magnitude(longint'(first.z.i), longint'(first.z.q));
  z_error = mirror_magnitude(longint'(first.z.i) - longint'(second.z.i),
                             longint'(first.z.q) + longint'(second.z.q));
  error = $asin(z_error / z_first) + mirror_detector_error(
      mirror_magnitude(longint'(first.zd.i), longint'(first.zd.q)), decision) +
      mirror_detector_error(mirror_magnitude(longint'(second.zd.i), longint'(second.zd.q)),
                            decision);
  bound = MIRROR_ANGLE_UNITS * error + 2.0 * MIRROR_TABLE_ERROR;

  // An asin argument at or above one leaves the bound undefined
  if (!(bound >= 0.0 && bound < MIRROR_ANGLE_UNITS * MIRROR_PI / 2.0)) begin
    acq_fail($sformatf(
             "pair %0d and %0d: no bound at symbol %0d", channel, channel + 1, MIRROR_WINDOW - 1));
    return;
  end

  $display(
      "MEASURE pair %0d %0d cfo_hz %s window_eps_sums %0d %0d pair_sum %0d bound %0.1f first_lock %0d %0d",
      channel, channel + 1, acq_header(channel, "cfo_hz"), sum_first, sum_second,
      sum_first + sum_second, bound, acq_first_lock[channel], acq_first_lock[channel+1]);
  if (real'(sum_first + sum_second) > bound || real'(sum_first + sum_second) < -bound) begin
    acq_fail($sformatf(
             "pair %0d and %0d: window eps sums %0d and %0d add to %0d, bound %0.1f",
             channel,
             channel + 1,
             sum_first,
             sum_second,
             sum_first + sum_second,
             bound
             ));
  end

  // Signs are set by the case only where a sum exceeds the bound
  if (real'(sum_first) <= bound && real'(sum_first) >= -bound) begin
    acq_fail($sformatf(
             "pair %0d and %0d: window eps sum %0d within the bound %0.1f",
             channel,
             channel + 1,
             sum_first,
             bound
             ));
  end else if ((sum_first < 0) == (sum_second < 0)) begin
    acq_fail($sformatf(
             "pair %0d and %0d: window eps sums %0d and %0d of the same sign",
             channel,
             channel + 1,
             sum_first,
             sum_second
             ));
  end
endfunction

// ==========================================================================
// Test
// ==========================================================================
// Even channels carry a case and odd channels its conjugate. Every symbol is
// checked against the model to the end of the stimulus.
task automatic test_mirror();
  int unsigned pairs;
  acq_start();
  acq_finish();
  pairs = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c += 2) begin
    if (stim[c] == null) begin
      continue;
    end
    mirror_check_case(c);
    if (stim[c+1] == null) begin
      continue;
    end
    mirror_check_channel(c);
    mirror_check_channel(c + 1);
    mirror_check_pair(c);
    pairs++;
  end
  $display("MEASURE mirror_pairs %0d", pairs);
  if (pairs == 0) begin
    acq_fail("no mirror pair in the stimulus");
  end
endtask

task automatic mirror_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "mirror": test_mirror();
    default:  handled = 1'b0;
  endcase
  if (handled && acq_failures != 0) begin
    fail($sformatf("%0d mirror checks failed", acq_failures));
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
