// ============================================================================
// sal_seed_wrap_tests.svh: seed after a full turn of the search epoch
// ============================================================================

// Channel numbers are passed as int and only some result fields are read.
/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
// SEARCH_START is zero, so every search has its seed symbol at age 1,727.
// The carrier offset of the case lies exactly on bin WRAP_BIN.
localparam longint unsigned WRAP_START = 0;
localparam longint unsigned WRAP_SEED_AGE = WRAP_START + 64'(SEARCH_SYMBOLS) - 1 + 64'(SEED_LATENCY);
localparam int unsigned WRAP_CHANNEL = 0;
localparam int WRAP_BIN = 5;
localparam longint unsigned WRAP_REACQS = 64'(1) << EPOCH_W;
localparam longint unsigned WRAP_TAIL = 2000;
localparam longint unsigned WRAP_WAIT_LIMIT = 400000;

function automatic bit wrap_is_test();
  return test_name == "seed_wrap";
endfunction

function automatic bit wrap_profile();
  if (!wrap_is_test()) begin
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
// Runs after the reset and before the enables, since SEARCH is static. The
// model is fed lazily, so that every reacquire can still be scheduled at
// the symbol APPLIED names.
task automatic wrap_prepare();
  global_cfg_t glb;
  logic [31:0] search;
  if (!wrap_is_test()) begin
    return;
  end
  search = {6'd0, 10'(WRAP_START), 15'd0, 1'b1};
  apb_write(REG_SEARCH, search);
  apb_expect(REG_SEARCH, search, "SEARCH");
  glb = global_reset();
  glb.search_start = SEARCH_START_W'(WRAP_START);

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    board.trace_on[c] = 1'b1;
    board.lazy[c] = 1'b1;
    board.add_channel(stim[c], glb);
  end
endtask

// ==========================================================================
// Checks
// ==========================================================================
task automatic wrap_await(input int unsigned channel, input longint unsigned index,
                          input string what);
  longint unsigned start;
  bit seen_pick;
  start = cycle;
  seen_pick = 1'b0;
  while (board.received[channel] <= index) begin
    @(tick);
    if (!seen_pick && pick_count[channel] > index) begin
      seen_pick = 1'b1;
      $display("WRAP ch%02d %s, symbol %0d, picked in cycle %0d at %0t", channel, what, index,
               last_pick[channel], $time);
    end
    if (cycle - start > WRAP_WAIT_LIMIT) begin
      fail($sformatf("channel %0d: symbol %0d, the %s, never left the block", channel, index, what
           ));
    end
  end
  $display("WRAP ch%02d %s, symbol %0d, left the block in cycle %0d", channel, what, index, cycle);
endtask

function automatic void wrap_check_bin(input int unsigned channel, input longint unsigned index);
  int bin;
  bin = search_bin(board.trace[channel][index].state.seed_bin);
  if (bin != WRAP_BIN) begin
    acq_fail($sformatf(
             "channel %0d: model bin %0d after the seed symbol %0d, the case lies on bin %0d",
             channel,
             bin,
             index,
             WRAP_BIN
             ));
  end
endfunction

// The enable and exactly one turn of the epoch in reacquires, and no
// declaration, up to the seed symbol after the wrap
function automatic void wrap_check_inits(input int unsigned channel, input longint unsigned last);
  longint unsigned full;
  longint unsigned reacq;
  longint unsigned declared;
  full = 0;
  reacq = 0;
  declared = 0;
  for (longint unsigned k = 0; k <= last; k++) begin
    full += board.trace[channel][k].init == INIT_FULL ? 1 : 0;
    reacq += board.trace[channel][k].init == INIT_REACQ ? 1 : 0;
    declared += board.trace[channel][k].declare ? 1 : 0;
  end
  $display(
      "MEASURE ch%02d up to symbol %0d: %0d full initializations, %0d reacquires, %0d declarations",
      channel, last, full, reacq, declared);
  if (full != 1 || reacq != WRAP_REACQS || declared != 0 || board.trace[channel][0].init != INIT_FULL)
      begin
    acq_fail($sformatf(
             "channel %0d: the model shows %0d full initializations, %0d reacquires and %0d declarations, the case needs 1, %0d and 0",
             channel,
             full,
             reacq,
             declared,
             WRAP_REACQS
             ));
  end
endfunction

// ==========================================================================
// Test
// ==========================================================================
// The first search writes SEED. Then 1,024 reacquires, each written once
// the previous one has been applied, bring the epoch back to that search's
// value while no search reaches its seed symbol. The search after the
// last one must apply its own entry, and every symbol up to the end of the
// stimulus is checked against the model.
task automatic test_seed_wrap();
  longint unsigned applied;
  longint unsigned previous;
  longint unsigned span;
  longint unsigned span_max;
  longint unsigned first_applied;
  longint unsigned first_cycle;
  longint unsigned seed_at;
  int unsigned c;

  c = WRAP_CHANNEL;
  if (stim[c] == null) begin
    fail($sformatf("seed_wrap needs stimulus for channel %0d", c));
  end
  acq_start();
  search_watch_irq();

  // First search
  wrap_await(c, WRAP_SEED_AGE, "first seed symbol");
  seedlock_read_seed(c, WRAP_SEED_AGE);
  wrap_check_bin(c, WRAP_SEED_AGE);

  // One turn of the epoch
  span_max = 0;
  first_applied = 0;
  first_cycle = cycle;
  for (longint unsigned k = 0; k < WRAP_REACQS; k++) begin
    previous = init_index[c];
    reacq_tracked(c, applied);
    span = applied - previous;
    if (k == 0) begin
      first_applied = applied;
      continue;
    end
    span_max = span > span_max ? span : span_max;
    if (span > WRAP_SEED_AGE) begin
      acq_fail($sformatf(
               "channel %0d: reacquire %0d applied at age %0d, past the seed symbol", c, k + 1, span
               ));
    end
  end
  $display(
      "MEASURE ch%02d %0d reacquires applied at symbols %0d to %0d, cycles %0d to %0d, longest search between them %0d symbols",
      c, WRAP_REACQS, first_applied, applied, first_cycle, reacq_pick_cycle[c], span_max);

  // Search after the wrap
  seed_at = init_index[c] + WRAP_SEED_AGE;
  wrap_await(c, seed_at, "seed symbol after the wrap");
  seedlock_read_seed(c, seed_at);
  wrap_check_bin(c, seed_at);
  wrap_check_inits(c, seed_at);

  // Rest of the stimulus
  acq_finish();
  search_check_no_drops(1'b1);
  search_check_seed_registers();
  $display("MEASURE ch%02d %0d symbols checked, %0d past the seed symbol after the wrap", c,
           board.received[c], board.received[c] - seed_at - 1);
  if (board.received[c] < seed_at + 1 + WRAP_TAIL) begin
    acq_fail($sformatf(
             "channel %0d: only %0d symbols past the seed symbol %0d, the case needs %0d",
             c,
             board.received[c] - seed_at - 1,
             seed_at,
             WRAP_TAIL
             ));
  end
endtask

task automatic wrap_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "seed_wrap": test_seed_wrap();
    default: handled = 1'b0;
  endcase
  if (handled && acq_failures != 0) begin
    fail($sformatf("%0d seed wrap checks failed", acq_failures));
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
