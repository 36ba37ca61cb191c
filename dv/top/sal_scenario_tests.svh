// ============================================================================
// sal_scenario_tests.svh: constrained-random and stress scenario tests
// ============================================================================

sal_scenario_pkg::sal_scenario scenario;

function automatic bit scenario_profile();
  case (test_name)
    "random": begin
      case_name = "rand16";
      scenario  = new(seed);
      scenario.srandom(seed);
      if (scenario.randomize() == 0) begin
        $fatal(1, "FAIL: test %s seed %0d: no scenario meets the constraints", test_name, seed);
      end
      scenario.print(seed);
      sink.ready_percent = scenario.ready_percent;
      sink.consume_percent = scenario.consume_percent;
      sink.credit_gap_percent = scenario.credit_gap_percent;
      sink.stall_permille = scenario.stall_permille;
      sink.stall_min = scenario.stall_min;
      sink.stall_max = scenario.stall_max;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        sink.places[c] = scenario.credit_depth[c];
      end
      return 1'b1;
    end
    "global_reset", "quotas_full": begin
      case_name = "mix16";
      sink.consume_percent = 25;
      sink.stall_permille = 1;
      sink.stall_min = 100;
      sink.stall_max = 400;
      sink.credit_gap_percent = 20;
      return 1'b1;
    end
    default: return 1'b0;
  endcase
endfunction

// ============================================================================
// Shared steps
// ============================================================================
// Programs every channel and enables those in the mask, one write per
// channel or all in one write
task automatic program_and_enable(input logic [15:0] mask, input bit together);
  logic [15:0] bits;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      apb_write(chan_reg(c, REG_CFG0), stim[c].cfg0);
      apb_write(chan_reg(c, REG_CFG1), stim[c].cfg1);
      apb_write(chan_reg(c, REG_CFG2), stim[c].cfg2);
      apb_write(chan_reg(c, REG_PART), stim[c].part);
      apb_write(chan_reg(c, REG_FRONT), stim[c].front);
    end
  end
  if (together) begin
    apb_write(REG_ENABLE, 32'(mask));
  end else begin
    bits = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (mask[c]) begin
        bits[c] = 1'b1;
        apb_write(REG_ENABLE, 32'(bits));
      end
    end
  end
  apb_expect(REG_ENABLE, 32'(mask), "ENABLE");
  apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");
  apb_expect(REG_PART_ERR, 32'h0, "PART_ERR");
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (mask[c]) begin
      apb_expect(chan_reg(c, REG_ACTIVE0), stim[c].cfg0, $sformatf("ACTIVE0 of channel %0d", c));
    end
  end
  enabled = mask;
endtask

// A fresh scoreboard whose channels accept samples only once enabled
function automatic void fresh_board(input logic [15:0] accepting);
  board.close_dumps();
  board = new(test_name, seed, sink);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      board.add_channel(stim[c], global_reset());
      board.accepting[c] = accepting[c];
    end
  end
endfunction

task automatic tready_window(input longint unsigned length);
  tready_low = 1'b1;
  harness.m_axis_tready <= 1'b0;
  wait_cycles(length);
  tready_low = 1'b0;
endtask

// Locked symbols and saturated taps, which the cover points count too
localparam logic [11:0] REG_CNT_SAT = 12'h30;

longint unsigned lock_beats = 0;

initial begin
  forever begin
    @(tick);
    if (harness.rst_n === 1'b1 && harness.m_axis_tvalid === 1'b1 && harness.m_axis_tready === 1'b1
        && harness.m_axis_tuser === 1'b1) begin
      lock_beats++;
    end
  end
end

task automatic print_lock_and_saturation();
  logic [31:0] data;
  longint unsigned saturated;
  saturated = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    apb_read(chan_reg(c, REG_CNT_SAT), data);
    saturated += 64'(data);
  end
  $display("MEASURE locked_symbols %0d", lock_beats);
  $display("MEASURE saturated_tap_components %0d", saturated);
endtask

// ============================================================================
// Test random
// ============================================================================
longint unsigned scenario_events[4];
real pace_hz[NUM_CHANNELS];

// Moves every channel to its drawn configuration, partition and length.
// Disabled channels still get a few samples, which must be discarded.
task automatic setup_scenario();
  logic [31:0] words[3];
  int unsigned length;

  apb_write(REG_ENABLE, 32'h0);
  wait_cycles(10);
  source = new();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    scenario.channel_words(c, words);
    stim[c].cfg0 = words[0];
    stim[c].cfg1 = words[1];
    stim[c].cfg2 = words[2];
    stim[c].part = scenario.part_word(c);
    stim[c].symbol_rate_hz = sal_scenario_pkg::rate_hz_of(scenario.rate[c]);
    if (scenario.enable[c]) begin
      length = 2 * $rtoi(stim[c].symbol_rate_hz * real'(scenario.duration) / CLOCK_HZ);
    end else begin
      length = 8 + 2 * (c % 8);
    end
    if (length < stim[c].samples.size()) begin
      stim[c].samples = stim[c].samples[0:length-1];
    end
    source.add(stim[c], source_rng);
    pace_hz[c] = stim[c].symbol_rate_hz;
  end
  fresh_board('0);
  foreach (scenario.events[k]) begin
    if (scenario.events[k].kind == sal_scenario_pkg::EVENT_COMMIT) begin
      board.lazy[scenario.events[k].channel] = 1'b1;
    end
  end
  program_and_enable(scenario.enabled_mask, scenario.enable_together);
endtask

// Paces the channel at a lower rate and shortens what is left of its samples
// in proportion, so the run keeps its length
function automatic void slow_channel(input int unsigned channel, input real symbol_rate_hz);
  int unsigned sent;
  int unsigned keep;
  sent = source.next_sample[channel] + source.due[channel];
  keep = sent +
      $rtoi(real'(stim[channel].samples.size() - sent) * symbol_rate_hz / pace_hz[channel]);
  if (keep < stim[channel].samples.size()) begin
    stim[channel].samples = stim[channel].samples[0:keep-1];
  end
  source.set_rate(channel, symbol_rate_hz);
  pace_hz[channel] = symbol_rate_hz;
endfunction

task automatic run_event(input sal_scenario_pkg::sal_event_t item);
  longint unsigned applied;
  logic [15:0] mask;
  int unsigned channel;

  channel = item.channel;
  case (item.kind)
    sal_scenario_pkg::EVENT_RESET: begin
      reset_from(cycle + 1, item.mask, channel, item.flag);
      wait_cycles(10);
    end
    sal_scenario_pkg::EVENT_COMMIT: begin
      slow_channel(channel, item.symbol_rate_hz);
      for (int unsigned r = 0; r < 3; r++) begin
        apb_write(chan_reg(channel, REG_CFG0 + 12'(4 * r)), item.words[r]);
      end
      wait_cycles(1);
      commit_tracked(channel, item.words, item.flag, applied);
      $display("EVENT commit channel %0d applied at symbol %0d", channel, applied);
    end
    sal_scenario_pkg::EVENT_REENABLE: begin
      mask = enabled & ~(16'(1) << channel);
      apb_write(REG_ENABLE, 32'(mask));
      slow_channel(channel, item.symbol_rate_hz);
      wait_cycles(64'(item.length));
      for (int unsigned r = 0; r < 3; r++) begin
        apb_write(chan_reg(channel, REG_CFG0 + 12'(4 * r)), item.words[r]);
      end
      apb_write(REG_ENABLE, 32'(enabled));
      apb_expect(REG_ENABLE, 32'(enabled), "ENABLE after a reenable");
      apb_expect(chan_reg(channel, REG_ACTIVE0), item.words[0], $sformatf(
                 "ACTIVE0 of channel %0d after its reenable", channel));
    end
    default: begin
      tready_window(64'(item.length));
    end
  endcase
  scenario_events[item.kind]++;
endtask

task automatic test_random();
  longint unsigned start;
  longint unsigned discards;

  for (int unsigned k = 0; k < 4; k++) begin
    scenario_events[k] = 0;
  end
  setup_scenario();
  source.start();
  start = cycle;
  foreach (scenario.events[k]) begin
    if (cycle < start + scenario.events[k].cycle) begin
      wait_cycle(start + scenario.events[k].cycle);
    end
    $display("EVENT %0d %s channel %0d at cycle %0d", k, sal_scenario_pkg::event_name(
             scenario.events[k].kind), scenario.events[k].channel, cycle - start);
    run_event(scenario.events[k]);
  end
  drain_quiet();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    discards = reset_samples[c] + board.ignored_samples[c];
    expect_counters(c, 0, discards, 0);
    if (scenario.enable[c] && board.epoch_received[c] == 0) begin
      fail($sformatf("channel %0d sent no symbol in its last epoch", c));
    end
    if (!scenario.enable[c] && board.received[c] != 0) begin
      fail($sformatf("disabled channel %0d sent %0d symbols", c, board.received[c]));
    end
  end
  apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
  apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
  apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");
  apb_expect(REG_PART_ERR, 32'h0, "PART_ERR");
  print_measurements();
  print_lock_and_saturation();
  $display("MEASURE random_events reset %0d commit %0d reenable %0d tready %0d",
           scenario_events[0], scenario_events[1], scenario_events[2], scenario_events[3]);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    $display("MEASURE random_ch%02d symbols %0d discarded_samples %0d", c, board.received[c],
             reset_samples[c] + board.ignored_samples[c]);
  end
endtask

// ============================================================================
// Test global_reset
// ============================================================================
localparam int unsigned GLOBAL_RESETS = 2;
localparam longint unsigned GLOBAL_TRAFFIC = 15000;
localparam longint unsigned RELEASE_LIMIT = 16;

longint unsigned release_offset;

function automatic bit ports_idle();
  return harness.ports_idle();
endfunction

// Port activity from a release to the first accepting cycle, seen at the
// end of each cycle
bit watch_release = 1'b0;
int unsigned watch_channel;
longint unsigned watch_ignored;
longint unsigned first_ready_cycle;
longint unsigned first_psel_cycle;
longint unsigned held_cycle;

initial begin
  forever begin
    @(tick);
    if (watch_release) begin
      if (first_ready_cycle == 0 && harness.s_axis_tready === 1'b1) begin
        first_ready_cycle = cycle;
      end
      if (first_psel_cycle == 0 && harness.apb.psel === 1'b1) begin
        first_psel_cycle = cycle;
      end
      if (held_cycle == 0 && board.ignored_samples[watch_channel] > watch_ignored) begin
        held_cycle = cycle;
      end
      if (first_ready_cycle == 0 && !ports_idle()) begin
        fail("port handshakes not idle before the first accepting cycle");
      end
    end
  end
end

// Asserts rst_n with a sample presented, holds it, and releases it. The
// first reset measures the cycles from the release to the first accepting
// cycle. Later resets start an APB write so that its setup phase falls in
// that cycle, in which the held sample must also transfer.
task automatic global_reset_once(input int unsigned round);
  longint unsigned release_cycle;
  longint unsigned accepting;
  logic [31:0] data;

  do begin
    @(tick);
  end while (!source.holding);
  watch_channel = 32'(source.hold_channel);
  harness.assert_reset();
  $display("GLOBAL reset %0d asserted in cycle %0d, channel %0d sample held", round, cycle + 1,
           watch_channel);

  // The testbench forgets every channel's state with the block
  beat_held = 1'b0;
  enabled_model = '0;
  enabled = '0;
  reset_due = '0;
  disable_due = '0;
  after_reset = '0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    commit_open[c] = 1'b0;
    in_flight[c] = 1'b0;
    waiting[c] = 1'b0;
    picked[c] = 1'b0;
    backlogged[c] = 1'b0;
    slot_seen[c] = 1'b0;
    shadow[c][0] = CFG0_RESET;
    shadow[c][1] = CFG1_RESET;
    shadow[c][2] = CFG2_RESET;
  end
  fresh_board('0);

  wait_cycles(64'(RESET_CYCLES + test_rng.below(20)));
  harness.rst_n <= 1'b1;
  release_cycle = cycle + 1;
  watch_ignored = 0;
  first_ready_cycle = 0;
  first_psel_cycle = 0;
  held_cycle = 0;
  watch_release = 1'b1;

  if (round == 0) begin
    while (first_ready_cycle == 0) begin
      @(tick);
      if (cycle - release_cycle > RELEASE_LIMIT) begin
        fail("s_axis_tready never rose after the release");
      end
    end
    release_offset = first_ready_cycle - release_cycle;
    accepting = first_ready_cycle;
    $display("MEASURE global_release_to_accepting_cycles %0d", release_offset);
    apb_write(chan_reg(0, REG_CFG0), stim[0].cfg0);
  end else begin
    accepting = release_cycle + release_offset;
    wait_cycle(accepting - 1);
    apb_write_now(chan_reg(0, REG_CFG0), stim[0].cfg0);
    wait_cycles(2);
    if (first_ready_cycle != accepting || first_psel_cycle != accepting) begin
      fail($sformatf(
           "first accepting cycle %0d, expected %0d; APB setup phase in cycle %0d",
           first_ready_cycle,
           accepting,
           first_psel_cycle
           ));
    end
  end
  if (held_cycle != accepting) begin
    fail($sformatf(
         "sample held through the reset transferred in cycle %0d, expected %0d",
         held_cycle,
         accepting
         ));
  end
  watch_release = 1'b0;
  apb_read(chan_reg(0, REG_CFG0), data);
  if (data != stim[0].cfg0) begin
    fail($sformatf("CFG0 written in the first accepting cycle reads 0x%08h", data));
  end
  program_and_enable(16'hFFFF, 1'b0);
  $display("GLOBAL reset %0d released in cycle %0d, first accepting cycle %0d, enabled by %0d",
           round, release_cycle, accepting, cycle);
endtask

task automatic test_global_reset();
  longint unsigned received_before[GLOBAL_RESETS][NUM_CHANNELS];
  longint unsigned credits_before;

  source.start();
  for (int unsigned round = 0; round < GLOBAL_RESETS; round++) begin
    wait_cycles(GLOBAL_TRAFFIC);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      received_before[round][c] = board.received[c];
      if (board.received[c] == 0) begin
        fail($sformatf("channel %0d sent nothing before reset %0d", c, round));
      end
    end
    credits_before = sink.credits;
    global_reset_once(round);
    if (sink.credits == credits_before) begin
      fail("no sink credit returned after the credit restart");
    end
  end
  drain_quiet();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    expect_counters(c, 0, board.ignored_samples[c], 0);
    if (board.received[c] < 100) begin
      fail($sformatf("channel %0d sent only %0d symbols after the last reset", c, board.received[c]
           ));
    end
  end
  apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
  apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
  print_measurements();
  print_lock_and_saturation();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    $display("MEASURE global_ch%02d symbols_before %0d %0d after %0d discarded_samples %0d", c,
             received_before[0][c], received_before[1][c], board.received[c],
             board.ignored_samples[c]);
  end
endtask

// ============================================================================
// Test quotas_full
// ============================================================================
// Every channel is fed faster than its admitted rate while its sink
// credits are withheld and TREADY is low, until every partition is full.
// The expected overflow counts come from a model of each partition that
// adds the accepted samples and takes away the front end's pops, and a pop
// frees its place for a sample accepted in the same cycle. The interface
// orders neither a push and a pop of one channel in one cycle nor the
// latencies inside the sample RAM, so the model is also run with each of
// those and the range it gives is printed with the count.
localparam real QUOTA_SPEEDUP = 1.6;
localparam longint unsigned QUOTA_LEAD = 10000;
localparam longint unsigned QUOTA_WINDOW_MAX = 40000;
localparam longint unsigned QUOTA_OVERFILL = 2000;
localparam longint unsigned QUOTA_MIN_DROPS = 20;
localparam longint unsigned QUOTA_CREDIT_LIMIT = 4000;
localparam int unsigned QUOTA_VARIANTS = 7;

// Netlist builds leave out the monitor below, the only reader of the flag
/* verilator lint_off UNUSEDSIGNAL */
bit quota_watch = 1'b0;
/* verilator lint_on UNUSEDSIGNAL */
longint unsigned push_cycles[NUM_CHANNELS][$];
longint unsigned pop_cycles[NUM_CHANNELS][$];
longint unsigned reset_cycles[NUM_CHANNELS][$];

initial begin
  forever begin
    @(tick);
    if (quota_watch && harness.rst_n === 1'b1) begin
      if (harness.s_axis_tvalid === 1'b1 && harness.s_axis_tready === 1'b1
          && enabled_model[harness.s_axis_tdest]) begin
        push_cycles[harness.s_axis_tdest].push_back(cycle);
      end
      if (harness.dut.sample_req.valid) begin
        pop_cycles[harness.dut.sample_req.channel].push_back(cycle);
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (harness.dut.chan_ctl.chan_reset[c]) begin
          reset_cycles[c].push_back(cycle);
        end
      end
    end
  end
end

// Overflow count of one channel when pushes take effect push_delay cycles
// and pops pop_delay cycles after they are seen, pops first within a cycle
// unless push_first is set. Samples accepted at or before a reset cycle,
// and pops requested before it, never reach the partition after it.
function automatic longint unsigned partition_overflow(
    input chan_t channel, input int unsigned size, input int unsigned push_delay,
    input int unsigned pop_delay, input bit push_first);
  longint unsigned overflow;
  longint unsigned now;
  longint unsigned last;
  int unsigned occupancy;
  int unsigned push_index;
  int unsigned pop_index;
  int unsigned reset_index;
  bit push_due;
  bit pop_due;

  overflow = 0;
  occupancy = 0;
  push_index = 0;
  pop_index = 0;
  reset_index = 0;
  last = 0;
  if (push_cycles[channel].size() != 0) begin
    last = push_cycles[channel][$] + 4;
  end
  for (now = 0; now <= last; now++) begin
    push_due = push_index < push_cycles[channel].size()
          && push_cycles[channel][push_index] + 64'(push_delay) == now;
    pop_due = pop_index < pop_cycles[channel].size()
          && pop_cycles[channel][pop_index] + 64'(pop_delay) == now;
    while (reset_index < reset_cycles[channel].size() && reset_cycles[channel][reset_index] < now)
      begin
      reset_index++;
    end
    if (reset_index < reset_cycles[channel].size() && reset_cycles[channel][reset_index] == now)
      begin
      occupancy = 0;
      while (push_index < push_cycles[channel].size()
               && push_cycles[channel][push_index] <= now) begin
        push_index++;
      end
      while (pop_index < pop_cycles[channel].size() && pop_cycles[channel][pop_index] <= now) begin
        pop_index++;
      end
      continue;
    end
    if (pop_due && !push_first && occupancy > 0) begin
      occupancy--;
    end
    if (push_due) begin
      if (occupancy < size) begin
        occupancy++;
      end else begin
        overflow++;
      end
      push_index++;
    end
    if (pop_due) begin
      if (push_first && occupancy > 0) begin
        occupancy--;
      end
      pop_index++;
    end
  end
  return overflow;
endfunction

// Channels are released one at a time once their credits are used up, so
// no beat of the channel is presented at its reset
task automatic quota_reset(input int unsigned channel);
  longint unsigned waits;
  waits = 0;
  while (sink.granted[channel] != 0 || seen_presented[channel]) begin
    @(tick);
    waits++;
    if (waits > QUOTA_CREDIT_LIMIT) begin
      fail($sformatf(
           "channel %0d still holds %0d sink credits after the release",
           channel,
           sink.granted[channel]
           ));
    end
  end
  board.hold[channel] = 1'b0;
  board.held_beats[channel].delete();
  board.pending[channel].delete();
  board.expected[channel].delete();
  board.old_window[channel] = 0;
  reset_from(cycle + 1, 16'(1) << channel, channel, 1'b0);
  wait_cycles(2);
  sink.withhold[channel] = 1'b0;
  sink.stall_enable[channel] = 1'b1;
endtask

task automatic test_quotas_full();
  logic [31:0] data;
  longint unsigned start;
  longint unsigned window_end;
  longint unsigned overflow[QUOTA_VARIANTS];
  longint unsigned low;
  longint unsigned high;
  longint unsigned counted;
  longint unsigned exact[QUOTA_VARIANTS];
  longint unsigned gap_min;
  longint unsigned gap_max;
  int unsigned size;
  int unsigned order[$];
  bit full;

  for (int unsigned v = 0; v < QUOTA_VARIANTS; v++) begin
    exact[v] = 0;
  end
  quota_watch = 1'b1;
  source.start();
  wait_cycles(QUOTA_LEAD);

  // Window
  start = cycle;
  tready_low = 1'b1;
  harness.m_axis_tready <= 1'b0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    board.hold[c] = 1'b1;
    sink.withhold[c] = 1'b1;
    sink.stall[c] = 0;
    sink.stall_enable[c] = 1'b0;
    source.set_rate(c, stim[c].symbol_rate_hz * QUOTA_SPEEDUP);
  end
  do begin
    wait_cycles(500);
    full = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      size = 32'(stim[c].part[16+:PART_SIZE_W]);
      if (partition_overflow(chan_t'(c), size, 0, 0, 1'b0) < QUOTA_MIN_DROPS) begin
        full = 1'b0;
      end
    end
    if (cycle - start > QUOTA_WINDOW_MAX) begin
      fail("partitions not all full by the end of the window");
    end
  end while (!full);
  $display("MEASURE quota_fill_cycles %0d", cycle - start);
  wait_cycles(QUOTA_OVERFILL);
  apb_expect(REG_OVF_FLAGS, 32'hFFFF, "OVF_FLAGS with every partition full");
  apb_read(REG_IRQ_STATUS, data);
  if (!data[IRQ_OVERFLOW]) begin
    fail($sformatf("IRQ_STATUS reads 0x%08h with every partition full", data));
  end
  window_end = cycle;
  $display("MEASURE quota_window_cycles %0d", window_end - start);

  // Release, then a reset of each channel in a drawn order
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    source.set_rate(c, stim[c].symbol_rate_hz);
    order.push_back(c);
  end
  tready_low = 1'b0;
  order.shuffle();
  foreach (order[k]) begin
    quota_reset(order[k]);
    wait_cycles(64'(test_rng.below(300)));
  end
  drain_quiet();

  // Counters against the partition model
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    size = 32'(stim[c].part[16+:PART_SIZE_W]);
    overflow[0] = partition_overflow(chan_t'(c), size, 0, 0, 1'b0);
    overflow[1] = partition_overflow(chan_t'(c), size, 0, 0, 1'b1);
    overflow[2] = partition_overflow(chan_t'(c), size, 0, 1, 1'b0);
    overflow[3] = partition_overflow(chan_t'(c), size, 0, 2, 1'b0);
    overflow[4] = partition_overflow(chan_t'(c), size, 1, 0, 1'b0);
    overflow[5] = partition_overflow(chan_t'(c), size, 1, 1, 1'b0);
    overflow[6] = partition_overflow(chan_t'(c), size, 1, 2, 1'b0);
    low = overflow[0];
    high = overflow[0];
    for (int unsigned v = 1; v < QUOTA_VARIANTS; v++) begin
      low  = overflow[v] < low ? overflow[v] : low;
      high = overflow[v] > high ? overflow[v] : high;
    end
    apb_read(chan_reg(c, REG_CNT_OVERFLOW), data);
    counted = 64'(data);
    for (int unsigned v = 0; v < QUOTA_VARIANTS; v++) begin
      exact[v] += overflow[v] == counted ? 1 : 0;
    end
    $display("MEASURE quota_ch%02d overflow %0d model %0d to %0d (%0d %0d %0d %0d %0d %0d %0d)", c,
             counted, low, high, overflow[0], overflow[1], overflow[2], overflow[3], overflow[4],
             overflow[5], overflow[6]);
    if (counted != overflow[0] || counted == 0) begin
      fail($sformatf(
           "CNT_OVERFLOW of channel %0d reads %0d, partition model %0d (range %0d to %0d)",
           c,
           counted,
           overflow[0],
           low,
           high
           ));
    end
    expect_count(c, REG_CNT_DISCARD, reset_samples[c], "CNT_DISCARD");
    apb_read(chan_reg(c, REG_CNT_DROP), data);
    $display("MEASURE quota_ch%02d drops %0d symbols_after_reset %0d", c, data,
             board.epoch_received[c]);
    if (board.epoch_received[c] < 100) begin
      fail($sformatf("channel %0d sent only %0d symbols after its reset", c, board.epoch_received[c]
           ));
    end

    // Pops of one channel in the window
    gap_min = '1;
    gap_max = 0;
    for (int unsigned k = 1; k < pop_cycles[c].size(); k++) begin
      if (pop_cycles[c][k-1] >= start && pop_cycles[c][k] <= window_end) begin
        gap_min = pop_cycles[c][k] - pop_cycles[c][k-1] < gap_min ?
              pop_cycles[c][k] - pop_cycles[c][k-1] : gap_min;
        gap_max = pop_cycles[c][k] - pop_cycles[c][k-1] > gap_max ?
              pop_cycles[c][k] - pop_cycles[c][k-1] : gap_max;
      end
    end
    $display("MEASURE quota_ch%02d pop_gap_min %0d pop_gap_max %0d", c, gap_min, gap_max);
  end
  $display("MEASURE quota_model_exact_matches %0d %0d %0d %0d %0d %0d %0d", exact[0], exact[1],
           exact[2], exact[3], exact[4], exact[5], exact[6]);
  apb_write(REG_OVF_FLAGS, 32'hFFFF);
  apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS after the clear");
  apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
  print_measurements();
  print_lock_and_saturation();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic scenario_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "random": test_random();
    "global_reset": test_global_reset();
    "quotas_full": test_quotas_full();
    default: handled = 1'b0;
  endcase
endtask
