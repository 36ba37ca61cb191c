// ============================================================================
// sal_reset_sweep_tests.svh: per-channel reset swept across one slot
// ============================================================================

// ============================================================================
// Limits
// ============================================================================
// The write of sweep step k starts k cycles after a pick of the backlogged
// channel, so its reset cycle lies 4 + k cycles after that pick. Steps run
// over two turnarounds, and a slot offset that no step reached is then aimed
// at in the slot of the channel's next pick.
localparam int unsigned SWEEP_CHANNEL = 0;
localparam int unsigned SWEEP_STEPS = 66;
localparam int unsigned SWEEP_PICK_OFFSETS = 72;
localparam int unsigned SWEEP_SLOT_SPAN = 33;
localparam longint unsigned SWEEP_BACKLOG = 400;
localparam longint unsigned SWEEP_PICK_LIMIT = 2000;
localparam longint unsigned SWEEP_SETTLE = 6;
localparam longint unsigned SWEEP_RECOVER = 500;
localparam int unsigned SWEEP_AIM_TRIES = 8;
localparam logic [31:0] SWEEP_STATUS_CARE = 32'h0000_001D;
localparam logic [31:0] SWEEP_STATUS_AFTER = 32'h0000_0011;

int unsigned sweep_failures = 0;
longint unsigned sweep_pick_hits[SWEEP_PICK_OFFSETS];

function automatic bit sweep_is_test();
  return test_name == "reset_sweep";
endfunction

function automatic bit sweep_profile();
  if (!sweep_is_test()) begin
    return 1'b0;
  end
  case_name = "mix16";
  sink.consume_percent = 25;
  sink.stall_permille = 1;
  sink.stall_min = 100;
  sink.stall_max = 400;
  sink.credit_gap_percent = 20;
  return 1'b1;
endfunction

function automatic void sweep_case(input int unsigned step, input int unsigned channel,
                                   input string register, input logic [31:0] expected,
                                   input logic [31:0] got);
  $display("FAILCASE test %s step %0d channel %0d register %s expected 0x%0h got 0x%0h", test_name,
           step, channel, register, expected, got);
  sweep_failures++;
endfunction

task automatic sweep_expect(input int unsigned step, input int unsigned channel,
                            input string register, input logic [11:0] address,
                            input logic [31:0] care, input logic [31:0] expected);
  logic [31:0] data;
  apb_read(address, data);
  if ((data & care) !== (expected & care)) begin
    sweep_case(step, channel, register, expected & care, data & care);
  end
endtask

// ============================================================================
// One reset
// ============================================================================
// The channel's sink credits are withheld until its queue and partition
// hold a backlog, then returned, and the write is timed from its second pick
// after that. From the write on, the source sends the channel at most one
// more sample, forced into the reset cycle, so no pick follows the reset
// until the hold is lifted and the registers read their values after reset.
task automatic sweep_once(input int unsigned step, input bit aimed);
  int unsigned channel;
  logic [15:0] mask;
  longint unsigned first_pick;
  longint unsigned lead;
  longint unsigned start;
  longint unsigned reset_at;
  longint unsigned offset;
  bit found;

  channel = SWEEP_CHANNEL;
  mask = 16'(1) << channel;
  sink.stall[channel] = 0;
  sink.stall_enable[channel] = 1'b0;
  sink.withhold[channel] = 1'b1;
  wait_cycles(SWEEP_BACKLOG);
  sink.withhold[channel] = 1'b0;
  wait_pick(channel, SWEEP_PICK_LIMIT, found);
  first_pick = cycle;
  if (found) begin
    wait_pick(channel, SWEEP_PICK_LIMIT, found);
  end
  if (!found) begin
    fail($sformatf("channel %0d not picked after its credits returned", channel));
  end

  // An aimed step takes the pick gap and the pick-to-slot delay of the last
  // two picks as those of the next pick
  lead = 0;
  if (aimed && last_slot[channel] >= first_pick) begin
    lead = cycle - first_pick + last_slot[channel] - first_pick - 4;
  end
  start = cycle + lead + 64'(step);
  reset_at = start + 4;
  if (cycle < start) begin
    wait_cycle(start);
  end
  source.due[channel] = 0;
  source.hold_from(channel, source.next_sample[channel] + 1);
  force_at[start+3] = int'(channel);
  apb_write_now(REG_CHAN_RESET, 32'(mask));
  wait_cycle(reset_at);
  offset = reset_at - last_pick[channel];
  if (offset < 64'(SWEEP_PICK_OFFSETS)) begin
    sweep_pick_hits[int'(offset)]++;
  end
  $display(
      "MEASURE sweep step %0d %s reset %0d cycles after the last pick, %0d after the last slot start",
      step, aimed ? "aimed" : "swept", offset, reset_at - last_slot[channel]);
  wait_cycle(reset_at + SWEEP_SETTLE);

  // Registers after the reset
  sweep_expect(step, channel, "SYMBOLS", symbols_reg(channel), '1, '0);
  sweep_expect(step, channel, "STATUS bits 4:2, 0", chan_reg(channel, REG_STATUS),
               SWEEP_STATUS_CARE, SWEEP_STATUS_AFTER);
  sweep_expect(step, channel, "SEED", seed_reg(channel), '1, '0);
  sweep_expect(step, channel, "PENDING", REG_PENDING, 32'(mask), '0);
  sweep_expect(step, channel, "BLOCKED", REG_BLOCKED, 32'(mask), '0);
  sweep_expect(step, channel, "OVF_FLAGS", REG_OVF_FLAGS, 32'(mask), '0);
  sweep_expect(step, channel, "CNT_OVERFLOW", chan_reg(channel, REG_CNT_OVERFLOW), '1, '0);
  sweep_expect(step, channel, "CNT_DROP", chan_reg(channel, REG_CNT_DROP), '1, '0);
  sweep_expect(step, channel, "CNT_DISCARD", chan_reg(channel, REG_CNT_DISCARD), '1,
               32'(reset_samples[channel]));

  source.hold_from(channel, '1);
  sink.stall_enable[channel] = 1'b1;
  wait_cycles(SWEEP_RECOVER);
endtask

// ============================================================================
// Test reset_sweep
// ============================================================================
task automatic test_reset_sweep();
  string hits;
  int unsigned distinct;

  for (int unsigned k = 0; k < SWEEP_PICK_OFFSETS; k++) begin
    sweep_pick_hits[k] = 0;
  end
  source.start();
  wait_cycles(6000);
  for (int unsigned step = 0; step < SWEEP_STEPS; step++) begin
    sweep_once(step, 1'b0);
  end
  for (int unsigned k = 0; k < SWEEP_SLOT_SPAN; k++) begin
    for (int unsigned tries = 0; tries < SWEEP_AIM_TRIES && slot_offset_hits[k] == 0; tries++) begin
      sweep_once(k, 1'b1);
    end
  end
  drain_quiet();
  print_measurements();
  print_reset_measurements();

  hits = "";
  distinct = 0;
  for (int unsigned k = 0; k < SWEEP_PICK_OFFSETS; k++) begin
    hits = {hits, $sformatf(" %0d", sweep_pick_hits[k])};
    distinct += sweep_pick_hits[k] != 0 ? 1 : 0;
  end
  $display("MEASURE sweep_reset_after_pick_hits%s", hits);
  $display("MEASURE sweep_distinct_offsets_after_pick %0d", distinct);
  for (int unsigned k = 0; k < SWEEP_SLOT_SPAN; k++) begin
    if (slot_offset_hits[k] == 0) begin
      fail($sformatf("no reset landed %0d cycles after a slot start", k));
    end
  end

  // Every channel at the end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    expect_counters(c, 0, reset_samples[c], 0);
    if (c != SWEEP_CHANNEL && board.epochs[c] != 0) begin
      fail($sformatf("channel %0d was reset", c));
    end
  end
  if (board.epoch_received[SWEEP_CHANNEL] < 100) begin
    fail($sformatf(
         "channel %0d sent only %0d symbols after its last reset",
         SWEEP_CHANNEL,
         board.epoch_received[SWEEP_CHANNEL]
         ));
  end
  if (sweep_failures != 0) begin
    fail($sformatf("%0d failed register checks", sweep_failures));
  end
endtask

task automatic sweep_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "reset_sweep": test_reset_sweep();
    default: handled = 1'b0;
  endcase
endtask
