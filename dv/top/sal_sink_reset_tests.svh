// ============================================================================
// sal_sink_reset_tests.svh: sink reset alone on credit_clear
// ============================================================================

// ============================================================================
// Limits
// ============================================================================
// Channel 5 runs at 4 Msym/s among channels at 0.6 to 2 Msym/s, every sink
// channel has eight places, and BLOCK_TIMEOUT keeps its reset value. The
// consumer of channel 5 is paused until the channel blocks, and the sink then
// resets itself. After each reset every consumer is paused until its channel
// has filled its places and one more symbol had time to reach the queue, so
// a credit too many is an overrun and a credit too few leaves a place empty.
localparam int unsigned SINK_RESET_CHANNEL = 5;
localparam int unsigned SINK_HELD_CHANNEL = 0;
localparam int unsigned SINK_RESET_PLACES = 8;
localparam int unsigned SINK_RESET_ROUNDS = 3;
localparam int unsigned SINK_CLEAR_CYCLES[SINK_RESET_ROUNDS] = '{4, 9, 1};
localparam longint unsigned SINK_BLOCK_TIMEOUT = 1024;
localparam longint unsigned SINK_FIRST_FILL_LIMIT = 4000;
localparam longint unsigned SINK_BLOCK_EARLY = 64;
localparam longint unsigned SINK_BLOCK_LATE = 64;
localparam longint unsigned SINK_PRESENT_LIMIT = 200;
localparam longint unsigned SINK_HELD_LIMIT = 2000;
localparam longint unsigned SINK_WAIT_AFTER_CLEAR = 8;
localparam longint unsigned SINK_RESET_GAP = 200;
localparam longint unsigned SINK_RESTART_SLACK = 16;
localparam longint unsigned SINK_GRANT_SPAN = 64'(NUM_CHANNELS * SINK_RESET_PLACES);
localparam longint unsigned SINK_EGRESS_SLACK = 64;
localparam longint unsigned SINK_HOLD_MAX = 700;
localparam longint unsigned SINK_HOLD_MARGIN = 64;

function automatic bit sink_reset_is_test();
  return test_name == "sink_reset";
endfunction

// Random consumer stalls are off, because a stall that starts as a pause
// ends would hold the channel past the block timeout.
function automatic bit sink_reset_profile();
  if (!sink_reset_is_test()) begin
    return 1'b0;
  end
  case_name = "sink_reset";
  sink.consume_percent = 25;
  sink.stall_permille = 0;
  sink.credit_gap_percent = 20;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    sink.places[c] = SINK_RESET_PLACES;
    sink.free_places[c] = SINK_RESET_PLACES;
  end
  sink.paused[SINK_RESET_CHANNEL] = 1'b1;
  return 1'b1;
endfunction

function automatic longint unsigned sink_period(input chan_t channel);
  return longint'($ceil(CLOCK_HZ / stim[channel].symbol_rate_hz));
endfunction

// The sink grants one credit per cycle over its sixteen channels, so the
// blocked channel holds a credit within sixteen cycles of the fall and leaves
// the blocked state. A blocked channel is picked at its rate, so the first
// symbol it retires after that comes within a symbol period, and two periods
// cover a symbol that retired just before the credit arrived.
function automatic longint unsigned sink_resend_bound();
  return 64'(NUM_CHANNELS) + 2 * sink_period(chan_t'(SINK_RESET_CHANNEL)) + SINK_EGRESS_SLACK;
endfunction

// ============================================================================
// Blocked channel
// ============================================================================
// The channel last sent in cycle last_send and holds no credit, so it must
// not be blocked before BLOCK_TIMEOUT cycles have passed and must be blocked
// once its queue has waited that long. The checks are split into steps so a
// refill can run them while it waits for the slower channels.
typedef enum int unsigned {
  BLOCK_EARLY,
  BLOCK_POLL,
  BLOCK_SEEN
} sink_block_step_e;

function automatic longint unsigned sink_block_limit(input longint unsigned last_send);
  return last_send + SINK_BLOCK_TIMEOUT + 2 * sink_period(chan_t'(SINK_RESET_CHANNEL)) +
      SINK_BLOCK_LATE;
endfunction

// One step, taken once the cycle is due for it
task automatic sink_block_check(input int unsigned round, input longint unsigned last_send,
                                inout sink_block_step_e step);
  int unsigned channel;
  logic [31:0] data;
  logic [31:0] mask;

  channel = SINK_RESET_CHANNEL;
  mask = 32'(1) << channel;
  case (step)
    BLOCK_EARLY: begin
      if (cycle < last_send + SINK_BLOCK_TIMEOUT - SINK_BLOCK_EARLY) begin
        return;
      end
      apb_read(REG_BLOCKED, data);
      if (data != 0) begin
        fail($sformatf(
             "BLOCKED reads 0x%08h %0d cycles after channel %0d last sent",
             data,
             cycle - last_send,
             channel
             ));
      end
      step = BLOCK_POLL;
    end
    BLOCK_POLL: begin
      apb_read(REG_BLOCKED, data);
      if ((data & ~mask) != 0) begin
        fail($sformatf("BLOCKED reads 0x%08h while only channel %0d lacks credits", data, channel));
      end
      if (!data[channel]) begin
        if (cycle > sink_block_limit(last_send)) begin
          fail($sformatf(
               "channel %0d not blocked %0d cycles after its last send", channel, cycle - last_send
               ));
        end
        return;
      end
      $display("MEASURE sink_round%0d_blocked_read_after %0d", round, cycle - last_send);
      apb_read(chan_reg(channel, REG_STATUS), data);
      if (!data[STATUS_BLOCKED]) begin
        fail($sformatf("STATUS of channel %0d reads 0x%08h, blocked bit clear", channel, data));
      end
      apb_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_BLOCKED]) begin
        fail($sformatf("IRQ_STATUS reads 0x%08h, blocked bit clear", data));
      end
      apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_BLOCKED);
      apb_read(REG_IRQ_STATUS, data);
      if (data[IRQ_BLOCKED]) begin
        fail($sformatf("IRQ_STATUS reads 0x%08h after the blocked bit was cleared", data));
      end
      step = BLOCK_SEEN;
    end
    default: begin
    end
  endcase
endtask

task automatic sink_expect_blocked(input int unsigned round, input longint unsigned last_send);
  sink_block_step_e step;
  step = BLOCK_EARLY;
  window_first.push_back(last_send > DROP_LEAD ? last_send - DROP_LEAD : 0);
  while (step != BLOCK_SEEN) begin
    @(tick);
    sink_block_check(round, last_send, step);
  end
endtask

// ============================================================================
// One reset of the sink
// ============================================================================
// Round 0 starts the clear with a beat waiting and TREADY low, and keeps
// TREADY low for a few cycles after it. Round 1 still presents a credit in
// its first clear cycle, from places of channel 0 that the sink kept back
// for it. Round 2 clears for one cycle at a random time. Returns the first
// cycle in which credit_restart is low again.
task automatic sink_restart(input int unsigned round, output longint unsigned fall);
  int unsigned length;
  longint unsigned falls;
  longint unsigned beats;
  longint unsigned cleared;
  longint unsigned start;
  longint unsigned limit;
  longint unsigned waits;

  length  = SINK_CLEAR_CYCLES[round];
  falls   = restart_falls;
  beats   = sink.restart_beats;
  cleared = sink.cleared_credits;

  if (round == 0) begin
    tready_low = 1'b1;
    harness.m_axis_tready <= 1'b0;
    waits = 0;
    do begin
      @(tick);
      waits++;
    end while (harness.m_axis_tvalid !== 1'b1 && waits < SINK_PRESENT_LIMIT);
    if (harness.m_axis_tvalid !== 1'b1) begin
      fail("no beat presented with TREADY low");
    end
  end else if (round == 1) begin
    sink.withhold[SINK_HELD_CHANNEL] = 1'b1;
    waits = 0;
    while (sink.free_places[SINK_HELD_CHANNEL] < 2) begin
      @(tick);
      waits++;
      if (waits > SINK_HELD_LIMIT) begin
        fail($sformatf("channel %0d freed no places in the sink", SINK_HELD_CHANNEL));
      end
    end
    sink.withhold[SINK_HELD_CHANNEL] = 1'b0;
  end else begin
    wait_cycles(64'(test_rng.below(SINK_RESET_GAP)));
  end

  // The clear starts two cycles after the request
  start = cycle + 2;
  sink.reset_self(length, round == 1);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    sink.paused[c] = 1'b1;
  end
  limit = start + 64'(length) + SINK_RESTART_SLACK;
  if (round == 0) begin
    wait_cycle(start + 64'(length) + SINK_WAIT_AFTER_CLEAR - 1);
    tready_low = 1'b0;
    limit += SINK_WAIT_AFTER_CLEAR;
  end
  while (restart_falls == falls) begin
    @(tick);
    if (cycle > limit) begin
      fail($sformatf(
           "credit_restart did not fall within %0d cycles of the sink reset of cycle %0d%s",
           limit - start,
           start,
           sink.restart_seen ? "" : ", and it never rose"
           ));
    end
  end
  fall = restart_fall_cycle;
  $display("MEASURE sink_round%0d_clear_cycles %0d clear_start %0d restart_fall %0d", round,
           length, start, fall);

  if (round == 0 && sink.restart_beats == beats) begin
    fail("no beat waited through the credit restart");
  end
  if (round == 1) begin
    $display("MEASURE sink_round1_credits_in_clear %0d", sink.cleared_credits - cleared);
    if (sink.cleared_credits == cleared) begin
      $display("NOTE credit_ready was low in the first clear cycle, so no credit was dropped");
    end
  end
endtask

// ============================================================================
// Refill after a reset
// ============================================================================
// Every channel must fill exactly its places, the one taken by a beat during
// the restart included. Channel 5 must send again within the resend bound
// and leave the blocked state. Its consumer stays paused unless this is the
// last round, so that it blocks again, which is checked here as well.
task automatic sink_refill(input int unsigned round, input longint unsigned fall, input bit last);
  int unsigned x;
  bit active[NUM_CHANNELS];
  bit filled[NUM_CHANNELS];
  bit done[NUM_CHANNELS];
  longint unsigned fill_cycle[NUM_CHANNELS];
  longint unsigned bound[NUM_CHANNELS];
  longint unsigned mark;
  longint unsigned resend_bound;
  bit resent;
  bit all_done;
  sink_block_step_e step;
  logic [31:0] data;

  x = SINK_RESET_CHANNEL;
  mark = board.received[x];
  resend_bound = sink_resend_bound();
  window_last.push_back(fall + resend_bound);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    active[c] = stim[c] != null;
    filled[c] = 1'b0;
    done[c] = !active[c];
    fill_cycle[c] = 0;
    bound[c] = active[c] ?
        fall + SINK_GRANT_SPAN + 64'(sink.places[c] + 3) * sink_period(chan_t'(c)) : 0;
  end
  resent = 1'b0;
  step   = last ? BLOCK_SEEN : BLOCK_EARLY;

  do begin
    @(tick);
    if (!resent && board.received[x] > mark) begin
      resent = 1'b1;
      $display("MEASURE sink_round%0d_resend_cycles %0d bound %0d", round, cycle - fall,
               resend_bound);
      apb_read(REG_BLOCKED, data);
      if (data != 0) begin
        fail($sformatf("BLOCKED reads 0x%08h after channel %0d sent again", data, x));
      end
      apb_read(chan_reg(x, REG_STATUS), data);
      if (data[STATUS_BLOCKED]) begin
        fail($sformatf("STATUS of channel %0d reads 0x%08h after it sent again", x, data));
      end
    end
    if (!resent && cycle > fall + resend_bound) begin
      fail($sformatf(
           "channel %0d sent nothing within %0d cycles after credit_restart fell", x, resend_bound
           ));
    end

    all_done = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      all_done = 1'b0;
      if (!filled[c]) begin
        if (sink.occupied[c] == sink.places[c] && sink.granted[c] == 0) begin
          filled[c] = 1'b1;
          fill_cycle[c] = cycle;
          if (c == x && board.received[x] - mark != 64'(sink.places[x])) begin
            fail($sformatf(
                 "channel %0d sent %0d symbols into its %0d places",
                 x,
                 board.received[x] - mark,
                 sink.places[x]
                 ));
          end
          if (c == x && !last) begin
            window_first.push_back(cycle - DROP_LEAD);
          end
        end else if (cycle > bound[c]) begin
          fail($sformatf(
               "channel %0d filled %0d of its %0d places, %0d credits unused, %0d cycles after credit_restart fell",
               c,
               sink.occupied[c],
               sink.places[c],
               sink.granted[c],
               cycle - fall
               ));
        end
      end else if ((last_retire[c] > fill_cycle[c] && cycle >= last_retire[c] + SINK_HOLD_MARGIN)
                   || cycle >= fill_cycle[c] + SINK_HOLD_MAX) begin
        done[c] = 1'b1;
        if (c != x || last) begin
          sink.paused[c] = 1'b0;
        end
        $display("MEASURE sink_round%0d_ch%02d filled %0d held %0d", round, c,
                 fill_cycle[c] - fall, cycle - fill_cycle[c]);
      end
    end
    if (filled[x]) begin
      sink_block_check(round + 1, fill_cycle[x], step);
    end
  end while (!all_done || step != BLOCK_SEEN);
endtask

// ============================================================================
// Test sink_reset
// ============================================================================
task automatic test_sink_reset();
  int unsigned x;
  longint unsigned last_send;
  longint unsigned fall;
  longint unsigned waits;
  logic [31:0] data;

  x = SINK_RESET_CHANNEL;
  if (stim[x] == null) begin
    fail($sformatf("no stimulus for channel %0d", x));
  end
  apb_expect(REG_BLOCK_TIMEOUT, 32'(SINK_BLOCK_TIMEOUT), "BLOCK_TIMEOUT");
  board.allow_drops[x] = 1'b1;
  restart_check = 1'b1;
  source.start();

  // The places granted after rst_n
  waits = 0;
  while (sink.occupied[x] != sink.places[x] || sink.granted[x] != 0) begin
    @(tick);
    waits++;
    if (waits > SINK_FIRST_FILL_LIMIT) begin
      fail($sformatf(
           "channel %0d filled %0d of its %0d places after reset",
           x,
           sink.occupied[x],
           sink.places[x]
           ));
    end
  end
  last_send = cycle;
  if (board.received[x] != 64'(sink.places[x])) begin
    fail($sformatf(
         "channel %0d sent %0d symbols into its %0d places", x, board.received[x], sink.places[x]));
  end
  sink_expect_blocked(0, last_send);

  for (int unsigned round = 0; round < SINK_RESET_ROUNDS; round++) begin
    sink_restart(round, fall);
    sink_refill(round, fall, round + 1 == SINK_RESET_ROUNDS);
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null && !source.remaining(c)) begin
      fail($sformatf("stimulus of channel %0d ended before the last sink reset was checked", c));
    end
  end

  drain_quiet();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    expect_counters(c, 0, 0, c == x ? board.drops[c] : 0);
  end
  if (board.drops[x] == 0) begin
    fail($sformatf("channel %0d dropped nothing while blocked", x));
  end
  if (board.drops_outside(chan_t'(x), window_first, window_last) != 0) begin
    fail($sformatf("channel %0d dropped symbols outside its blocked spans", x));
  end
  apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
  apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
  apb_read(REG_IRQ_STATUS, data);
  if (data[IRQ_BLOCKED] || data[IRQ_OVERFLOW]) begin
    fail($sformatf("IRQ_STATUS reads 0x%08h after the last sink reset", data));
  end
  if (sink.resets != 64'(SINK_RESET_ROUNDS) || restart_falls != 64'(SINK_RESET_ROUNDS)) begin
    fail($sformatf(
         "%0d sink resets and %0d restart ends, expected %0d each",
         sink.resets,
         restart_falls,
         SINK_RESET_ROUNDS
         ));
  end

  print_measurements();
  $display("MEASURE sink_resets %0d", sink.resets);
  $display("MEASURE sink_restart_beats %0d", sink.restart_beats);
  $display("MEASURE sink_restart_beats_launched %0d", sink.restart_beats_launched);
  $display("MEASURE sink_credits_in_clear %0d", sink.cleared_credits);
  $display("MEASURE sink_drops_ch%02d %0d", x, board.drops[x]);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      $display("MEASURE sink_symbols_ch%02d %0d", c, board.received[c]);
    end
  end
endtask

task automatic sink_reset_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "sink_reset": test_sink_reset();
    default: handled = 1'b0;
  endcase
endtask
