// ============================================================================
// sal_enable_tests.svh: enable refusal rules under traffic
// ============================================================================

// ============================================================================
// Limits and registers
// ============================================================================
localparam logic [11:0] RULES_REG_RATE_CAP = 12'h038;
localparam logic [31:0] RULES_RATE_CAP_RESET = 32'd301989;
localparam logic [15:0] RULES_RATE_MIN = 16'd1573;
localparam logic [15:0] RULES_RATE_MAX = 16'd25165;
localparam int unsigned RULES_PART_MIN = 16;
localparam int unsigned RULES_RAM_DEPTH = 2048;
localparam int unsigned RULES_IRQ_ADMIT = 1;
localparam int unsigned RULES_IRQ_PART = 2;
localparam logic [31:0] RULES_IRQ_ALL = 32'h0000_003F;
localparam longint unsigned RULES_TRAFFIC = 12000;
localparam longint unsigned RULES_QUIET = 300;
localparam longint unsigned RULES_RELEASE_LIMIT = 16;

// Channels of the mixed writes. The bystander runs throughout, the quota
// channel gets a partition below the minimum size and the rate channel a rate
// over RATE_MAX or a share of the total load.
localparam int unsigned RULES_BYSTANDER = 4;
localparam int unsigned RULES_QUOTA = 2;
localparam int unsigned RULES_RATE = 5;
localparam int unsigned RULES_LATE = 6;
localparam logic [15:0] RULES_GROUP = 16'h002F;

int unsigned rules_failures = 0;
logic [15:0] rules_enabled = '0;

function automatic bit rules_is_test();
  return test_name == "enable_rules";
endfunction

function automatic bit rules_profile();
  if (!rules_is_test()) begin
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

function automatic logic [31:0] rules_part(input int unsigned base, input int unsigned size);
  return (32'(size) << 16) | 32'(base);
endfunction

// ============================================================================
// Checks
// ============================================================================
function automatic void rules_case(input string name, input int channel, input string register,
                                   input logic [31:0] expected, input logic [31:0] got);
  $display("FAILCASE test %s case %s channel %0d register %s expected 0x%0h got 0x%0h", test_name,
           name, channel, register, expected, got);
  rules_failures++;
endfunction

// ENABLE write and its outcome
task automatic rules_enable(input string name, input logic [15:0] value,
                            input logic [15:0] enabled_expected, input logic [15:0] admit_bits,
                            input logic [15:0] admit_care, input logic [15:0] part_bits,
                            input logic [15:0] part_care);
  logic [31:0] unused_data;
  logic        error;

  harness.apb.access(1'b1, REG_ENABLE, 32'(value), unused_data, error);
  if (error !== 1'b0) begin
    rules_case(name, -1, "pslverr", 0, 32'(error));
  end
  rules_check_outcome(name, enabled_expected, admit_bits, admit_care, part_bits, part_care);
endtask

// Error bits are checked under the care masks only. A wrong enabled set is
// written back to the expected one, so that later cases start from the
// state they assume.
task automatic rules_check_outcome(input string name, input logic [15:0] enabled_expected,
                                   input logic [15:0] admit_bits, input logic [15:0] admit_care,
                                   input logic [15:0] part_bits, input logic [15:0] part_care);
  logic [31:0] enable_word;
  logic [31:0] admit;
  logic [31:0] part;
  logic [31:0] irq_status;
  logic [31:0] status;
  logic [31:0] irq_expected;

  apb_read(REG_ENABLE, enable_word);
  apb_read(REG_ADMIT_ERR, admit);
  apb_read(REG_PART_ERR, part);
  apb_read(REG_IRQ_STATUS, irq_status);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (enable_word[c] !== enabled_expected[c]) begin
      rules_case(name, c, "ENABLE", 32'(enabled_expected[c]), 32'(enable_word[c]));
    end
    apb_read(chan_reg(c, REG_STATUS), status);
    if ((status & 32'h1) !== 32'(enabled_expected[c])) begin
      rules_case(name, c, "STATUS bit 0", 32'(enabled_expected[c]), status & 32'h1);
    end
    if (admit_care[c] && admit[c] !== admit_bits[c]) begin
      rules_case(name, c, "ADMIT_ERR", 32'(admit_bits[c]), 32'(admit[c]));
    end
    if (part_care[c] && part[c] !== part_bits[c]) begin
      rules_case(name, c, "PART_ERR", 32'(part_bits[c]), 32'(part[c]));
    end
    if (admit[c] === 1'b1 && part[c] === 1'b1) begin
      rules_case(name, c, "ADMIT_ERR and PART_ERR", 32'h1, 32'h3);
    end
  end
  if (enable_word[31:16] !== '0 || admit[31:16] !== '0 || part[31:16] !== '0) begin
    rules_case(name, -1, "ENABLE, ADMIT_ERR or PART_ERR bits 31:16", 0, {
               enable_word[31:16], admit[31:16] | part[31:16]});
  end
  irq_expected = '0;
  irq_expected[RULES_IRQ_ADMIT] = admit[15:0] != '0;
  irq_expected[RULES_IRQ_PART] = part[15:0] != '0;
  if ((irq_status & 32'h6) !== irq_expected) begin
    rules_case(name, -1, "IRQ_STATUS bits 2:1", irq_expected, irq_status & 32'h6);
  end
  if ((admit[15:0] & ~admit_care) != '0 || (part[15:0] & ~part_care) != '0) begin
    $display("NOTE case %s: ADMIT_ERR 0x%04h PART_ERR 0x%04h, unstated bits 0x%04h and 0x%04h",
             name, admit[15:0], part[15:0], admit[15:0] & ~admit_care, part[15:0] & ~part_care);
  end

  apb_write(REG_ADMIT_ERR, 32'h0000_FFFF);
  apb_write(REG_PART_ERR, 32'h0000_FFFF);
  apb_write(REG_IRQ_STATUS, RULES_IRQ_ALL);
  if (enable_word[15:0] !== enabled_expected) begin
    apb_write(REG_ENABLE, 32'(enabled_expected));
  end
  rules_enabled = enabled_expected;
endtask

// Refused write of one channel, whose error bit is the only one set
task automatic rules_refused(input string name, input int unsigned channel, input bit admission);
  logic [15:0] bit_mask;
  bit_mask = 16'(1) << channel;
  rules_enable(name, rules_enabled | bit_mask, rules_enabled, admission ? bit_mask : '0, '1,
               admission ? '0 : bit_mask, '1);
endtask

task automatic rules_accepted(input string name, input logic [15:0] value);
  rules_enable(name, value, value, '0, '1, '0, '1);
endtask

// ============================================================================
// Traffic
// ============================================================================
// Enables and disables happen with the source stopped and every symbol
// drained, so the models switch between samples without a race.
task automatic rules_models_follow(input logic [15:0] previous);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (rules_enabled[c] && !previous[c]) begin
      board.enable_channel(chan_t'(c), stim[c].chan_cfg());
    end else if (!rules_enabled[c] && previous[c]) begin
      board.disable_channel(chan_t'(c), 1'b0);
    end
  end
endtask

task automatic rules_traffic(input string name);
  longint unsigned waits;
  longint unsigned received_before[NUM_CHANNELS];
  logic [31:0] data;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    received_before[c] = board.received[c];
  end
  source.start();
  wait_cycles(RULES_TRAFFIC);
  source.running = 1'b0;
  waits = 0;
  while (board.outstanding() != 0 || source.holding) begin
    @(tick);
    waits++;
    if (waits > DRAIN_TIMEOUT) begin
      fail($sformatf(
           "%0d symbols still missing after %0d cycles of drain", board.outstanding(), DRAIN_TIMEOUT
           ));
    end
  end
  wait_cycles(RULES_QUIET);
  board.final_check();

  // Symbols and discards per channel
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (rules_enabled[c] && board.received[c] == received_before[c]) begin
      rules_case(name, c, "symbols sent", 1, 0);
    end
    if (!rules_enabled[c] && board.received[c] != received_before[c]) begin
      rules_case(name, c, "symbols sent", 0, 32'(board.received[c] - received_before[c]));
    end
    apb_read(symbols_reg(c), data);
    if (64'(data) != (rules_enabled[c] ? board.model[c].symbols : 0)) begin
      rules_case(name, c, "SYMBOLS", rules_enabled[c] ? 32'(board.model[c].symbols) : 0, data);
    end
    apb_read(chan_reg(c, REG_CNT_DISCARD), data);
    if (64'(data) != board.ignored_samples[c]) begin
      rules_case(name, c, "CNT_DISCARD", 32'(board.ignored_samples[c]), data);
    end
  end
  $display("MEASURE %s cycles %0d enabled 0x%04h symbols %0d %0d %0d %0d %0d %0d %0d", name, cycle,
           rules_enabled, board.received[0], board.received[1], board.received[2],
           board.received[3], board.received[4], board.received[5], board.received[6]);
endtask

// ============================================================================
// Reset and the first accepting cycle
// ============================================================================
bit rules_watch = 1'b0;
longint unsigned rules_ready_cycle;
longint unsigned rules_setup_cycle;
longint unsigned rules_release_offset;

initial begin
  forever begin
    @(tick);
    if (rules_watch) begin
      if (rules_ready_cycle == 0 && harness.s_axis_tready === 1'b1) begin
        rules_ready_cycle = cycle;
      end
      if (rules_setup_cycle == 0 && harness.apb.psel === 1'b1) begin
        rules_setup_cycle = cycle;
      end
    end
  end
end

// Resets the idle block. The first reset measures the cycles from the
// release to the first accepting cycle. The second starts an ENABLE write of
// channels 0 and 1 so that its setup phase falls in that cycle. Their reset
// rate of zero is below RATE_MIN, so both are refused by admission.
task automatic rules_reset(input bit write_first);
  longint unsigned release_cycle;
  longint unsigned accepting;
  logic [31:0] unused_data;
  logic error;

  @(tick);
  harness.assert_reset();
  beat_held = 1'b0;
  wait_cycles(64'(RESET_CYCLES));
  harness.rst_n <= 1'b1;
  release_cycle = cycle + 1;
  rules_ready_cycle = 0;
  rules_setup_cycle = 0;
  rules_watch = 1'b1;

  if (!write_first) begin
    while (rules_ready_cycle == 0) begin
      @(tick);
      if (cycle - release_cycle > RULES_RELEASE_LIMIT) begin
        fail("s_axis_tready never rose after the release");
      end
    end
    rules_release_offset = rules_ready_cycle - release_cycle;
    $display("MEASURE enable_rules_release_to_accepting_cycles %0d", rules_release_offset);
  end else begin
    accepting = release_cycle + rules_release_offset;
    wait_cycle(accepting - 1);
    harness.apb.access_now(1'b1, REG_ENABLE, 32'h0000_0003, unused_data, error);
    if (rules_ready_cycle != accepting || rules_setup_cycle != accepting) begin
      fail($sformatf(
           "first accepting cycle %0d, expected %0d; APB setup phase in cycle %0d",
           rules_ready_cycle,
           accepting,
           rules_setup_cycle
           ));
    end
    if (error !== 1'b0) begin
      rules_case("first accepting cycle", -1, "pslverr", 0, 32'(error));
    end
    rules_check_outcome("first accepting cycle", '0, 16'h0003, '1, '0, '1);
  end
  rules_watch = 1'b0;
endtask

// ============================================================================
// Test enable_rules
// ============================================================================
task automatic test_enable_rules();
  logic [15:0] previous;
  logic [15:0] group;
  logic [31:0] load;
  logic [31:0] cfg0;

  control_model = 1'b0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    board.accepting[c] = 1'b0;
  end
  rules_reset(1'b0);
  rules_reset(1'b1);
  apb_expect(REG_ID, ID_VALUE, "ID after the first accepting cycle");

  // Programming and the bystander
  for (int unsigned c = 0; c <= RULES_LATE; c++) begin
    apb_write(chan_reg(c, REG_CFG0), stim[c].cfg0);
    apb_write(chan_reg(c, REG_CFG1), stim[c].cfg1);
    apb_write(chan_reg(c, REG_CFG2), stim[c].cfg2);
    apb_write(chan_reg(c, REG_PART), stim[c].part);
    apb_write(chan_reg(c, REG_FRONT), stim[c].front);
  end
  previous = rules_enabled;
  rules_accepted("bystander alone", 16'(1) << RULES_BYSTANDER);
  rules_models_follow(previous);

  // Single channels: partition size, range and rate limits
  apb_write(chan_reg(RULES_QUOTA, REG_PART), rules_part(256, RULES_PART_MIN - 1));
  rules_refused("partition of 15 words", RULES_QUOTA, 1'b0);
  apb_write(chan_reg(RULES_QUOTA, REG_PART), rules_part(256, RULES_PART_MIN));
  rules_accepted("partition of 16 words", rules_enabled | 16'(1) << RULES_QUOTA);
  rules_accepted("disable after 16 words", rules_enabled & ~(16'(1) << RULES_QUOTA));
  apb_write(chan_reg(RULES_QUOTA, REG_PART), rules_part(RULES_RAM_DEPTH - 63, 64));
  rules_refused("partition ending at 2049", RULES_QUOTA, 1'b0);
  apb_write(chan_reg(RULES_QUOTA, REG_PART), rules_part(RULES_RAM_DEPTH - 64, 64));
  rules_accepted("partition ending at 2048", rules_enabled | 16'(1) << RULES_QUOTA);
  rules_accepted("disable after 2048", rules_enabled & ~(16'(1) << RULES_QUOTA));
  apb_write(chan_reg(RULES_QUOTA, REG_PART), stim[RULES_QUOTA].part);

  cfg0 = stim[RULES_RATE].cfg0;
  apb_write(chan_reg(RULES_RATE, REG_CFG0), {cfg0[31:16], RULES_RATE_MIN - 16'd1});
  rules_refused("rate RATE_MIN - 1", RULES_RATE, 1'b1);
  apb_write(chan_reg(RULES_RATE, REG_CFG0), {cfg0[31:16], RULES_RATE_MIN});
  rules_accepted("rate RATE_MIN", rules_enabled | 16'(1) << RULES_RATE);
  rules_accepted("disable after RATE_MIN", rules_enabled & ~(16'(1) << RULES_RATE));
  apb_write(chan_reg(RULES_RATE, REG_CFG0), {cfg0[31:16], RULES_RATE_MAX + 16'd1});
  rules_refused("rate RATE_MAX + 1", RULES_RATE, 1'b1);
  apb_write(chan_reg(RULES_RATE, REG_PART), rules_part(640, RULES_PART_MIN - 1));
  rules_refused("rate RATE_MAX + 1 and partition of 15 words", RULES_RATE, 1'b1);
  apb_write(chan_reg(RULES_RATE, REG_PART), stim[RULES_RATE].part);
  apb_write(chan_reg(RULES_RATE, REG_CFG0), {cfg0[31:16], RULES_RATE_MAX});
  rules_accepted("rate RATE_MAX", rules_enabled | 16'(1) << RULES_RATE);
  rules_accepted("disable after RATE_MAX", rules_enabled & ~(16'(1) << RULES_RATE));

  // One write: a quota refusal, a rate refusal and three admissible channels.
  // The write is refused as a whole. The rate channel fails admission, and
  // the quota channel passes it, since its own rate is in range and the sum
  // stays under the cap, so it is refused for its partition. The admissible
  // channels are refused with the write and set no error bit.
  apb_write(chan_reg(RULES_QUOTA, REG_PART), rules_part(256, RULES_PART_MIN - 1));
  apb_write(chan_reg(RULES_RATE, REG_CFG0), {cfg0[31:16], RULES_RATE_MAX + 16'd1});
  group = rules_enabled | RULES_GROUP;
  rules_enable("one write over RATE_MAX and a 15-word partition", group, rules_enabled,
               16'(1) << RULES_RATE, '1, 16'(1) << RULES_QUOTA, '1);
  rules_traffic("after the refused write");

  // The same write refused for the total load, which the summed rates of
  // every requested channel exceed, so every one of them fails admission
  // and none is checked for its partition
  apb_write(chan_reg(RULES_RATE, REG_CFG0), cfg0);
  load = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (group[c]) begin
      load += 32'(stim[c].cfg0[15:0]);
    end
  end
  apb_write(RULES_REG_RATE_CAP, load - 1);
  rules_enable("one write one over RATE_CAP with a 15-word partition", group, rules_enabled,
               RULES_GROUP, '1, '0, '1);

  // At the cap the load passes, and the partition alone refuses the write
  apb_write(RULES_REG_RATE_CAP, load);
  rules_enable("one write at RATE_CAP with a 15-word partition", group, rules_enabled, '0, '1,
               16'(1) << RULES_QUOTA, '1);
  apb_write(chan_reg(RULES_QUOTA, REG_PART), stim[RULES_QUOTA].part);
  previous = rules_enabled;
  rules_accepted("one write at RATE_CAP", group);
  rules_models_follow(previous);
  rules_traffic("after the accepted write");

  // A late channel refused for the load, for the load and an overlap, and for
  // the overlap alone once the cap is back at its reset value, then admitted
  rules_refused("load over RATE_CAP", RULES_LATE, 1'b1);
  apb_write(chan_reg(RULES_LATE, REG_PART), rules_part(64, 128));
  rules_refused("load over RATE_CAP and partition over channel 0", RULES_LATE, 1'b1);
  apb_write(RULES_REG_RATE_CAP, RULES_RATE_CAP_RESET);
  rules_refused("partition over channel 0", RULES_LATE, 1'b0);
  apb_write(chan_reg(RULES_LATE, REG_PART), stim[RULES_LATE].part);
  previous = rules_enabled;
  rules_accepted("late channel", rules_enabled | 16'(1) << RULES_LATE);
  rules_models_follow(previous);
  rules_traffic("after the late channel");

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    expect_count(c, REG_CNT_OVERFLOW, 0, "CNT_OVERFLOW");
    expect_count(c, REG_CNT_DROP, 0, "CNT_DROP");
  end
  print_measurements();
  if (rules_failures != 0) begin
    fail($sformatf("%0d failed cases", rules_failures));
  end
endtask

task automatic rules_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "enable_rules": test_enable_rules();
    default: handled = 1'b0;
  endcase
endtask
