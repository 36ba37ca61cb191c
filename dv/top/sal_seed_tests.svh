// ============================================================================
// sal_seed_tests.svh: seed and lock on one symbol
// ============================================================================

// Only some fields of each model state are checked.
/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
// The seed symbol lies N * D - 1 + L symbols after the start age, and the
// lock window is 64 symbols long. SEARCH_START comes from +search_start, so
// the Makefile holds the one value that the Python check and this test use.
localparam longint unsigned SEEDLOCK_AFTER_START = 1727;
localparam longint unsigned SEEDLOCK_WINDOW = 64;
localparam longint unsigned SEEDLOCK_TAIL = 800;
localparam longint unsigned SEEDLOCK_READ_LIMIT = 1000000;

// Phase angle and the seed step of one bin, 2^24 / (4 N D)
localparam int unsigned SEEDLOCK_ANGLE_BITS = 24;
localparam longint SEEDLOCK_BIN_STEP = 4096;

longint unsigned seedlock_start;
longint unsigned seedlock_age;

function automatic bit seed_is_test();
  return test_name == "seed_lock";
endfunction

function automatic bit seed_profile();
  if (!seed_is_test()) begin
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
// channel runs AUTO_GAIN1 and gets a model that searches from the same start.
task automatic seed_prepare();
  global_cfg_t glb;
  logic [31:0] search;
  if (!seed_is_test()) begin
    return;
  end
  if (!$value$plusargs("search_start=%d", seedlock_start)) begin
    fail("seed_lock needs +search_start=A0");
  end
  if (seedlock_start >= 64'(1) << SEARCH_START_W) begin
    fail($sformatf("SEARCH_START %0d does not fit its field", seedlock_start));
  end
  seedlock_age = seedlock_start + SEEDLOCK_AFTER_START;

  search = {6'd0, 10'(seedlock_start), 15'd0, 1'b1};
  apb_write(REG_SEARCH, search);
  apb_expect(REG_SEARCH, search, "SEARCH");
  glb = global_reset();
  glb.search_start = SEARCH_START_W'(seedlock_start);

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
function automatic longint seedlock_wrap(input longint value);
  return value & ((longint'(1) <<< SEEDLOCK_ANGLE_BITS) - 1);
endfunction

// SEED once the seed symbol at index at has left the block, against the
// model's state after that symbol
task automatic seedlock_read_seed(input int unsigned channel, input longint unsigned at);
  logic [31:0] data;
  chan_state_t state;
  state = board.trace[channel][at].state;
  apb_read(seed_reg(channel), data);
  $display("MEASURE ch%02d SEED 0x%03h after symbol %0d, model seeded %0d bin %0d", channel,
           data[8:0], at, state.seeded, longint'(state.seed_bin));
  if (data[31:9] !== '0 || data[8] !== state.seeded || data[7:0] !== 8'(state.seed_bin)) begin
    acq_fail($sformatf(
             "SEED of channel %0d reads 0x%08h after the seed symbol, model seeded %0d bin %0d",
             channel,
             data,
             state.seeded,
             longint'(state.seed_bin)
             ));
  end
endtask

// Gain-one rule before the seed symbol, recomputed from the symbols' eps.
// Symbol 0 is skipped because it starts from the initialization.
function automatic void seedlock_check_windows(input int unsigned channel,
                                               input longint unsigned at);
  longint window;
  longint previous;
  longint expected;
  int unsigned added;

  window = 0;
  added  = 0;
  for (longint unsigned k = 0; k < at; k++) begin
    window += longint'(board.trace[channel][k].eps);
    if (k == 0) begin
      continue;
    end
    previous = longint'(board.trace[channel][k-1].state.integ);
    expected = previous;
    if (k % SEEDLOCK_WINDOW == SEEDLOCK_WINDOW - 1) begin
      expected = seedlock_wrap(previous + window * 4);
      window   = 0;
      added++;
    end
    if (longint'(board.trace[channel][k].state.integ) != expected
        || board.trace[channel][k].pi_loop) begin
      acq_fail($sformatf(
               "channel %0d symbol %0d: integrator 0x%06h pi_loop %0d, gain-one rule gives 0x%06h",
               channel,
               k,
               board.trace[channel][k].state.integ,
               board.trace[channel][k].pi_loop,
               expected
               ));
      return;
    end
  end
  $display("MEASURE ch%02d %0d window means added before the seed symbol, integrator 0x%06h",
           channel, added, board.trace[channel][at-1].state.integ);
endfunction

// The model's trace must show the case: no lock, declaration or
// initialization before the seed symbol, then a seed applied and a lock on
// it, and an integrator equal to the seed of the bin alone. The lock window's
// mean is summed here only to show that it was left out.
function automatic void seedlock_check_trace(input int unsigned channel);
  longint unsigned at;
  longint window;
  longint seed_step;
  longint summed;
  longint seed_plus_mean;
  longint captured;
  longint bin;
  chan_state_t prior;
  chan_state_t after;
  bit occurred;
  longint declared;
  longint span;

  at = seedlock_age;
  if (64'(board.trace[channel].size()) <= at + SEEDLOCK_TAIL) begin
    acq_fail($sformatf(
             "channel %0d: model ran %0d symbols, the check needs %0d",
             channel,
             board.trace[channel].size(),
             at + SEEDLOCK_TAIL + 1
             ));
    return;
  end
  if (board.received[channel] <= at + SEEDLOCK_TAIL) begin
    acq_fail($sformatf(
             "channel %0d sent only %0d symbols, the check needs %0d",
             channel,
             board.received[channel],
             at + SEEDLOCK_TAIL + 1
             ));
  end

  // First event
  for (longint unsigned k = 0; k < at; k++) begin
    if (board.trace[channel][k].lock_now || board.trace[channel][k].declare
        || (k != 0 && board.trace[channel][k].init != INIT_NONE)) begin
      acq_fail($sformatf(
               "channel %0d: lock %0d, declaration %0d or initialization at symbol %0d, before the seed symbol %0d",
               channel,
               board.trace[channel][k].lock_now,
               board.trace[channel][k].declare,
               k,
               at
               ));
      return;
    end
  end
  seedlock_check_windows(channel, at);

  // Search result
  captured = -1;
  foreach (board.trace[channel][k]) begin
    if (k <= int'(at) && board.trace[channel][k].capture_done) begin
      captured = longint'(board.trace[channel][k].search_bin);
    end
  end

  // Seed alone, against the window mean
  prior  = board.trace[channel][at-1].state;
  after  = board.trace[channel][at].state;
  window = 0;
  for (longint unsigned k = at - SEEDLOCK_WINDOW + 1; k <= at; k++) begin
    window += longint'(board.trace[channel][k].eps);
  end
  bin = longint'(after.seed_bin);
  seed_step = seedlock_wrap(bin * SEEDLOCK_BIN_STEP);
  summed = seedlock_wrap(longint'(prior.integ) + window * 4);
  seed_plus_mean = seedlock_wrap(seed_step + window * 4);

  for (longint unsigned k = at - 1; k <= at + 2; k++) begin
    $display(
        "TRACE ch%02d symbol %0d eps %0d theta 0x%06h to 0x%06h integ 0x%06h to 0x%06h pi_loop %0d searching %0d seed_applied %0d lock_now %0d mean_added %0d seeded %0d locked %0d tracking %0d",
        channel, k, board.trace[channel][k].eps, board.trace[channel][k].theta_before,
        board.trace[channel][k].theta_after, board.trace[channel][k].integ_before,
        board.trace[channel][k].state.integ, board.trace[channel][k].pi_loop,
        board.trace[channel][k].searching, board.trace[channel][k].seed_applied,
        board.trace[channel][k].lock_now, board.trace[channel][k].seeded,
        board.trace[channel][k].state.seeded, board.trace[channel][k].state.locked,
        board.trace[channel][k].state.tracking);
  end

  occurred = !prior.locked && !prior.tracking && board.trace[channel][at].searching
      && board.trace[channel][at].seed_applied && board.trace[channel][at].lock_now
      && !board.trace[channel][at].seeded && !board.trace[channel][at].declare
      && after.locked && after.tracking && after.seeded && board.trace[channel][at+1].pi_loop;
  $display(
      "OUTCOME ch%02d seed symbol %0d: locked before %0d, seed applied %0d, lock %0d, mean added %0d, bin %0d (captured %0d), seed 0x%06h, window eps sum %0d, integrator 0x%06h, without the seed 0x%06h, seed plus window mean 0x%06h",
      channel, at, prior.locked, board.trace[channel][at].seed_applied,
      board.trace[channel][at].lock_now, board.trace[channel][at].seeded, bin, captured, seed_step,
      window, after.integ, summed, seed_plus_mean);
  if (!occurred) begin
    acq_fail($sformatf("channel %0d: seed and lock did not fall on the seed symbol %0d", channel, at
             ));
  end
  if (captured != bin) begin
    acq_fail($sformatf("channel %0d: seed bin %0d, the capture found %0d", channel, bin, captured));
  end
  if (longint'(after.integ) != seed_step) begin
    acq_fail($sformatf(
             "channel %0d: integrator 0x%06h after the seed symbol, the seed of bin %0d is 0x%06h",
             channel,
             after.integ,
             bin,
             seed_step
             ));
  end

  // PI form on the seeded integrator up to the next declaration
  declared = acq_next_declare(channel, at + 1);
  span = longint'(64'(board.trace[channel].size()) - at - 1);
  if (declared >= 0) begin
    span = declared - longint'(at) - 1;
  end
  $display("MEASURE ch%02d PI form for %0d symbols after the seed symbol, %s", channel, span,
           declared >= 0 ? $sformatf("declared at symbol %0d by %s", declared, lock_rule(
                                     channel, 64'(declared))) : "not declared");
  if (span < longint'(SEEDLOCK_WINDOW)) begin
    acq_fail($sformatf("channel %0d ran only %0d symbols on the seeded integrator", channel, span));
  end

  // With a zero term the seed would not be told from the seed plus the mean
  if (bin == 0 || seedlock_wrap(window * 4) == 0) begin
    acq_fail(
        $sformatf(
        "channel %0d: seed bin %0d and window eps sum %0d, one of them zero", channel, bin, window
        ));
  end
endfunction

// ==========================================================================
// Test
// ==========================================================================
// Every channel locks on its seed symbol. SEED is read as soon as that
// symbol has left, and every symbol is checked against the model to the end
// of the stimulus, at least SEEDLOCK_TAIL symbols past the seed symbol.
task automatic test_seed_lock();
  bit seen[NUM_CHANNELS];
  bit pending;
  longint unsigned start;
  longint bin;
  int negative;
  int positive;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    seen[c] = stim[c] == null;
  end
  acq_start();
  start = cycle;
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (seen[c]) begin
        continue;
      end
      pending = 1'b1;
      if (board.received[c] > seedlock_age) begin
        seedlock_read_seed(c, seedlock_age);
        seen[c] = 1'b1;
      end
    end
    if (cycle - start > SEEDLOCK_READ_LIMIT) begin
      fail("the seed symbols did not all leave the block");
    end
  end while (pending);

  acq_finish();
  search_check_seed_registers();
  negative = 0;
  positive = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    seedlock_check_trace(c);
    if (64'(board.trace[c].size()) > seedlock_age) begin
      bin = longint'(board.trace[c][seedlock_age].state.seed_bin);
      negative += int'(bin < 0);
      positive += int'(bin > 0);
    end
  end

  // Offsets of both signs
  $display("MEASURE seed symbol %0d: %0d negative and %0d positive bins", seedlock_age, negative,
           positive);
  if (negative == 0 || positive == 0) begin
    acq_fail($sformatf("%0d negative and %0d positive bins, the case needs both", negative, positive
             ));
  end
endtask

task automatic seed_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "seed_lock": test_seed_lock();
    default: handled = 1'b0;
  endcase
  if (handled && acq_failures != 0) begin
    fail($sformatf("%0d seed checks failed", acq_failures));
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
