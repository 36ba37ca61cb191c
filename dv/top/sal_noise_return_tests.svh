// ============================================================================
// sal_noise_return_tests.svh: signal returning after noise on admitted channels
// ============================================================================

// Channel numbers are passed as int and register words are read by field.
/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
// The noise lasts RETURN_NOISE_CYCLES from the first sample, and the stimulus
// must carry every channel at least RETURN_SIGNAL_CYCLES further. A channel
// fed noise first must hold lock from a symbol at most ACQ_LOCK_LIMIT after
// its first reacquire at or after the return, or after the return itself
// when it locks before any reacquire.
localparam longint unsigned RETURN_NOISE_CYCLES = 1200000;
localparam longint unsigned RETURN_SIGNAL_CYCLES = 1500000;
localparam logic [RATE_W-1:0] RETURN_RATE = 12000;
localparam int unsigned RETURN_RESET_FRONT_MIN = 2;

bit return_noise_first[NUM_CHANNELS];
longint unsigned return_sample[NUM_CHANNELS];
longint unsigned return_symbol[NUM_CHANNELS];
longint return_integ[NUM_CHANNELS];
longint unsigned return_start;

function automatic bit noise_return_is_test();
  return test_name == "noise_return";
endfunction

// Sink credits and m_axis_tready are always available
function automatic bit noise_return_profile();
  if (!noise_return_is_test()) begin
    return 1'b0;
  end
  case_name = "noise_return";
  sink.ready_percent = 100;
  sink.consume_percent = 100;
  sink.stall_permille = 0;
  sink.credit_gap_percent = 0;
  return 1'b1;
endfunction

// ==========================================================================
// Overflow watch
// ==========================================================================
// Only the overflow interrupt is enabled, so irq high means a sample was
// dropped on a full partition. The test stops there, before the symbols that
// the dropped sample spoils reach the scoreboard.
task automatic return_watch(input longint unsigned last_cycle);
  logic [31:0] flags;
  logic [31:0] count;
  while (cycle < last_cycle && !source.done()) begin
    @(tick);
    if (harness.irq !== 1'b1) begin
      continue;
    end
    apb_read(REG_OVF_FLAGS, flags);
    $display("OVERFLOW irq in cycle %0d, %0d cycles after the first sample, OVF_FLAGS 0x%04h",
             cycle, cycle - return_start, flags[15:0]);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] == null) begin
        continue;
      end
      apb_read(chan_reg(c, REG_CNT_OVERFLOW), count);
      $display(
          "OVERFLOW ch%02d CNT_OVERFLOW %0d %s tr_ki %0d samples %0d symbols %0d model timing integrator %0d step %0d",
          c, count, return_noise_first[c] ? "noise-first" : "signal", stim[c].front[20:16],
          board.samples[c], board.model[c].symbols, board.model[c].fe.integ,
          board.model[c].fe.step_adj);
    end
    fail($sformatf("a sample was dropped on a full partition, OVF_FLAGS 0x%04h", flags[15:0]));
  end
endtask

// ==========================================================================
// Lock analysis
// ==========================================================================
// First symbol of the locked run that reaches the last symbol, or -1
function automatic longint return_final_lock(input int unsigned channel);
  longint first;
  first = -1;
  for (longint k = longint'(board.trace[channel].size()) - 1; k >= 0; k--) begin
    if (!board.trace[channel][k].symbol.lock) begin
      break;
    end
    first = k;
  end
  return first;
endfunction

function automatic longint return_next_reacq(input int unsigned channel,
                                             input longint unsigned from);
  for (longint unsigned k = from; k < 64'(board.trace[channel].size()); k++) begin
    if (board.trace[channel][k].init == INIT_REACQ) begin
      return longint'(k);
    end
  end
  return -1;
endfunction

function automatic longint unsigned return_declares(
    input int unsigned channel, input longint unsigned first, input longint unsigned last);
  longint unsigned count;
  count = 0;
  for (longint unsigned k = first; k < last && k < 64'(board.trace[channel].size()); k++) begin
    count += board.trace[channel][k].declare ? 1 : 0;
  end
  return count;
endfunction

function automatic void return_check_channel(input int unsigned channel, output bit relocked);
  longint unsigned total;
  longint final_lock;
  longint reacq;
  longint from;
  longint delay;

  relocked = 1'b0;
  total = 64'(board.trace[channel].size());
  final_lock = return_final_lock(channel);

  if (!return_noise_first[channel]) begin
    $display(
        "MEASURE ch%02d signal tr_ki %0d first_lock %0d final_lock %0d declarations %0d symbols %0d",
        channel, stim[channel].front[20:16], acq_first_lock[channel], final_lock, acq_declares(
        channel), total);
    if (final_lock < 0) begin
      acq_fail($sformatf(
               "channel %0d (signal) not locked at its last symbol %0d", channel, total - 1));
    end else if (acq_first_lock[channel] < 0
                 || acq_first_lock[channel] > longint'(ACQ_LOCK_LIMIT)) begin
      acq_fail($sformatf(
               "channel %0d (signal) first locked at symbol %0d, limit %0d",
               channel,
               acq_first_lock[channel],
               ACQ_LOCK_LIMIT
               ));
    end
    relocked = final_lock >= 0;
    return;
  end

  reacq = return_next_reacq(channel, return_symbol[channel]);
  from = reacq >= 0 && (final_lock < 0 || reacq <= final_lock) ?
      reacq : longint'(return_symbol[channel]);
  delay = final_lock < 0 ? -1 : (final_lock > from ? final_lock - from : 0);
  $display(
      "MEASURE ch%02d noise-first tr_ki %0d return_symbol %0d integrator_at_return %0d declarations_before %0d after %0d first_reacquire %0d final_lock %0d lock_after %0d symbols %0d",
      channel, stim[channel].front[20:16], return_symbol[channel], return_integ[channel],
      return_declares(channel, 0, return_symbol[channel]), return_declares(
      channel, return_symbol[channel], total), reacq, final_lock, delay, total);
  if (final_lock < 0) begin
    acq_fail($sformatf(
             "channel %0d (noise-first, tr_ki %0d) not locked at its last symbol %0d, signal back from symbol %0d",
             channel,
             stim[channel].front[20:16],
             total - 1,
             return_symbol[channel]
             ));
    return;
  end
  if (final_lock < longint'(return_symbol[channel])) begin
    $display("MEASURE ch%02d locked across the return from symbol %0d", channel, final_lock);
  end
  if (delay > longint'(ACQ_LOCK_LIMIT)) begin
    acq_fail($sformatf(
             "channel %0d (noise-first, tr_ki %0d) holds lock from symbol %0d, %0d symbols after symbol %0d, limit %0d",
             channel,
             stim[channel].front[20:16],
             final_lock,
             delay,
             from,
             ACQ_LOCK_LIMIT
             ));
    return;
  end
  relocked = 1'b1;
endfunction

// ==========================================================================
// Counters
// ==========================================================================
task automatic return_check_counters();
  logic [31:0] data;
  apb_read(REG_OVF_FLAGS, data);
  if (data[15:0] != '0) begin
    acq_fail($sformatf("OVF_FLAGS reads 0x%04h", data[15:0]));
  end
  apb_read(REG_IRQ_STATUS, data);
  if (data[IRQ_OVERFLOW]) begin
    acq_fail($sformatf("IRQ_STATUS reads 0x%02h, overflow bit set", data[7:0]));
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    apb_read(chan_reg(c, REG_CNT_OVERFLOW), data);
    if (data != 0) begin
      acq_fail($sformatf("CNT_OVERFLOW of channel %0d reads %0d", c, data));
    end
    apb_read(chan_reg(c, REG_CNT_DISCARD), data);
    if (data != 0) begin
      acq_fail($sformatf("CNT_DISCARD of channel %0d reads %0d", c, data));
    end
    apb_read(chan_reg(c, REG_CNT_DROP), data);
    if (data != 0) begin
      acq_fail($sformatf("CNT_DROP of channel %0d reads %0d", c, data));
    end
  end
endtask

// ==========================================================================
// Test
// ==========================================================================
// Channels with a stream in the +stim_alt folder take its noise from their
// first sample, and their own signal from the first sample not yet presented
// RETURN_NOISE_CYCLES later.
task automatic test_noise_return();
  logic [31:0] saved[NUM_CHANNELS][$];
  longint unsigned switched;
  int unsigned noise_channels;
  int unsigned reset_front;
  int unsigned relocked_count;
  bit relocked;
  string alt_dir;

  if (!$value$plusargs("stim_alt=%s", alt_dir)) begin
    fail("noise_return needs +stim_alt with the noise streams");
  end
  noise_channels = 0;
  reset_front = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    return_noise_first[c] = 1'b0;
    return_symbol[c] = 0;
    return_sample[c] = 0;
    return_integ[c] = 0;
    if (stim[c] == null) begin
      continue;
    end
    if (stim[c].cfg0[15:0] != RETURN_RATE || stim[c].cfg0[24] != 1'b1) begin
      fail(
          $sformatf(
          "channel %0d CFG0 0x%08h, rate %0d with auto_reacq expected", c, stim[c].cfg0, RETURN_RATE
          ));
    end
    board.trace_on[c] = 1'b1;
    acq_alt[c] = new(c);
    if (!acq_alt[c].load($sformatf("%s/ch%02d_samples.hex", alt_dir, c))) begin
      acq_alt[c] = null;
      continue;
    end
    return_noise_first[c] = 1'b1;
    noise_channels++;
    reset_front += stim[c].front == FRONT_RESET ? 1 : 0;
    saved[c] = stim[c].samples;
    void'(acq_splice(c));
  end
  if (noise_channels == 0 || reset_front < RETURN_RESET_FRONT_MIN) begin
    fail($sformatf(
         "%0d noise-first channels, %0d of them at the reset FRONT, need %0d",
         noise_channels,
         reset_front,
         RETURN_RESET_FRONT_MIN
         ));
  end

  // Noise, then the signal from the same sample on
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_OVERFLOW);
  return_start = cycle;
  source.start();
  return_watch(return_start + RETURN_NOISE_CYCLES);
  if (source.done()) begin
    fail("stimulus ended before the signal returned");
  end
  switched = cycle;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (!return_noise_first[c]) begin
      continue;
    end
    return_sample[c] = 64'(source.next_sample[c]);
    for (int unsigned k = source.next_sample[c]; k < stim[c].samples.size(); k++) begin
      stim[c].samples[k] = saved[c][k];
    end
    return_symbol[c] = board.model[c].symbols;
    return_integ[c]  = board.model[c].fe.integ;
    $display(
        "SPLICE channel %0d signal again from sample %0d, symbol %0d, cycle %0d, model timing integrator %0d",
        c, return_sample[c], return_symbol[c], cycle, return_integ[c]);
  end
  return_watch(64'hFFFF_FFFF_FFFF_FFFF);
  if (cycle < switched + RETURN_SIGNAL_CYCLES) begin
    fail($sformatf(
         "stimulus ended %0d cycles after the return, %0d expected",
         cycle - switched,
         RETURN_SIGNAL_CYCLES
         ));
  end
  drain_quiet();
  board.close_dumps();

  // Overflow and lock
  return_check_counters();
  relocked_count = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      return_check_channel(c, relocked);
      relocked_count += return_noise_first[c] && relocked ? 1 : 0;
    end
  end
  $display("MEASURE noise_first_relocked %0d of %0d within %0d symbols", relocked_count,
           noise_channels, ACQ_LOCK_LIMIT);

  // Declarations, saturation, STATUS and LOCK against the model, with the
  // declaration interrupt alone enabled
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DECLARE);
  wait_cycles(4);
  acq_check_registers();
  print_measurements();
  if (acq_failures != 0) begin
    fail($sformatf("%0d noise return checks failed", acq_failures));
  end
endtask

task automatic noise_return_test(output bit handled);
  handled = noise_return_is_test();
  if (handled) begin
    test_noise_return();
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
