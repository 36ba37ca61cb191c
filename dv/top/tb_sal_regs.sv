// ============================================================================
// tb_sal_regs.sv: register map, admission and reset testbench
// ============================================================================

// Register words are taken apart field by field, and helpers take whole
// channel numbers.
/* verilator lint_off UNUSEDSIGNAL */
module tb_sal_regs;

  import sal_pkg::*;
  import sal_model_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // ==========================================================================
  // Timing and limits
  // ==========================================================================
  localparam realtime CLOCK_HALF = 1.5ns;
  localparam realtime RESET_SKEW = 0.5ns;
  localparam int unsigned RESET_CYCLES = 10;
  localparam int unsigned RELEASE_CYCLES = 3;
  localparam int unsigned APB_WAIT_LIMIT = 16;
  localparam int unsigned IRQ_SETTLE = 3;
  localparam int unsigned DRAIN_LIMIT = 40000;
  localparam int unsigned SETTLE_CYCLES = 300;
  localparam int unsigned POLL_LIMIT = 20000;
  localparam int unsigned MAX_ERRORS = 40;
  localparam int unsigned SINK_PLACES = 4;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 400000;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  localparam real CLOCK_HZ = 333.333e6;
  localparam real PACE_SCALE = 4294967296.0;
  localparam longint unsigned PACE_ONE = 64'd1 << 32;

  // ==========================================================================
  // Register map
  // ==========================================================================
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_ENABLE = 12'h004;
  localparam logic [11:0] REG_CHAN_RESET = 12'h008;
  localparam logic [11:0] REG_REACQ = 12'h00C;
  localparam logic [11:0] REG_COMMIT = 12'h010;
  localparam logic [11:0] REG_PENDING = 12'h014;
  localparam logic [11:0] REG_LOCK = 12'h018;
  localparam logic [11:0] REG_BLOCKED = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_OVF_FLAGS = 12'h028;
  localparam logic [11:0] REG_ADMIT_ERR = 12'h02C;
  localparam logic [11:0] REG_PART_ERR = 12'h030;
  localparam logic [11:0] REG_DECLARED = 12'h034;
  localparam logic [11:0] REG_RATE_CAP = 12'h038;
  localparam logic [11:0] REG_BLOCK_TIMEOUT = 12'h03C;
  localparam logic [11:0] REG_AGC_TARGET = 12'h040;
  localparam logic [11:0] REG_LOCK_VAR = 12'h044;
  localparam logic [11:0] REG_UNLOCK_VAR = 12'h048;
  localparam logic [11:0] REG_LOCK_PWR = 12'h04C;
  localparam logic [11:0] REG_UNLOCK_PWR = 12'h050;
  localparam logic [11:0] REG_LOCK_MISC = 12'h054;
  localparam logic [11:0] REG_SAT_LIMIT = 12'h058;
  localparam logic [11:0] REG_AGC_FAST = 12'h05C;
  localparam logic [11:0] REG_EQ_HOLD = 12'h060;
  localparam logic [11:0] REG_PLATEAU = 12'h064;
  localparam logic [11:0] REG_SEARCH = 12'h068;
  localparam logic [11:0] GLOBAL_END = 12'h06C;

  localparam logic [11:0] REG_CHAN_BASE = 12'h100;
  localparam logic [11:0] REG_CHAN_STRIDE = 12'h040;
  localparam logic [11:0] REG_CFG0 = 12'h00;
  localparam logic [11:0] REG_CFG1 = 12'h04;
  localparam logic [11:0] REG_CFG2 = 12'h08;
  localparam logic [11:0] REG_ACTIVE0 = 12'h0C;
  localparam logic [11:0] REG_ACTIVE1 = 12'h10;
  localparam logic [11:0] REG_ACTIVE2 = 12'h14;
  localparam logic [11:0] REG_PART = 12'h18;
  localparam logic [11:0] REG_FRONT = 12'h1C;
  localparam logic [11:0] REG_CNT_OVERFLOW = 12'h20;
  localparam logic [11:0] REG_CNT_DISCARD = 12'h24;
  localparam logic [11:0] REG_CNT_DROP = 12'h28;
  localparam logic [11:0] REG_CNT_DECLARE = 12'h2C;
  localparam logic [11:0] REG_CNT_SAT = 12'h30;
  localparam logic [11:0] REG_MER = 12'h34;
  localparam logic [11:0] REG_UPDATE_RATE = 12'h38;
  localparam logic [11:0] REG_STATUS = 12'h3C;

  localparam logic [11:0] REG_SYMBOLS_BASE = 12'h500;
  localparam logic [11:0] REG_SYMBOLS_STRIDE = 12'h008;
  localparam logic [11:0] REG_SEED_BASE = 12'h580;
  localparam logic [11:0] REG_SEED_STRIDE = 12'h004;
  localparam logic [11:0] MAP_END = 12'h5C0;

  // Reset values
  localparam logic [31:0] ID_VALUE = 32'h5A1D_0100;
  localparam logic [31:0] RATE_CAP_DEFAULT = 32'd301989;
  localparam logic [31:0] BLOCK_TIMEOUT_RESET = 32'd1024;
  localparam logic [31:0] AGC_TARGET_RESET = 32'd320000;
  localparam logic [31:0] LOCK_VAR_RESET = 32'd10240;
  localparam logic [31:0] UNLOCK_VAR_RESET = 32'd49152;
  localparam logic [31:0] LOCK_PWR_RESET = 32'd81920;
  localparam logic [31:0] UNLOCK_PWR_RESET = 32'd524288;
  localparam logic [31:0] LOCK_MISC_RESET = 32'h0000_4004;
  localparam logic [31:0] SAT_LIMIT_RESET = 32'd64;
  localparam logic [31:0] AGC_FAST_RESET = 32'h000A_0100;
  localparam logic [31:0] EQ_HOLD_RESET = 32'd256;
  localparam logic [31:0] PLATEAU_RESET = 32'h0004_3000;
  localparam logic [31:0] SEARCH_RESET = 32'h0100_0001;
  localparam logic [31:0] CFG0_RESET = 32'h0121_0000;
  localparam logic [31:0] CFG1_RESET = 32'h0700_100F;
  localparam logic [31:0] CFG2_RESET = 32'h0701_0A04;
  localparam logic [31:0] FRONT_RESET = 32'h0010_080E;

  // Field masks
  localparam logic [31:0] CHANNEL_MASK = 32'h0000_FFFF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_003F;
  localparam logic [31:0] CFG0_MASK = 32'h0137_FFFF;
  localparam logic [31:0] CFG0_RESERVED = 32'h0200_0000;
  localparam logic [31:0] CFG1_MASK = 32'h3F0F_1F1F;
  localparam logic [31:0] CFG2_MASK = 32'h1F0F_1F0F;
  localparam logic [31:0] PART_MASK = 32'h0FFF_07FF;
  localparam logic [31:0] FRONT_MASK = 32'h001F_1F1F;
  localparam logic [31:0] AGC_FAST_MASK = 32'h001F_0FFF;
  localparam logic [31:0] EQ_HOLD_MASK = 32'h0000_0FFF;
  localparam logic [31:0] PLATEAU_MASK = 32'h0007_FFFF;
  localparam logic [31:0] SEARCH_MASK = 32'h03FF_0003;
  localparam logic [31:0] SEED_MASK = 32'h0000_01FF;
  localparam logic [31:0] COUNTER_MAX = 32'd65535;

  // Interrupt and status bits
  localparam int unsigned IRQ_OVERFLOW = 0;
  localparam int unsigned IRQ_ADMIT = 1;
  localparam int unsigned IRQ_PART = 2;
  localparam int unsigned IRQ_DECLARE = 3;
  localparam int unsigned IRQ_BLOCKED = 4;
  localparam int unsigned IRQ_STATIC = 5;
  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_LOCKED = 1;
  localparam int unsigned STATUS_BLOCKED = 2;
  localparam int unsigned STATUS_PENDING = 3;
  localparam int unsigned STATUS_INIT = 4;
  localparam int unsigned STATUS_TRACKING = 5;

  // Rates in 2^-20 symbols per cycle
  localparam logic [15:0] RATE_LOW = 16'd1573;
  localparam logic [15:0] RATE_HIGH = 16'd25165;
  localparam logic [15:0] RATE_8M5 = 16'd26738;
  localparam logic [15:0] RATE_0M49 = 16'd1541;
  localparam int unsigned PART_SIZE_MIN = 16;

  sal_tb_harness #(
      .CLOCK_HALF(CLOCK_HALF),
      .RESET_SKEW(RESET_SKEW),
      .APB_WAIT_LIMIT(APB_WAIT_LIMIT)
  ) harness ();

  // ==========================================================================
  // Run state
  // ==========================================================================
  string           test_name;
  string           stim_dir;
  int unsigned     seed;
  longint unsigned max_cycles;
  int unsigned     errors;
  bit              trace_apb;
  longint unsigned test_state;
  longint unsigned sink_state;
  longint unsigned noise_state;

  function automatic longint unsigned cycle_now();
    return longint'($floor(($realtime - CLOCK_HALF) / (2.0 * CLOCK_HALF)));
  endfunction

  function automatic void error(input string message);
    $display("ERROR test %s seed %0d cycle %0d: %s", test_name, seed, cycle_now(), message);
    errors++;
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: test %s seed %0d: %0d errors", test_name, seed, errors);
    end
  endfunction

  function automatic longint unsigned advance(input longint unsigned state);
    longint unsigned next;
    next = state ^ (state << 13);
    next = next ^ (next >> 7);
    return next ^ (next << 17);
  endfunction

  // Each user owns a stream, so its draws do not depend on process order
  function automatic int unsigned test_random();
    test_state = advance(test_state);
    return test_state[63:32];
  endfunction

  function automatic int unsigned sink_random();
    sink_state = advance(sink_state);
    return sink_state[63:32];
  endfunction

  function automatic int unsigned noise_random();
    noise_state = advance(noise_state);
    return noise_state[63:32];
  endfunction

  function automatic bit sink_chance(input int unsigned percent);
    return sink_random() % 100 < percent;
  endfunction

  // ==========================================================================
  // Register table
  // ==========================================================================
  typedef enum logic [2:0] {
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_W1P,
    ACCESS_W1C,
    ACCESS_RC
  } access_e;

  string          map_name   [$];
  logic    [11:0] map_address[$];
  access_e        map_access [$];
  logic    [31:0] map_reset  [$];
  logic    [31:0] map_mask   [$];
  logic    [31:0] map_ignore [$];
  int             map_index  [int];

  function automatic logic [11:0] chan_reg(input int unsigned channel, input logic [11:0] offset);
    return REG_CHAN_BASE + 12'(channel) * REG_CHAN_STRIDE + offset;
  endfunction

  function automatic logic [11:0] symbols_reg(input int unsigned channel);
    return REG_SYMBOLS_BASE + 12'(channel) * REG_SYMBOLS_STRIDE;
  endfunction

  function automatic logic [11:0] applied_reg(input int unsigned channel);
    return symbols_reg(channel) + 12'h004;
  endfunction

  function automatic logic [11:0] seed_reg(input int unsigned channel);
    return REG_SEED_BASE + 12'(channel) * REG_SEED_STRIDE;
  endfunction

  function automatic logic [31:0] part_word(input int unsigned base, input int unsigned size);
    return {4'h0, 12'(size), 5'h0, 11'(base)};
  endfunction

  function automatic void add_reg(input string name, input logic [11:0] address,
                                  input access_e access, input logic [31:0] reset,
                                  input logic [31:0] mask, input logic [31:0] ignore);
    map_index[int'(address)] = map_name.size();
    map_name.push_back(name);
    map_address.push_back(address);
    map_access.push_back(access);
    map_reset.push_back(reset);
    map_mask.push_back(mask);
    map_ignore.push_back(ignore);
  endfunction

  function automatic void build_map();
    string prefix;
    add_reg("ID", REG_ID, ACCESS_RO, ID_VALUE, '1, '0);
    add_reg("ENABLE", REG_ENABLE, ACCESS_RW, '0, CHANNEL_MASK, '0);
    add_reg("CHAN_RESET", REG_CHAN_RESET, ACCESS_W1P, '0, CHANNEL_MASK, '0);
    add_reg("REACQ", REG_REACQ, ACCESS_W1P, '0, CHANNEL_MASK, '0);
    add_reg("COMMIT", REG_COMMIT, ACCESS_W1P, '0, CHANNEL_MASK, '0);
    add_reg("PENDING", REG_PENDING, ACCESS_RO, '0, CHANNEL_MASK, '0);
    add_reg("LOCK", REG_LOCK, ACCESS_RO, '0, CHANNEL_MASK, '0);
    add_reg("BLOCKED", REG_BLOCKED, ACCESS_RO, '0, CHANNEL_MASK, '0);
    add_reg("IRQ_STATUS", REG_IRQ_STATUS, ACCESS_W1C, '0, IRQ_MASK, '0);
    add_reg("IRQ_ENABLE", REG_IRQ_ENABLE, ACCESS_RW, '0, IRQ_MASK, '0);
    add_reg("OVF_FLAGS", REG_OVF_FLAGS, ACCESS_W1C, '0, CHANNEL_MASK, '0);
    add_reg("ADMIT_ERR", REG_ADMIT_ERR, ACCESS_W1C, '0, CHANNEL_MASK, '0);
    add_reg("PART_ERR", REG_PART_ERR, ACCESS_W1C, '0, CHANNEL_MASK, '0);
    add_reg("DECLARED", REG_DECLARED, ACCESS_W1C, '0, CHANNEL_MASK, '0);
    add_reg("RATE_CAP", REG_RATE_CAP, ACCESS_RW, RATE_CAP_DEFAULT, 32'h000F_FFFF, '0);
    add_reg("BLOCK_TIMEOUT", REG_BLOCK_TIMEOUT, ACCESS_RW, BLOCK_TIMEOUT_RESET, 32'h0000_FFFF, '0);
    add_reg("AGC_TARGET", REG_AGC_TARGET, ACCESS_RW, AGC_TARGET_RESET, 32'h00FF_FFFF, '0);
    add_reg("LOCK_VAR", REG_LOCK_VAR, ACCESS_RW, LOCK_VAR_RESET, 32'h00FF_FFFF, '0);
    add_reg("UNLOCK_VAR", REG_UNLOCK_VAR, ACCESS_RW, UNLOCK_VAR_RESET, 32'h03FF_FFFF, '0);
    add_reg("LOCK_PWR", REG_LOCK_PWR, ACCESS_RW, LOCK_PWR_RESET, 32'h0FFF_FFFF, '0);
    add_reg("UNLOCK_PWR", REG_UNLOCK_PWR, ACCESS_RW, UNLOCK_PWR_RESET, 32'h3FFF_FFFF, '0);
    add_reg("LOCK_MISC", REG_LOCK_MISC, ACCESS_RW, LOCK_MISC_RESET, 32'h0000_FF0F, '0);
    add_reg("SAT_LIMIT", REG_SAT_LIMIT, ACCESS_RW, SAT_LIMIT_RESET, 32'h0000_FFFF, '0);
    add_reg("AGC_FAST", REG_AGC_FAST, ACCESS_RW, AGC_FAST_RESET, AGC_FAST_MASK, '0);
    add_reg("EQ_HOLD", REG_EQ_HOLD, ACCESS_RW, EQ_HOLD_RESET, EQ_HOLD_MASK, '0);
    add_reg("PLATEAU", REG_PLATEAU, ACCESS_RW, PLATEAU_RESET, PLATEAU_MASK, '0);
    add_reg("SEARCH", REG_SEARCH, ACCESS_RW, SEARCH_RESET, SEARCH_MASK, '0);

    // Bit 25 of CFG0 is named reserved without an access rule, so it is not checked
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      prefix = $sformatf("CH%0d.", c);
      add_reg({prefix, "CFG0"}, chan_reg(c, REG_CFG0), ACCESS_RW, CFG0_RESET, CFG0_MASK,
              CFG0_RESERVED);
      add_reg({prefix, "CFG1"}, chan_reg(c, REG_CFG1), ACCESS_RW, CFG1_RESET, CFG1_MASK, '0);
      add_reg({prefix, "CFG2"}, chan_reg(c, REG_CFG2), ACCESS_RW, CFG2_RESET, CFG2_MASK, '0);
      add_reg({prefix, "ACTIVE0"}, chan_reg(c, REG_ACTIVE0), ACCESS_RO, CFG0_RESET, CFG0_MASK,
              CFG0_RESERVED);
      add_reg({prefix, "ACTIVE1"}, chan_reg(c, REG_ACTIVE1), ACCESS_RO, CFG1_RESET, CFG1_MASK, '0);
      add_reg({prefix, "ACTIVE2"}, chan_reg(c, REG_ACTIVE2), ACCESS_RO, CFG2_RESET, CFG2_MASK, '0);
      add_reg({prefix, "PART"}, chan_reg(c, REG_PART), ACCESS_RW, part_word(128 * c, 128),
              PART_MASK, '0);
      add_reg({prefix, "FRONT"}, chan_reg(c, REG_FRONT), ACCESS_RW, FRONT_RESET, FRONT_MASK, '0);
      add_reg({prefix, "CNT_OVERFLOW"}, chan_reg(c, REG_CNT_OVERFLOW), ACCESS_RC, '0, COUNTER_MAX,
              '0);
      add_reg({prefix, "CNT_DISCARD"}, chan_reg(c, REG_CNT_DISCARD), ACCESS_RC, '0, COUNTER_MAX,
              '0);
      add_reg({prefix, "CNT_DROP"}, chan_reg(c, REG_CNT_DROP), ACCESS_RC, '0, COUNTER_MAX, '0);
      add_reg({prefix, "CNT_DECLARE"}, chan_reg(c, REG_CNT_DECLARE), ACCESS_RC, '0, COUNTER_MAX,
              '0);
      add_reg({prefix, "CNT_SAT"}, chan_reg(c, REG_CNT_SAT), ACCESS_RC, '0, COUNTER_MAX, '0);
      add_reg({prefix, "MER"}, chan_reg(c, REG_MER), ACCESS_RO, '0, 32'h3FFF_FFFF, '0);
      add_reg({prefix, "UPDATE_RATE"}, chan_reg(c, REG_UPDATE_RATE), ACCESS_RO, '0, 32'h0000_03FF,
              '0);
      add_reg({prefix, "STATUS"}, chan_reg(c, REG_STATUS), ACCESS_RO, '0, 32'h0000_003F, '0);
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      add_reg($sformatf("SYMBOLS%0d", c), symbols_reg(c), ACCESS_RO, '0, '1, '0);
      add_reg($sformatf("APPLIED%0d", c), applied_reg(c), ACCESS_RO, '0, '1, '0);
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      add_reg($sformatf("SEED%0d", c), seed_reg(c), ACCESS_RO, '0, SEED_MASK, '0);
    end
  endfunction

  function automatic string reg_name(input logic [11:0] address);
    int key;
    key = int'({address[11:2], 2'b00});
    if (map_index.exists(key)) begin
      return $sformatf("%s (0x%03h)", map_name[map_index[key]], address);
    end
    return $sformatf("unmapped 0x%03h", address);
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Every access goes through the master process of the bus and is checked
  // for one wait state.
  typedef enum logic [1:0] {
    CHECK_NONE,
    CHECK_ERROR,
    CHECK_VALUE
  } check_e;

  bit                 apb_check_busy = 1'b0;
  bit                 apb_request_write;
  logic        [11:0] apb_request_address;
  logic        [31:0] apb_request_data;
  logic        [ 3:0] apb_request_strobe;
  check_e             apb_request_check;
  logic               apb_request_error;
  logic        [31:0] apb_request_expected;
  logic        [31:0] apb_request_care;
  string              apb_request_text;
  logic        [31:0] apb_response_data;
  logic               apb_response_error;
  logic               apb_response_early_ready;
  int unsigned        apb_response_waits;

  // The checks run in one process of their own, because the simulator
  // expands every register access in place.
  task automatic apb_request(
      input bit write, input logic [11:0] address, input logic [31:0] write_data,
      input logic [3:0] strobe, input check_e check, input logic expect_error,
      input logic [31:0] expected, input logic [31:0] care, input string context_text);
    apb_request_write = write;
    apb_request_address = address;
    apb_request_data = write_data;
    apb_request_strobe = strobe;
    apb_request_check = check;
    apb_request_error = expect_error;
    apb_request_expected = expected;
    apb_request_care = care;
    apb_request_text = context_text;
    harness.apb.request(write, address, write_data, strobe, 3'(test_random()), apb_response_data,
                        apb_response_error, apb_response_early_ready, apb_response_waits);
    apb_check_busy = 1'b1;
    wait (!apb_check_busy);
  endtask

  function automatic void apb_check();
    if (apb_response_early_ready !== 1'b0) begin
      error($sformatf(
            "%s access to %s: pready %b in the first access cycle, expected 0",
            apb_request_write ? "write" : "read",
            reg_name(
                apb_request_address
            ),
            apb_response_early_ready
            ));
    end
    if (apb_response_waits != 1) begin
      error($sformatf(
            "access to %s took %0d wait states, expected 1",
            reg_name(
                apb_request_address
            ),
            apb_response_waits
            ));
    end
    case (apb_request_check)
      CHECK_ERROR: begin
        if (apb_response_error !== apb_request_error) begin
          error($sformatf(
                "write 0x%08h strobe %h to %s: pslverr %b, expected %b",
                apb_request_data,
                apb_request_strobe,
                reg_name(
                    apb_request_address
                ),
                apb_response_error,
                apb_request_error
                ));
        end
      end
      CHECK_VALUE: begin
        if (apb_response_error !== 1'b0) begin
          error($sformatf("read of %s returned pslverr", reg_name(apb_request_address)));
        end
        if ((apb_response_data & apb_request_care) !== (apb_request_expected & apb_request_care))
        begin
          error($sformatf(
                "%s: register %s expected 0x%08h got 0x%08h (checked bits 0x%08h)",
                apb_request_text,
                reg_name(
                    apb_request_address
                ),
                apb_request_expected & apb_request_care,
                apb_response_data & apb_request_care,
                apb_request_care
                ));
        end
      end
      default: ;
    endcase
  endfunction

  initial begin : apb_checker
    forever begin
      wait (apb_check_busy);
      apb_check();
      apb_check_busy = 1'b0;
    end
  end

  task automatic apb_access(input bit write, input logic [11:0] address,
                            input logic [31:0] write_data, input logic [3:0] strobe,
                            output logic [31:0] read_data, output logic slave_error);
    apb_request(write, address, write_data, strobe, CHECK_NONE, 1'b0, '0, '0, "");
    read_data   = apb_response_data;
    slave_error = apb_response_error;
  endtask

  task automatic reg_write_strobe(input logic [11:0] address, input logic [31:0] data,
                                  input logic [3:0] strobe, input bit expect_error);
    apb_request(1'b1, address, data, strobe, CHECK_ERROR, expect_error, '0, '0, "");
  endtask

  task automatic reg_write(input logic [11:0] address, input logic [31:0] data);
    apb_request(1'b1, address, data, 4'hF, CHECK_ERROR, 1'b0, '0, '0, "");
  endtask

  task automatic reg_write_refused(input logic [11:0] address, input logic [31:0] data);
    apb_request(1'b1, address, data, 4'hF, CHECK_ERROR, 1'b1, '0, '0, "");
  endtask

  task automatic reg_read(input logic [11:0] address, output logic [31:0] data);
    apb_request(1'b0, address, '0, 4'h0, CHECK_VALUE, 1'b0, '0, '0, "");
    data = apb_response_data;
  endtask

  task automatic reg_expect_masked(input logic [11:0] address, input logic [31:0] expected,
                                   input logic [31:0] care, input string context_text);
    apb_request(1'b0, address, '0, 4'h0, CHECK_VALUE, 1'b0, expected, care, context_text);
  endtask

  task automatic reg_expect(input logic [11:0] address, input logic [31:0] expected,
                            input string context_text);
    apb_request(1'b0, address, '0, 4'h0, CHECK_VALUE, 1'b0, expected, '1, context_text);
  endtask

  // Back-to-back accesses run by the calling process itself, the setup cycle
  // of each following the completion cycle of the one before. Each write is
  // read back by the access right after it.
  task automatic apb_back_to_back(input logic [11:0] address, input logic [31:0] values[$]);
    for (int k = 0; k < 2 * values.size(); k++) begin
      harness.apb.psel    <= 1'b1;
      harness.apb.penable <= 1'b0;
      harness.apb.pwrite  <= k % 2 == 0;
      harness.apb.paddr   <= address;
      harness.apb.pwdata  <= values[k/2];
      harness.apb.pstrb   <= k % 2 == 0 ? 4'hF : 4'h0;
      @(posedge harness.clk);
      harness.apb.penable <= 1'b1;
      @(negedge harness.clk);
      if (harness.apb.pready !== 1'b0) begin
        error($sformatf(
              "back-to-back access %0d: pready %b in the first access cycle", k, harness.apb.pready
              ));
      end
      @(posedge harness.clk);
      @(negedge harness.clk);
      if (harness.apb.pready !== 1'b1 || harness.apb.pslverr !== 1'b0) begin
        error($sformatf(
              "back-to-back access %0d: pready %b pslverr %b in the second access cycle",
              k,
              harness.apb.pready,
              harness.apb.pslverr
              ));
      end else if (k % 2 == 1 && harness.apb.prdata !== values[k/2]) begin
        error($sformatf(
              "back-to-back read of %s: 0x%08h, expected 0x%08h",
              reg_name(
                  address
              ),
              harness.apb.prdata,
              values[k/2]
              ));
      end
      @(posedge harness.clk);
    end
    harness.apb.psel    <= 1'b0;
    harness.apb.penable <= 1'b0;
    @(posedge harness.clk);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge harness.clk);
  endtask

  task automatic expect_irq(input logic value, input string context_text);
    wait_cycles(IRQ_SETTLE);
    @(negedge harness.clk);
    if (harness.irq !== value) begin
      error($sformatf("%s: irq %b, expected %b", context_text, harness.irq, value));
    end
    @(posedge harness.clk);
  endtask

  // ==========================================================================
  // Channel configuration and model
  // ==========================================================================
  typedef enum logic [1:0] {
    MODE_OFF,
    MODE_CHECK,
    MODE_RECORD,
    MODE_SINK
  } mode_e;

  global_cfg_t            glb_now;
  logic            [15:0] enabled_mirror;

  sal_chan_model          model          [NUM_CHANNELS];
  mode_e                  mode           [NUM_CHANNELS];
  symbol_t                expected       [NUM_CHANNELS] [$];
  symbol_t                produced_list  [NUM_CHANNELS] [$];
  symbol_t                beat_list      [NUM_CHANNELS] [$];
  longint unsigned        produced       [NUM_CHANNELS];
  longint unsigned        received       [NUM_CHANNELS];
  longint unsigned        declares       [NUM_CHANNELS];
  longint unsigned        accepted       [NUM_CHANNELS];
  longint unsigned        discarded      [NUM_CHANNELS];
  logic            [29:0] window_pwr     [NUM_CHANNELS];
  logic            [ 9:0] window_flags   [NUM_CHANNELS];
  bit                     last_lock      [NUM_CHANNELS];
  bit                     last_tracking  [NUM_CHANNELS];

  function automatic logic [31:0] cfg0_word(input logic [15:0] rate, input int unsigned qam,
                                            input int unsigned loop_mode, input bit auto_reacq);
    logic [31:0] word;
    word = '0;
    word[15:0] = rate;
    word[18:16] = 3'(qam);
    word[21:20] = 2'(loop_mode);
    word[24] = auto_reacq;
    return word;
  endfunction

  function automatic logic [31:0] with_rate(input logic [31:0] cfg0, input logic [15:0] rate);
    return {cfg0[31:16], rate};
  endfunction

  function automatic chan_cfg_t to_cfg(input logic [31:0] cfg0, input logic [31:0] cfg1,
                                       input logic [31:0] cfg2);
    return model_decode_cfg(cfg0, cfg1, cfg2);
  endfunction

  function automatic global_cfg_t global_reset();
    global_cfg_t glb;
    glb.agc_target = AGC_TARGET_RESET[AGC_TARGET_W-1:0];
    glb.lock_var = LOCK_VAR_RESET[23:0];
    glb.unlock_var = UNLOCK_VAR_RESET[25:0];
    glb.lock_pwr = LOCK_PWR_RESET[27:0];
    glb.unlock_pwr = UNLOCK_PWR_RESET[29:0];
    glb.plateau_shift = LOCK_MISC_RESET[3:0];
    glb.acq_timeout = LOCK_MISC_RESET[15:8];
    glb.sat_limit = SAT_LIMIT_RESET[15:0];
    glb.block_timeout = BLOCK_TIMEOUT_RESET[15:0];
    glb.agc_fast_len = AGC_FAST_RESET[AID_COUNT_W-1:0];
    glb.agc_fast_shift = AGC_FAST_RESET[20:16];
    glb.eq_hold = EQ_HOLD_RESET[AID_COUNT_W-1:0];
    glb.plateau_arm = PLATEAU_RESET[PLATEAU_ARM_W-1:0];
    glb.plateau_horizon = PLATEAU_RESET[18:16];
    glb.search_en = SEARCH_RESET[0];
    glb.search_ring = SEARCH_RESET[1];
    glb.search_start = SEARCH_RESET[16+:SEARCH_START_W];
    return glb;
  endfunction

  // Models the channel from its enable, which applies the configuration and a
  // full initialization at its first pick.
  function automatic void arm(input int unsigned c, input mode_e new_mode, input logic [31:0] cfg0,
                              input logic [31:0] cfg1, input logic [31:0] cfg2,
                              input logic [31:0] front);
    chan_cfg_t    cfg;
    chan_static_t stat;
    cfg = to_cfg(cfg0, cfg1, cfg2);
    stat = '0;
    stat.agc_shift = front[4:0];
    stat.tr_kp = front[12:8];
    stat.tr_ki = front[20:16];
    mode[c] = new_mode;
    model[c] = null;
    if (new_mode == MODE_CHECK || new_mode == MODE_RECORD) begin
      model[c] = new(stat, glb_now, cfg);
      model[c].apply_cfg(cfg);
      model[c].apply_init(INIT_FULL);
    end
    expected[c].delete();
    produced_list[c].delete();
    beat_list[c].delete();
    produced[c] = 0;
    received[c] = 0;
    declares[c] = 0;
    window_pwr[c] = '0;
    window_flags[c] = '0;
    last_lock[c] = 1'b0;
    last_tracking[c] = 1'b0;
  endfunction

  function automatic void disarm_all();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      mode[c]  = MODE_OFF;
      model[c] = null;
      expected[c].delete();
    end
  endfunction

  // ==========================================================================
  // Sample source
  // ==========================================================================
  // Each channel sends its queued samples paced by a 32-bit fractional
  // accumulator, one beat per cycle merged in round-robin order.
  bit                     traffic_on;
  logic            [31:0] stream             [NUM_CHANNELS] [$];
  longint unsigned        pace_step          [NUM_CHANNELS];
  longint unsigned        pace_phase         [NUM_CHANNELS];
  int unsigned            due                [NUM_CHANNELS];
  int unsigned            source_pointer;
  bit                     holding;
  chan_t                  hold_channel;
  logic            [31:0] hold_data;
  bit                     force_sample;
  chan_t                  force_sample_dest;
  logic            [31:0] force_sample_data;
  longint unsigned        force_sample_cycle;
  bit                     presenting_force;

  function automatic longint unsigned pace_for(input real symbol_rate_hz);
    return longint'(2.0 * symbol_rate_hz / CLOCK_HZ * PACE_SCALE + 0.5);
  endfunction

  function automatic void feed(input int unsigned c, input logic [31:0] samples[$],
                               input longint unsigned step);
    foreach (samples[k]) begin
      stream[c].push_back(samples[k]);
    end
    pace_step[c] = step;
  endfunction

  function automatic bit source_idle(input int unsigned c);
    return stream[c].size() == 0 && due[c] == 0 && !(holding && hold_channel == chan_t'(c));
  endfunction

  function automatic void clear_source();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      stream[c].delete();
      due[c] = 0;
    end
    holding = 1'b0;
  endfunction

  function automatic logic [31:0] noise_sample();
    int value_i;
    int value_q;
    value_i = 0;
    value_q = 0;
    for (int k = 0; k < 4; k++) begin
      value_i += int'(noise_random() % 4096) - 2048;
      value_q += int'(noise_random() % 4096) - 2048;
    end
    return {16'(value_q), 16'(value_i)};
  endfunction

  function automatic void noise_block(input int unsigned count, output logic [31:0] samples[$]);
    samples.delete();
    for (int unsigned k = 0; k < count; k++) begin
      samples.push_back(noise_sample());
    end
  endfunction

  // Reads a sample file of the stimulus generator, skipping comment lines
  function automatic void load_samples(input string path, output logic [31:0] samples[$]);
    int           handle;
    string        line;
    logic  [31:0] word;
    samples.delete();
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL: test %s: cannot read %s", test_name, path);
    end
    while ($fgets(
        line, handle
    ) != 0) begin
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if ($sscanf(line, "%h", word) == 1) begin
        samples.push_back(word);
      end
    end
    $fclose(handle);
    if (samples.size() == 0) begin
      $fatal(1, "FAIL: test %s: no samples in %s", test_name, path);
    end
  endfunction

  // ==========================================================================
  // Sink
  // ==========================================================================
  // Each channel has SINK_PLACES places, free, granted as credits or holding
  // a symbol. A withheld channel is granted nothing.
  int                     places             [NUM_CHANNELS];
  int                     granted            [NUM_CHANNELS];
  int                     occupied           [NUM_CHANNELS];
  bit                     withhold           [NUM_CHANNELS];
  int unsigned            ready_percent;
  int unsigned            consume_percent;
  int unsigned            sink_pointer;
  bit                     offering;
  chan_t                  offer_channel;
  bit                     force_credit;
  chan_t                  force_credit_dest;
  longint unsigned        force_credit_cycle;
  bit                     beat_held;
  logic            [31:0] held_data;
  logic                   held_user;
  chan_t                  held_dest;

  // ==========================================================================
  // Reset state of the ports
  // ==========================================================================
  bit                     reset_seen;
  longint unsigned        ready_cycle;

  // ==========================================================================
  // Cycle process
  // ==========================================================================
  // Observes the ports in the middle of each cycle and prepares the inputs of
  // the next one, which the rising edge drives.
  logic                   next_s_valid;
  chan_t                  next_s_dest;
  logic            [31:0] next_s_data;
  logic                   next_m_ready;
  logic                   next_credit_valid;
  chan_t                  next_credit_dest;

  function automatic void sample_transfer(input chan_t c, input logic [31:0] data,
                                          input longint unsigned now);
    sal_eng_result_t results[$];
    if (presenting_force) begin
      force_sample = 1'b0;
      force_sample_cycle = now;
    end else begin
      holding = 1'b0;
    end
    accepted[c]++;
    if (!enabled_mirror[c]) begin
      discarded[c]++;
      return;
    end
    if (model[c] == null) begin
      return;
    end
    model[c].push_sample(int'($signed(data[15:0])), int'($signed(data[31:16])), results);
    foreach (results[k]) begin
      produced[c]++;
      if (mode[c] == MODE_CHECK) begin
        expected[c].push_back(results[k].symbol);
      end else begin
        produced_list[c].push_back(results[k].symbol);
      end
      if (results[k].declare) begin
        declares[c]++;
      end
      if (results[k].window_end) begin
        window_pwr[c]   = results[k].window_pwr;
        window_flags[c] = results[k].window_flags;
      end
      last_lock[c] = results[k].symbol.lock;
      last_tracking[c] = results[k].state.tracking;
    end
  endfunction

  // Symbols print as {lock, hard_q, hard_i, soft_q, soft_i}
  function automatic void compare_symbol(input chan_t c, input longint unsigned index,
                                         input symbol_t want, input symbol_t got);
    if (got !== want) begin
      error($sformatf("channel %0d symbol %0d: expected %h got %h", c, index, want, got));
    end
  endfunction

  function automatic void beat_transfer(input chan_t c, input logic [31:0] data, input logic user);
    symbol_t got;
    got = {user, data};
    if (granted[c] <= 0) begin
      error($sformatf("beat for channel %0d without a sink credit", c));
    end else begin
      granted[c]--;
      occupied[c]++;
    end
    case (mode[c])
      MODE_CHECK: begin
        if (expected[c].size() == 0) begin
          error($sformatf(
                "channel %0d: beat %0d beyond the %0d symbols the model produced",
                c,
                received[c],
                produced[c]
                ));
        end else begin
          compare_symbol(c, received[c], expected[c].pop_front(), got);
        end
      end
      MODE_RECORD: begin
        if (beat_list[c].size() == 0) begin
          $display("NOTE channel %0d first beat in cycle %0d", c, cycle_now());
        end
        beat_list[c].push_back(got);
      end
      MODE_SINK: ;
      default:   error($sformatf("unexpected beat for channel %0d (data 0x%08h)", c, data));
    endcase
    received[c]++;
  endfunction

  function automatic void on_negedge();
    longint unsigned now;
    bit              idle;
    int              free_places;
    int unsigned     c;

    now = cycle_now();
    if (trace_apb && harness.apb.psel === 1'b1) begin
      $display("APB cycle %0d psel %b penable %b pwrite %b paddr %h pstrb %h pready %b pslverr %b",
               now, harness.apb.psel, harness.apb.penable, harness.apb.pwrite, harness.apb.paddr,
               harness.apb.pstrb, harness.apb.pready, harness.apb.pslverr);
    end

    // Reset and release
    idle = harness.ports_idle();
    if (reset_seen && (harness.rst_n !== 1'b1 || now < ready_cycle)) begin
      if (!idle) begin
        error($sformatf(
              {
                "ports not idle in reset or the first cycle after it: s_axis_tready %b ",
                "m_axis_tvalid %b credit_ready %b pready %b credit_restart %b"
              },
              harness.s_axis_tready,
              harness.m_axis_tvalid,
              harness.credit_ready,
              harness.apb.pready,
              harness.credit_restart
              ));
      end
    end else if (reset_seen && harness.s_axis_tready !== 1'b1) begin
      error(
          $sformatf(
          "s_axis_tready %b out of reset (ready from cycle %0d)", harness.s_axis_tready, ready_cycle
          ));
    end
    if (reset_seen && now == ready_cycle && harness.rst_n === 1'b1
        && (harness.credit_ready !== 1'b1 || harness.credit_restart !== 1'b0)) begin
      error($sformatf(
            "second cycle after release: credit_ready %b credit_restart %b",
            harness.credit_ready,
            harness.credit_restart
            ));
    end
    if (harness.credit_restart === 1'b1 && harness.credit_ready === 1'b1) begin
      error("credit_ready high while credit_restart is high");
    end

    // Transfers
    if (harness.rst_n === 1'b1) begin
      if (harness.s_axis_tvalid === 1'b1 && harness.s_axis_tready === 1'b1) begin
        sample_transfer(harness.s_axis_tdest, harness.s_axis_tdata, now);
      end
      if (beat_held && (harness.m_axis_tvalid !== 1'b1 || harness.m_axis_tdata !== held_data
                        || harness.m_axis_tuser !== held_user
                        || harness.m_axis_tdest !== held_dest)) begin
        error("m_axis beat changed before it transferred");
      end
      if (harness.m_axis_tvalid === 1'b1 && harness.m_axis_tready === 1'b1) begin
        beat_transfer(harness.m_axis_tdest, harness.m_axis_tdata, harness.m_axis_tuser);
      end
      beat_held = harness.m_axis_tvalid === 1'b1 && harness.m_axis_tready !== 1'b1;
      held_data = harness.m_axis_tdata;
      held_user = harness.m_axis_tuser;
      held_dest = harness.m_axis_tdest;
      if (harness.credit_valid === 1'b1 && harness.credit_ready === 1'b1) begin
        if (force_credit) begin
          force_credit = 1'b0;
          force_credit_cycle = now;
        end else begin
          offering = 1'b0;
        end
        granted[harness.credit_dest]++;
      end
    end else begin
      beat_held = 1'b0;
    end

    // The block holds no credits while credit_restart is high
    if (harness.credit_restart !== 1'b0) begin
      offering = 1'b0;
      for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
        granted[k] = 0;
      end
    end
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      if (occupied[k] > 0 && sink_chance(consume_percent)) begin
        occupied[k]--;
      end
    end

    // Next samples
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      if (stream[k].size() > due[k]) begin
        pace_phase[k] += pace_step[k];
        if (pace_phase[k] >= PACE_ONE) begin
          pace_phase[k] -= PACE_ONE;
          due[k]++;
        end
      end
    end
    if (!holding) begin
      for (int unsigned offset = 0; offset < NUM_CHANNELS; offset++) begin
        c = (source_pointer + offset) % NUM_CHANNELS;
        if (due[c] > 0) begin
          due[c]--;
          holding = 1'b1;
          hold_channel = chan_t'(c);
          hold_data = stream[c].pop_front();
          source_pointer = (c + 1) % NUM_CHANNELS;
          break;
        end
      end
    end
    presenting_force = force_sample;
    next_s_valid = force_sample || holding;
    next_s_dest = force_sample ? force_sample_dest : hold_channel;
    next_s_data = force_sample ? force_sample_data : hold_data;

    // Next sink inputs
    next_m_ready = sink_chance(ready_percent);
    if (!offering && !force_credit && harness.credit_restart === 1'b0) begin
      for (int unsigned offset = 0; offset < NUM_CHANNELS; offset++) begin
        c = (sink_pointer + offset) % NUM_CHANNELS;
        free_places = places[c] - granted[c] - occupied[c];
        if (free_places > 0 && !withhold[c]) begin
          offering = 1'b1;
          offer_channel = chan_t'(c);
          sink_pointer = (c + 1) % NUM_CHANNELS;
          break;
        end
      end
    end
    next_credit_valid = force_credit || offering;
    next_credit_dest  = force_credit ? force_credit_dest : offer_channel;
  endfunction

  // The clock may start with a falling edge at time zero, before the reset
  always @(negedge harness.clk) begin
    if (traffic_on && reset_seen) begin
      on_negedge();
    end
  end

  always @(posedge harness.clk) begin
    harness.s_axis_tvalid <= next_s_valid;
    harness.s_axis_tdest  <= next_s_dest;
    harness.s_axis_tdata  <= next_s_data;
    harness.m_axis_tready <= next_m_ready;
    harness.credit_valid  <= next_credit_valid;
    harness.credit_dest   <= next_credit_dest;
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Called right after a rising edge. The reset is asserted away from the
  // edge, held, and released at an edge; the task returns at the start of
  // the second cycle after the internal release, the first in which the
  // ports must accept.
  task automatic reset_block(input bit apb_in_reset);
    bit running;
    harness.assert_reset();
    running = reset_seen;
    reset_seen = 1'b1;
    ready_cycle = NEVER;
    enabled_mirror = '0;
    glb_now = global_reset();
    clear_source();
    disarm_all();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      occupied[c] = 0;
    end
    // The reset is asynchronous, so the ports are quiet before the next edge.
    // At power-up the flops start from random values, and an event-driven
    // simulation resets them only at an edge of their reset, so the check
    // waits for a reset in operation.
    #(RESET_SKEW / 2);
    if (running && !harness.ports_idle()) begin
      error($sformatf(
            {
              "ports not quiet right after rst_n fell: s_axis_tready %b m_axis_tvalid %b ",
              "credit_ready %b pready %b credit_restart %b"
            },
            harness.s_axis_tready,
            harness.m_axis_tvalid,
            harness.credit_ready,
            harness.apb.pready,
            harness.credit_restart
            ));
    end
    if (apb_in_reset) begin
      harness.apb.psel    = 1'b1;
      harness.apb.penable = 1'b1;
      harness.apb.pwrite  = 1'b1;
      harness.apb.paddr   = REG_ENABLE;
      harness.apb.pwdata  = '1;
      harness.apb.pstrb   = '1;
    end
    harness.release_reset(RESET_CYCLES);
    harness.apb.psel    <= 1'b0;
    harness.apb.penable <= 1'b0;
    ready_cycle = cycle_now() + 64'(RELEASE_CYCLES);
    repeat (RELEASE_CYCLES) @(posedge harness.clk);
  endtask

  // ==========================================================================
  // Shared checks
  // ==========================================================================
  logic [31:0] reset_override[int];

  task automatic check_all_resets(input string context_text);
    int key;
    logic [31:0] value;
    for (int i = 0; i < map_name.size(); i++) begin
      key   = int'(map_address[i]);
      value = reset_override.exists(key) ? reset_override[key] : map_reset[i];
      reg_expect_masked(map_address[i], value, ~map_ignore[i], context_text);
    end
  endtask

  task automatic clear_errors();
    reg_write(REG_ADMIT_ERR, CHANNEL_MASK);
    reg_write(REG_PART_ERR, CHANNEL_MASK);
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
  endtask

  // Writes ENABLE and checks the outcome. A refused write sets the given
  // error register bits, all others stay clear.
  task automatic write_enable(input logic [15:0] value, input bit accept,
                              input logic [15:0] admit_bits, input logic [15:0] part_bits,
                              input string context_text);
    logic [15:0] previous;
    logic [31:0] irq_bits;
    previous = enabled_mirror;
    reg_write(REG_ENABLE, 32'(value));
    if (accept) begin
      enabled_mirror = value;
    end else begin
      enabled_mirror = previous & value;
    end
    reg_expect(REG_ENABLE, 32'(enabled_mirror), context_text);
    reg_expect(REG_ADMIT_ERR, 32'(admit_bits), context_text);
    reg_expect(REG_PART_ERR, 32'(part_bits), context_text);
    irq_bits = '0;
    irq_bits[IRQ_ADMIT] = admit_bits != 0;
    irq_bits[IRQ_PART] = part_bits != 0;
    reg_expect(REG_IRQ_STATUS, irq_bits, context_text);
    if (irq_bits != 0) begin
      clear_errors();
    end
  endtask

  task automatic program_channel(input int unsigned c, input logic [31:0] cfg0,
                                 input logic [31:0] cfg1, input logic [31:0] cfg2,
                                 input logic [31:0] part, input logic [31:0] front);
    reg_write(chan_reg(c, REG_CFG0), cfg0);
    reg_write(chan_reg(c, REG_CFG1), cfg1);
    reg_write(chan_reg(c, REG_CFG2), cfg2);
    reg_write(chan_reg(c, REG_PART), part);
    reg_write(chan_reg(c, REG_FRONT), front);
  endtask

  // Waits until the channel's samples are sent and every modelled symbol
  // has left the block
  task automatic drain(input int unsigned c, input string context_text);
    int unsigned waits;
    waits = 0;
    while (!source_idle(
        c
    ) || expected[c].size() != 0) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_LIMIT) begin
        error($sformatf(
              "%s: channel %0d still has %0d samples to send and %0d symbols missing",
              context_text,
              c,
              stream[c].size(),
              expected[c].size()
              ));
        return;
      end
    end
    wait_cycles(SETTLE_CYCLES);
  endtask

  task automatic wait_source(input int unsigned c);
    int unsigned waits;
    waits = 0;
    while (!source_idle(
        c
    )) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_LIMIT * 4) begin
        $fatal(1, "FAIL: test %s seed %0d: source of channel %0d never finished", test_name, seed,
               c);
      end
    end
  endtask

  // Polls a register until the given bits read as the given value
  task automatic poll(input logic [11:0] address, input logic [31:0] care, input logic [31:0] value,
                      input string context_text);
    logic [31:0] data;
    int unsigned waits;
    waits = 0;
    forever begin
      reg_read(address, data);
      if ((data & care) == (value & care)) begin
        return;
      end
      waits++;
      if (waits > POLL_LIMIT / 4) begin
        error($sformatf(
              "%s: %s never read 0x%08h in bits 0x%08h (last 0x%08h)",
              context_text,
              reg_name(
                  address
              ),
              value,
              care,
              data
              ));
        return;
      end
    end
  endtask

  // Symbol counters, window results and status of a drained channel against
  // its model
  task automatic check_channel_state(input int unsigned c, input string context_text);
    logic [31:0] status;
    status = '0;
    status[STATUS_ENABLED] = enabled_mirror[c];
    status[STATUS_LOCKED] = last_lock[c];
    status[STATUS_TRACKING] = last_tracking[c];
    status[STATUS_INIT] = model[c].init_due != INIT_NONE;
    reg_expect(symbols_reg(c), 32'(model[c].symbols), context_text);
    reg_expect(chan_reg(c, REG_MER), 32'(window_pwr[c]), context_text);
    reg_expect(chan_reg(c, REG_UPDATE_RATE), 32'(window_flags[c]), context_text);
    reg_expect(chan_reg(c, REG_STATUS), status, context_text);
    reg_expect_masked(REG_LOCK, {31'h0, last_lock[c]} << c, 32'h1 << c, context_text);
  endtask

  task automatic check_counters(input int unsigned c, input logic [31:0] overflow,
                                input logic [31:0] discard, input logic [31:0] drop,
                                input string context_text);
    reg_expect(chan_reg(c, REG_CNT_OVERFLOW), overflow, context_text);
    reg_expect(chan_reg(c, REG_CNT_DISCARD), discard, context_text);
    reg_expect(chan_reg(c, REG_CNT_DROP), drop, context_text);
  endtask

  // ==========================================================================
  // regs_map
  // ==========================================================================
  function automatic logic [31:0] pattern(input int i);
    logic [31:0] word;
    word = 32'(i) * 32'h9E37_79B1 + 32'h7F4A_7C15;
    return word ^ (word >> 15);
  endfunction

  task automatic test_map();
    logic [31:0] data;
    logic        slave_error;
    logic [ 3:0] strobe;
    logic [ 3:0] strobes     [$];
    int          rw_list     [$];
    int          other_list  [$];
    int          i;

    // Reset values after the write held in its access phase through reset
    check_all_resets("after reset");

    // Address bits 1:0 are ignored
    for (int unsigned k = 1; k < 4; k++) begin
      reg_expect(REG_ID | 12'(k), ID_VALUE, "sub-word address");
      reg_expect(REG_RATE_CAP | 12'(k), RATE_CAP_DEFAULT, "sub-word address");
    end
    reg_write(REG_RATE_CAP | 12'h3, 32'h0001_2345);
    reg_expect(REG_RATE_CAP, 32'h0001_2345, "write at a sub-word address");
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);

    for (i = 0; i < map_name.size(); i++) begin
      if (map_access[i] == ACCESS_RW && map_address[i] != REG_ENABLE) begin
        rw_list.push_back(i);
      end else if (map_address[i] != REG_ENABLE) begin
        other_list.push_back(i);
      end
    end

    // Read-write fields, with a distinct pattern per register to find aliases
    foreach (rw_list[k]) begin
      i = rw_list[k];
      reg_write(map_address[i], pattern(i));
    end
    foreach (rw_list[k]) begin
      i = rw_list[k];
      reg_expect_masked(map_address[i], pattern(i) & map_mask[i], ~map_ignore[i],
                        "distinct patterns");
    end
    foreach (rw_list[k]) begin
      i = rw_list[k];
      reg_write(map_address[i], '1);
      reg_expect_masked(map_address[i], map_mask[i], ~map_ignore[i], "all ones");
      reg_write(map_address[i], '0);
      reg_expect_masked(map_address[i], '0, ~map_ignore[i], "all zeros");
      reg_write(map_address[i], map_reset[i]);
    end
    reg_expect(REG_IRQ_STATUS, '0, "after read-write masks");
    expect_irq(1'b0, "after read-write masks");

    // Read-only, pulse, clear-on-one and clear-on-write registers
    foreach (other_list[k]) begin
      i = other_list[k];
      reg_write(map_address[i], '1);
      reg_write(map_address[i], pattern(i));
      reg_expect_masked(map_address[i], map_reset[i], ~map_ignore[i],
                        "read-only and self-clearing registers after writes");
    end

    // Writes with partial strobes have no effect and no error
    strobes = '{4'h0, 4'h1, 4'h2, 4'h4, 4'h8, 4'h3, 4'hC, 4'h7, 4'hE, 4'hB, 4'hD};
    foreach (rw_list[k]) begin
      i = rw_list[k];
      foreach (strobes[s]) begin
        reg_write_strobe(map_address[i], ~map_reset[i], strobes[s], 1'b0);
      end
      reg_expect_masked(map_address[i], map_reset[i], ~map_ignore[i], "after partial strobes");
    end

    // Back-to-back accesses
    wait_cycles(1);
    apb_back_to_back(REG_RATE_CAP, '{32'h0000_1111, 32'h0002_2222, RATE_CAP_DEFAULT});
    apb_back_to_back(REG_IRQ_ENABLE, '{32'h0000_0015, 32'h0000_002A, 32'h0});

    // Unmapped addresses
    for (int address = int'(GLOBAL_END); address < int'(REG_CHAN_BASE); address += 4) begin
      apb_access(1'b0, 12'(address), '0, 4'h0, data, slave_error);
      if (slave_error !== 1'b1 || data !== '0) begin
        error($sformatf(
              "read of unmapped 0x%03h: pslverr %b data 0x%08h, expected 1 and 0",
              address,
              slave_error,
              data
              ));
      end
      reg_write_refused(12'(address), '1);
    end
    for (int address = int'(MAP_END); address < 4096; address += 4) begin
      apb_access(1'b0, 12'(address), '0, 4'h0, data, slave_error);
      if (slave_error !== 1'b1 || data !== '0) begin
        error($sformatf(
              "read of unmapped 0x%03h: pslverr %b data 0x%08h, expected 1 and 0",
              address,
              slave_error,
              data
              ));
      end
      reg_write_refused(12'(address), '1);
    end
    apb_access(1'b0, GLOBAL_END | 12'h1, '0, 4'h0, data, slave_error);
    if (slave_error !== 1'b1 || data !== '0) begin
      error($sformatf(
            "read of unmapped 0x%03h: pslverr %b data 0x%08h", GLOBAL_END | 12'h1, slave_error, data
            ));
    end
    expect_irq(1'b0, "after unmapped accesses");
    check_all_resets("after every write");

    // ENABLE with admissible rates on every default partition
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      reg_write(chan_reg(c, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    end
    strobe = 4'h3;
    reg_write_strobe(REG_ENABLE, '1, strobe, 1'b0);
    reg_expect(REG_ENABLE, '0, "ENABLE after a partial-strobe write");
    reg_write(REG_ENABLE, '1);
    enabled_mirror = 16'hFFFF;
    reg_expect(REG_ENABLE, CHANNEL_MASK, "ENABLE after writing all ones");
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      reg_expect(chan_reg(c, REG_ACTIVE0), with_rate(CFG0_RESET, RATE_LOW), "ACTIVE0 after enable");
      reg_expect_masked(chan_reg(c, REG_STATUS), 32'h1 << STATUS_ENABLED, 32'h1 << STATUS_ENABLED,
                        "STATUS after enable");
    end
    reg_write(REG_ENABLE, '0);
    enabled_mirror = '0;
    reg_expect(REG_ENABLE, '0, "ENABLE after writing zero");
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      reg_expect_masked(chan_reg(c, REG_STATUS), '0, 32'h1 << STATUS_ENABLED,
                        "STATUS after disable");
    end
    reg_expect(REG_ADMIT_ERR, '0, "after ENABLE");
    reg_expect(REG_PART_ERR, '0, "after ENABLE");
    reg_expect(REG_IRQ_STATUS, '0, "after ENABLE");
  endtask

  // ==========================================================================
  // regs_admission
  // ==========================================================================
  task automatic test_admission();
    logic [15:0] refused_rates[$];
    logic [15:0] rate;
    logic [31:0] old_cfg0;
    logic [31:0] old_cfg1;
    logic [31:0] old_cfg2;
    logic [31:0] new_cfg0;
    logic [31:0] new_cfg1;
    logic [31:0] new_cfg2;
    logic [31:0] late_cfg0;
    logic [31:0] samples[$];
    logic [31:0] data;
    longint unsigned first_symbols;
    int unsigned c;

    // Per-channel limits on enable
    refused_rates = '{RATE_8M5, RATE_0M49, RATE_LOW - 16'd1, RATE_HIGH + 16'd1, 16'd0};
    foreach (refused_rates[k]) begin
      rate = refused_rates[k];
      reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, rate));
      reg_write(REG_ENABLE, 32'h1);
      reg_expect(REG_ENABLE, '0, $sformatf("enable at rate %0d", rate));
      reg_expect(REG_ADMIT_ERR, 32'h1, $sformatf("enable at rate %0d", rate));
      reg_expect(REG_PART_ERR, '0, $sformatf("enable at rate %0d", rate));
      reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT, $sformatf("enable at rate %0d", rate));
      reg_expect_masked(chan_reg(0, REG_STATUS), '0, 32'h1 << STATUS_ENABLED, $sformatf(
                        "enable at rate %0d", rate));
      if (k == 0) begin
        expect_irq(1'b0, "admission refused with IRQ_ENABLE clear");
        reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_ADMIT);
        expect_irq(1'b1, "admission refused with IRQ_ENABLE bit 1");
        reg_write(REG_IRQ_STATUS, ~(32'h1 << IRQ_ADMIT));
        reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT, "W1C of other bits");
        reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT);
        reg_expect(REG_IRQ_STATUS, '0, "W1C of bit 1");
        expect_irq(1'b0, "after W1C of bit 1");
        reg_expect(REG_ADMIT_ERR, 32'h1, "ADMIT_ERR after W1C of IRQ_STATUS");
        reg_write(REG_IRQ_ENABLE, '0);
      end
      clear_errors();
      reg_expect(REG_ADMIT_ERR, '0, "W1C of ADMIT_ERR");
    end

    // Both limits are admitted
    program_channel(0, with_rate(CFG0_RESET, RATE_LOW), CFG1_RESET, CFG2_RESET, part_word(0, 128),
                    FRONT_RESET);
    write_enable(16'h0001, 1'b1, '0, '0, "enable at RATE_MIN");
    reg_expect(chan_reg(0, REG_ACTIVE0), with_rate(CFG0_RESET, RATE_LOW), "enable at RATE_MIN");
    reg_expect(chan_reg(0, REG_STATUS), (32'h1 << STATUS_ENABLED) | (32'h1 << STATUS_INIT),
               "enabled channel before its first pick");
    write_enable(16'h0000, 1'b1, '0, '0, "disable");
    reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, RATE_HIGH));
    write_enable(16'h0001, 1'b1, '0, '0, "enable at RATE_MAX");
    write_enable(16'h0000, 1'b1, '0, '0, "disable");

    // A write that disables one channel and enables another is checked on the
    // state before the write
    reg_write(REG_RATE_CAP, 32'd30000);
    reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, 16'd20000));
    reg_write(chan_reg(1, REG_CFG0), with_rate(CFG0_RESET, 16'd20000));
    write_enable(16'h0001, 1'b1, '0, '0, "channel 0 at 20000");
    reg_write(REG_ENABLE, 32'h2);
    reg_expect_masked(REG_ENABLE, '0, 32'h2, "disable 0 and enable 1 in one write");
    reg_expect(REG_ADMIT_ERR, 32'h2, "disable 0 and enable 1 in one write");
    reg_read(REG_ENABLE, data);
    $display("NOTE ENABLE after a refused write that also disables channel 0: 0x%08h", data);
    clear_errors();
    reg_write(REG_ENABLE, '0);
    enabled_mirror = '0;
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);

    // Thirteen channels summing exactly to RATE_CAP, enabled one at a time
    for (c = 0; c < 13; c++) begin
      reg_write(chan_reg(c, REG_CFG0), with_rate(CFG0_RESET, c == 12 ? 16'd23229 : 16'd23230));
    end
    for (c = 0; c < 13; c++) begin
      write_enable(enabled_mirror | 16'(1 << c), 1'b1, '0, '0, $sformatf(
                   "cumulative enable of channel %0d", c));
    end
    reg_write(chan_reg(13, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    write_enable(16'h3FFF, 1'b0, 16'h2000, '0, "enable beyond RATE_CAP");
    write_enable(16'h0000, 1'b1, '0, '0, "disable all");

    // The same set in one write, then one code over the cap in one write
    write_enable(16'h1FFF, 1'b1, '0, '0, "thirteen channels in one write at RATE_CAP");
    write_enable(16'h0000, 1'b1, '0, '0, "disable all");
    reg_write(chan_reg(12, REG_CFG0), with_rate(CFG0_RESET, 16'd23230));
    write_enable(16'h1FFF, 1'b0, 16'h1FFF, '0, "thirteen channels in one write over RATE_CAP");
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT + 32'd1);
    write_enable(16'h1FFF, 1'b1, '0, '0, "same write after raising RATE_CAP");
    write_enable(16'h0000, 1'b1, '0, '0, "disable all");
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);

    // One channel out of range refuses a write of two
    reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, RATE_8M5));
    reg_write(chan_reg(1, REG_CFG0), with_rate(CFG0_RESET, 16'd5000));
    reg_write(REG_ENABLE, 32'h3);
    reg_expect(REG_ENABLE, '0, "two channels, one at 8.5 Msym/s");
    reg_read(REG_ADMIT_ERR, data);
    if (data[0] !== 1'b1 || (data & ~32'h3) != 0) begin
      error($sformatf("two channels, one at 8.5 Msym/s: ADMIT_ERR 0x%08h, expected bit 0 set", data
            ));
    end
    $display("NOTE ADMIT_ERR after a refused two-channel enable with one bad rate: 0x%08h", data);
    clear_errors();

    // Commits on enabled channels that have no samples stay pending
    for (c = 0; c < 13; c++) begin
      reg_write(chan_reg(c, REG_CFG0), CFG0_RESET);
    end
    old_cfg0 = cfg0_word(16'd5000, 2, 2, 1'b1);
    old_cfg1 = CFG1_RESET;
    old_cfg2 = CFG2_RESET;
    program_channel(0, old_cfg0, old_cfg1, old_cfg2, part_word(0, 128), FRONT_RESET);
    program_channel(1, old_cfg0, old_cfg1, old_cfg2, part_word(128, 128), FRONT_RESET);
    write_enable(16'h0003, 1'b1, '0, '0, "two channels at 5000");
    reg_write(REG_RATE_CAP, 32'd16000);

    new_cfg0 = cfg0_word(RATE_8M5, 4, 1, 1'b0);
    new_cfg1 = 32'h1502_0A05;
    new_cfg2 = 32'h0000_0A03;
    for (int k = 0; k < 2; k++) begin
      reg_write(chan_reg(0, REG_CFG0), k == 0 ? new_cfg0 : with_rate(new_cfg0, RATE_0M49));
      reg_write(chan_reg(0, REG_CFG1), new_cfg1);
      reg_write(chan_reg(0, REG_CFG2), new_cfg2);
      reg_write(REG_COMMIT, 32'h1);
      reg_expect(REG_ADMIT_ERR, 32'h1, "commit out of range");
      reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT, "commit out of range");
      reg_expect(REG_PENDING, '0, "commit out of range");
      reg_expect_masked(chan_reg(0, REG_STATUS), '0, 32'h1 << STATUS_PENDING,
                        "commit out of range");
      reg_expect(chan_reg(0, REG_ACTIVE0), old_cfg0, "commit out of range");
      reg_expect(chan_reg(0, REG_ACTIVE1), old_cfg1, "commit out of range");
      reg_expect(chan_reg(0, REG_ACTIVE2), old_cfg2, "commit out of range");
      reg_expect(chan_reg(0, REG_CFG1), new_cfg1, "shadow after a refused commit");
      clear_errors();
    end

    // A commit with a partial strobe or for a disabled channel does nothing
    reg_write(chan_reg(0, REG_CFG0), with_rate(old_cfg0, 16'd9000));
    reg_write_strobe(REG_COMMIT, 32'h1, 4'h1, 1'b0);
    reg_expect(REG_PENDING, '0, "commit with a partial strobe");
    reg_read(chan_reg(5, REG_ACTIVE0), data);
    reg_write(chan_reg(5, REG_CFG0), with_rate(CFG0_RESET, RATE_8M5));
    reg_write(REG_COMMIT, 32'h1 << 5);
    reg_expect(REG_PENDING, '0, "commit for a disabled channel");
    reg_expect(REG_ADMIT_ERR, '0, "commit for a disabled channel");
    reg_expect(chan_reg(5, REG_ACTIVE0), data, "commit for a disabled channel");

    // Accepted commit, second commit refused, pending rate counted for others
    reg_write(REG_COMMIT, 32'h1);
    reg_expect(REG_PENDING, 32'h1, "commit at 9000");
    reg_expect(REG_ADMIT_ERR, '0, "commit at 9000");
    reg_expect_masked(chan_reg(0, REG_STATUS), 32'h1 << STATUS_PENDING, 32'h1 << STATUS_PENDING,
                      "commit at 9000");
    reg_expect(chan_reg(0, REG_ACTIVE0), old_cfg0, "pending commit");
    reg_write(chan_reg(0, REG_CFG0), with_rate(old_cfg0, 16'd6000));
    reg_write(REG_COMMIT, 32'h1);
    reg_expect(REG_ADMIT_ERR, 32'h1, "second commit while one is pending");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT, "second commit while one is pending");
    reg_expect(REG_PENDING, 32'h1, "second commit while one is pending");
    clear_errors();

    reg_write(chan_reg(1, REG_CFG0), with_rate(old_cfg0, 16'd10000));
    reg_write(REG_COMMIT, 32'h2);
    reg_expect(REG_ADMIT_ERR, 32'h2, "commit that fits only without the pending rate");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_ADMIT,
               "commit that fits only without the pending rate");
    reg_expect(REG_PENDING, 32'h1, "commit that fits only without the pending rate");
    reg_expect(chan_reg(1, REG_ACTIVE0), old_cfg0, "refused commit");
    clear_errors();
    reg_write(chan_reg(1, REG_CFG0), with_rate(old_cfg0, 16'd7000));
    reg_write(REG_COMMIT, 32'h2);
    reg_expect(REG_ADMIT_ERR, '0, "commit reaching RATE_CAP with a pending rate");
    reg_expect(REG_PENDING, 32'h3, "commit reaching RATE_CAP with a pending rate");

    // Pending rates count for an enable too
    program_channel(2, with_rate(CFG0_RESET, RATE_LOW), CFG1_RESET, CFG2_RESET, part_word(256, 128),
                    FRONT_RESET);
    write_enable(16'h0007, 1'b0, 16'h0004, '0, "enable over RATE_CAP with pending rates");

    // Two commits in one write are refused as a whole
    reg_write(REG_RATE_CAP, 32'd100000);
    program_channel(3, cfg0_word(16'd2000, 1, 2, 1'b1), CFG1_RESET, CFG2_RESET, part_word(384, 128),
                    FRONT_RESET);
    program_channel(4, cfg0_word(16'd2000, 1, 2, 1'b1), CFG1_RESET, CFG2_RESET, part_word(512, 128),
                    FRONT_RESET);
    write_enable(16'h001B, 1'b1, '0, '0, "channels 3 and 4 at 2000");
    reg_write(REG_RATE_CAP, 32'd40000);
    reg_write(chan_reg(3, REG_CFG0), cfg0_word(16'd12000, 1, 2, 1'b1));
    reg_write(chan_reg(4, REG_CFG0), cfg0_word(16'd12001, 1, 2, 1'b1));
    reg_write(REG_COMMIT, 32'h18);
    reg_expect(REG_PENDING, 32'h3, "two commits in one write over RATE_CAP");
    reg_expect(REG_ADMIT_ERR, 32'h18, "two commits in one write over RATE_CAP");
    clear_errors();
    reg_write(chan_reg(4, REG_CFG0), cfg0_word(16'd12000, 1, 2, 1'b1));
    reg_write(REG_COMMIT, 32'h18);
    reg_expect(REG_PENDING, 32'h1B, "two commits in one write at RATE_CAP");
    reg_expect(REG_ADMIT_ERR, '0, "two commits in one write at RATE_CAP");
    reg_expect(chan_reg(3, REG_ACTIVE0), cfg0_word(16'd2000, 1, 2, 1'b1), "pending commit");
    reg_expect(REG_IRQ_STATUS, '0, "after the commit checks");

    // A commit applies at the next pick, and later shadow writes do not
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);
    c = 6;
    old_cfg0 = cfg0_word(16'd8000, 0, 2, 1'b1);
    program_channel(c, old_cfg0, CFG1_RESET, CFG2_RESET, part_word(768, 128), FRONT_RESET);
    arm(c, MODE_CHECK, old_cfg0, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    write_enable(enabled_mirror | 16'(1 << c), 1'b1, '0, '0, "channel 6");
    noise_block(64, samples);
    feed(c, samples, pace_for(8.0e6));
    drain(c, "first samples of channel 6");
    first_symbols = model[c].symbols;
    if (first_symbols == 0) begin
      error("channel 6 produced no symbol from its first samples");
    end
    check_channel_state(c, "channel 6 before the commit");
    reg_expect(applied_reg(c), '0, "APPLIED after the enable's pick");

    new_cfg0  = cfg0_word(16'd12000, 2, 1, 1'b0);
    new_cfg1  = 32'h0B03_130A;
    new_cfg2  = 32'h0000_0401;
    late_cfg0 = cfg0_word(16'd4000, 4, 0, 1'b1);
    reg_write(chan_reg(c, REG_CFG0), new_cfg0);
    reg_write(chan_reg(c, REG_CFG1), new_cfg1);
    reg_write(chan_reg(c, REG_CFG2), new_cfg2);
    reg_write(REG_COMMIT, 32'h1 << c);
    reg_expect_masked(REG_PENDING, 32'h1 << c, 32'h1 << c, "commit on channel 6");
    reg_write(chan_reg(c, REG_CFG0), late_cfg0);
    reg_write(chan_reg(c, REG_CFG1), CFG1_RESET);
    reg_expect(chan_reg(c, REG_ACTIVE0), old_cfg0, "channel 6 with its commit pending");
    model[c].schedule_cfg(to_cfg(new_cfg0, new_cfg1, new_cfg2), first_symbols);
    noise_block(64, samples);
    feed(c, samples, pace_for(8.0e6));
    drain(c, "channel 6 after the commit");
    reg_expect_masked(REG_PENDING, '0, 32'h1 << c, "channel 6 after its pick");
    reg_expect(chan_reg(c, REG_ACTIVE0), new_cfg0, "channel 6 after its pick");
    reg_expect(chan_reg(c, REG_ACTIVE1), new_cfg1, "channel 6 after its pick");
    reg_expect(chan_reg(c, REG_ACTIVE2), new_cfg2, "channel 6 after its pick");
    reg_expect(chan_reg(c, REG_CFG0), late_cfg0, "shadow of channel 6");
    reg_expect(applied_reg(c), 32'(first_symbols), "APPLIED after the commit's pick");
    check_channel_state(c, "channel 6 after the commit");

    // Reacquire and per-channel reset request an initialization, and a reset
    // keeps a pending commit
    reg_write(REG_REACQ, 32'h1 << c);
    reg_expect(chan_reg(c, REG_STATUS),
               (32'h1 << STATUS_ENABLED) | (32'h1 << STATUS_INIT) |
               (32'(last_lock[c]) << STATUS_LOCKED) | (32'(last_tracking[c]) << STATUS_TRACKING),
               "channel 6 after REACQ");
    reg_expect(REG_REACQ, '0, "REACQ after a write");
    reg_write(REG_CHAN_RESET, 32'h1 << c);
    reg_expect(REG_CHAN_RESET, '0, "CHAN_RESET after a write");
    reg_expect(symbols_reg(c), '0, "SYMBOLS after a per-channel reset");
    reg_expect(seed_reg(c), '0, "SEED after a per-channel reset");
    reg_expect_masked(chan_reg(c, REG_STATUS), (32'h1 << STATUS_ENABLED) | (32'h1 << STATUS_INIT),
                      (32'h1 << STATUS_ENABLED) | (32'h1 << STATUS_INIT),
                      "channel 6 after a per-channel reset");
    reg_expect_masked(REG_PENDING, 32'h1, 32'h1, "channel 0 before its reset");
    reg_write(REG_CHAN_RESET, 32'h1);
    reg_expect_masked(REG_PENDING, 32'h1, 32'h1, "pending commit over a per-channel reset");
    reg_expect_masked(chan_reg(0, REG_STATUS), 32'h1 << STATUS_PENDING, 32'h1 << STATUS_PENDING,
                      "pending commit over a per-channel reset");
    reg_expect(REG_ADMIT_ERR, '0, "end of admission");
    reg_expect(REG_IRQ_STATUS, '0, "end of admission");
  endtask

  // ==========================================================================
  // regs_partition
  // ==========================================================================
  task automatic test_partition();
    logic [11:0] static_regs[$];
    logic [31:0] samples3[$];
    logic [31:0] samples4[$];
    logic [31:0] part_samples[$];
    logic [31:0] data;
    logic [31:0] cfg0_64;
    logic [31:0] cfg0_16;
    int unsigned half;
    longint unsigned first_run;

    // Enable checks of the partition on an idle block
    program_channel(0, with_rate(CFG0_RESET, RATE_LOW), CFG1_RESET, CFG2_RESET, part_word(0, 128),
                    FRONT_RESET);
    write_enable(16'h0001, 1'b1, '0, '0, "channel 0");
    for (int unsigned c = 1; c < 9; c++) begin
      reg_write(chan_reg(c, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    end
    reg_write(chan_reg(1, REG_PART), part_word(127, 64));
    write_enable(16'h0003, 1'b0, '0, 16'h0002, "overlap by one word");
    reg_write(chan_reg(1, REG_PART), part_word(128, 64));
    write_enable(16'h0003, 1'b1, '0, '0, "adjacent partition");
    reg_write(chan_reg(2, REG_PART), part_word(1985, 64));
    write_enable(16'h0007, 1'b0, '0, 16'h0004, "base + size = 2049");
    reg_write(chan_reg(2, REG_PART), part_word(1984, 64));
    write_enable(16'h0007, 1'b1, '0, '0, "base + size = 2048");
    reg_write(chan_reg(5, REG_PART), part_word(640, PART_SIZE_MIN - 1));
    write_enable(16'h0027, 1'b0, '0, 16'h0020, "size 15");
    reg_write(chan_reg(5, REG_PART), part_word(640, PART_SIZE_MIN));
    write_enable(16'h0027, 1'b1, '0, '0, "size 16");
    reg_write(chan_reg(6, REG_PART), part_word(0, 4095));
    write_enable(16'h0067, 1'b0, '0, 16'h0040, "size 4095");
    reg_write(chan_reg(6, REG_PART), part_word(700, 8));
    reg_write(chan_reg(6, REG_CFG0), with_rate(CFG0_RESET, RATE_8M5));
    write_enable(16'h0067, 1'b0, 16'h0040, '0, "bad rate and bad partition");

    // Partitions in one write must not overlap each other
    reg_write(chan_reg(7, REG_PART), part_word(1024, 64));
    reg_write(chan_reg(8, REG_PART), part_word(1060, 64));
    write_enable(16'h01A7, 1'b0, '0, 16'h0180, "two partitions overlapping each other");
    reg_write(chan_reg(8, REG_PART), part_word(1088, 64));
    write_enable(16'h01A7, 1'b1, '0, '0, "two adjacent partitions in one write");

    // A write that disables channel 0 and enables an overlapping channel is
    // checked on the state before the write
    reg_write(chan_reg(6, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    reg_write(chan_reg(6, REG_PART), part_word(64, 64));
    reg_write(REG_ENABLE, 32'h01E6);
    reg_expect_masked(REG_ENABLE, '0, 32'h40, "disable 0 and enable an overlapping 6");
    reg_expect(REG_PART_ERR, 32'h40, "disable 0 and enable an overlapping 6");
    reg_read(REG_ENABLE, data);
    $display("NOTE ENABLE after a refused write that also disables channel 0: 0x%08h", data);
    clear_errors();
    reg_write(REG_ENABLE, 32'h01A7);
    reg_expect(REG_ENABLE, 32'h01A7, "channel 0 enabled again");
    reg_write(chan_reg(6, REG_PART), part_word(700, 8));

    // Static writes while enabled
    reg_write_refused(chan_reg(0, REG_PART), part_word(0, 256));
    reg_expect(chan_reg(0, REG_PART), part_word(0, 128), "PART write to an enabled channel");
    reg_expect(REG_PART_ERR, 32'h1, "PART write to an enabled channel");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PART, "PART write to an enabled channel");
    clear_errors();
    reg_write_refused(chan_reg(0, REG_FRONT), 32'h0008_0406);
    reg_expect(chan_reg(0, REG_FRONT), FRONT_RESET, "FRONT write to an enabled channel");
    reg_expect(REG_PART_ERR, '0, "FRONT write to an enabled channel");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_STATIC, "FRONT write to an enabled channel");
    clear_errors();
    static_regs = '{
        REG_AGC_TARGET,
        REG_LOCK_VAR,
        REG_UNLOCK_VAR,
        REG_LOCK_PWR,
        REG_UNLOCK_PWR,
        REG_LOCK_MISC,
        REG_SAT_LIMIT,
        REG_AGC_FAST,
        REG_EQ_HOLD,
        REG_PLATEAU,
        REG_SEARCH
    };
    foreach (static_regs[k]) begin
      reg_write_refused(static_regs[k], 32'h0000_0101);
      reg_expect(static_regs[k], map_reset[map_index[int'(static_regs[k])]],
                 "static global write while enabled");
      reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_STATIC, "static global write while enabled");
      clear_errors();
    end
    reg_write(chan_reg(9, REG_PART), part_word(1200, 32));
    reg_write(chan_reg(9, REG_FRONT), 32'h0008_0406);
    reg_expect(chan_reg(9, REG_PART), part_word(1200, 32), "PART write to a disabled channel");
    reg_write(chan_reg(9, REG_FRONT), FRONT_RESET);
    reg_write(chan_reg(9, REG_PART), part_word(1152, 128));
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT - 32'd1);
    reg_write(REG_BLOCK_TIMEOUT, 32'd2000);
    reg_write(REG_IRQ_ENABLE, '0);
    reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, 16'd2000));
    reg_expect(REG_IRQ_STATUS, '0, "non-static writes while enabled");
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);
    reg_write(REG_BLOCK_TIMEOUT, BLOCK_TIMEOUT_RESET);

    // Writes accepted once disabled
    write_enable(16'h01A6, 1'b1, '0, '0, "disable channel 0");
    reg_write(chan_reg(0, REG_PART), part_word(0, 256));
    reg_expect(chan_reg(0, REG_PART), part_word(0, 256), "PART write after disable");
    reg_write(chan_reg(0, REG_FRONT), 32'h0008_0406);
    reg_expect(chan_reg(0, REG_FRONT), 32'h0008_0406, "FRONT write after disable");
    reg_write_refused(REG_AGC_TARGET, 32'd1000);
    clear_errors();
    write_enable(16'h0000, 1'b1, '0, '0, "disable all");
    reg_write(REG_AGC_TARGET, 32'd1000);
    reg_expect(REG_AGC_TARGET, 32'd1000, "AGC_TARGET with every channel disabled");
    reg_write(REG_AGC_TARGET, AGC_TARGET_RESET);
    reg_write(chan_reg(0, REG_FRONT), FRONT_RESET);
    reg_expect(REG_IRQ_STATUS, '0, "after the static writes");

    // Traffic: channel 3 moves next to channel 4 and overfills its partition
    load_samples({stim_dir, "/ch00_samples.hex"}, samples3);
    load_samples({stim_dir, "/ch01_samples.hex"}, samples4);
    cfg0_64 = cfg0_word(RATE_HIGH, 2, 2, 1'b1);
    cfg0_16 = cfg0_word(RATE_HIGH, 0, 2, 1'b1);
    program_channel(3, cfg0_64, CFG1_RESET, CFG2_RESET, part_word(384, 128), FRONT_RESET);
    program_channel(4, cfg0_16, CFG1_RESET, CFG2_RESET, part_word(192, 64), FRONT_RESET);
    arm(3, MODE_CHECK, cfg0_64, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    arm(4, MODE_CHECK, cfg0_16, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    write_enable(16'h0018, 1'b1, '0, '0, "channels 3 and 4");
    half = samples3.size() / 2;
    part_samples = samples3[0:half-1];
    feed(3, part_samples, pace_for(8.0e6));
    feed(4, samples4, pace_for(8.0e6));
    drain(3, "channel 3 at its first partition");
    check_channel_state(3, "channel 3 before its disable");

    reg_write_refused(chan_reg(3, REG_PART), part_word(128, 64));
    reg_write_refused(chan_reg(4, REG_PART), part_word(192, 128));
    reg_expect(chan_reg(4, REG_PART), part_word(192, 64), "growing an enabled partition");
    reg_expect(REG_PART_ERR, 32'h18, "PART writes to enabled channels in traffic");
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_PART, "PART writes to enabled channels in traffic");
    clear_errors();

    if (received[3] != produced[3] || produced[3] == 0) begin
      error($sformatf("channel 3 sent %0d symbols, model %0d", received[3], produced[3]));
    end
    first_run = produced[3];
    write_enable(16'h0010, 1'b1, '0, '0, "disable channel 3");
    arm(3, MODE_OFF, cfg0_64, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    noise_block(5, part_samples);
    feed(3, part_samples, PACE_ONE / 4);
    wait_source(3);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(3, REG_CNT_DISCARD), 32'(discarded[3]), "samples for disabled channel 3");
    reg_write(chan_reg(3, REG_PART), part_word(128, 64));
    reg_write(chan_reg(3, REG_CFG0), with_rate(cfg0_64, RATE_LOW));
    arm(3, MODE_SINK, cfg0_64, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    write_enable(16'h0018, 1'b1, '0, '0, "channel 3 at its new partition");
    noise_block(600, part_samples);
    feed(3, part_samples, pace_for(8.0e6));
    wait_source(3);
    drain(4, "channel 4 beside the overfilled partition");

    reg_read(chan_reg(3, REG_CNT_OVERFLOW), data);
    if (data == 0) begin
      error("channel 3 at 0.5 Msym/s fed at 8 Msym/s never overflowed its 64 words");
    end
    $display("NOTE channel 3 overflow count %0d", data);
    reg_expect(chan_reg(3, REG_CNT_DISCARD), 32'd5, "channel 3 after its enable");
    reg_expect_masked(REG_OVF_FLAGS, 32'h8, 32'h18, "OVF_FLAGS with channel 3 overfilled");
    reg_expect_masked(REG_IRQ_STATUS, 32'h1 << IRQ_OVERFLOW, IRQ_MASK, "overfilled channel 3");
    check_counters(4, '0, '0, '0, "channel 4 beside the overfilled partition");
    if (received[4] != produced[4] || produced[4] == 0) begin
      error($sformatf("channel 4 sent %0d symbols, model %0d", received[4], produced[4]));
    end
    check_channel_state(4, "channel 4 at the end");
    $display("NOTE channel 4 symbols %0d, channel 3 first run %0d", produced[4], first_run);
  endtask

  // ==========================================================================
  // regs_reset
  // ==========================================================================
  task automatic test_reset();
    logic [31:0] samples0[$];
    logic [31:0] samples1[$];
    logic [31:0] samples2[$];
    logic [31:0] cfg0_64;
    logic [31:0] cfg0_16;
    logic [31:0] data;
    longint unsigned release_ready;
    int unsigned waits;

    load_samples({stim_dir, "/ch00_samples.hex"}, samples0);
    load_samples({stim_dir, "/ch01_samples.hex"}, samples1);
    cfg0_64 = cfg0_word(RATE_HIGH, 2, 2, 1'b1);
    cfg0_16 = cfg0_word(RATE_HIGH, 0, 2, 1'b1);

    // Registers away from their reset values
    reg_write(REG_SAT_LIMIT, 32'h0000_1234);
    glb_now.sat_limit = 16'h1234;
    reg_write(REG_LOCK_MISC, 32'h0000_3005);
    glb_now.plateau_shift = 4'd5;
    glb_now.acq_timeout   = 8'h30;
    reg_write(REG_AGC_FAST, 32'h0008_0040);
    glb_now.agc_fast_len   = AID_COUNT_W'(64);
    glb_now.agc_fast_shift = 5'd8;
    reg_write(REG_EQ_HOLD, 32'd100);
    glb_now.eq_hold = AID_COUNT_W'(100);
    reg_write(REG_PLATEAU, 32'h0003_0080);
    glb_now.plateau_arm     = PLATEAU_ARM_W'(128);
    glb_now.plateau_horizon = 3'd3;
    reg_write(REG_SEARCH, 32'h0080_0001);
    glb_now.search_start = SEARCH_START_W'(128);
    reg_write(REG_BLOCK_TIMEOUT, 32'd1500);
    reg_write(REG_IRQ_ENABLE, IRQ_MASK);
    program_channel(9, with_rate(CFG0_RESET, RATE_8M5), 32'h0102_0304, 32'h0000_0305, part_word(
                    1400, 40), 32'h0001_0203);
    write_enable(16'h0200, 1'b0, 16'h0200, '0, "refused enable before reset");
    reg_write(chan_reg(9, REG_CFG0), with_rate(CFG0_RESET, RATE_8M5));
    reg_write(REG_ENABLE, 32'h200);
    expect_irq(1'b1, "refused enable before reset");
    program_channel(0, cfg0_64, CFG1_RESET, CFG2_RESET, part_word(0, 128), FRONT_RESET);
    program_channel(1, cfg0_16, CFG1_RESET, CFG2_RESET, part_word(128, 128), FRONT_RESET);
    arm(0, MODE_CHECK, cfg0_64, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    arm(1, MODE_CHECK, cfg0_16, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    enabled_mirror = 16'h0003;
    reg_write(REG_ENABLE, 32'h3);
    reg_write(REG_RATE_CAP, 32'd250000);
    noise_block(3, samples2);
    feed(12, samples2, PACE_ONE / 8);
    wait_source(12);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(12, REG_CNT_DISCARD), 32'd3, "samples for a disabled channel");
    feed(0, samples0, pace_for(8.0e6));
    feed(1, samples1, pace_for(8.0e6));

    // Mid-traffic, with a read in its access phase
    waits = 0;
    while (received[0] < 150 || received[1] < 150) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_LIMIT) begin
        $fatal(1, "FAIL: test %s seed %0d: no traffic before reset (%0d and %0d symbols)",
               test_name, seed, received[0], received[1]);
      end
    end
    $display("NOTE reset at cycle %0d with %0d and %0d symbols out, %0d and %0d to come",
             cycle_now() + 1, received[0], received[1], expected[0].size(), expected[1].size());
    harness.apb.psel    <= 1'b1;
    harness.apb.penable <= 1'b0;
    harness.apb.pwrite  <= 1'b0;
    harness.apb.paddr   <= symbols_reg(0);
    @(posedge harness.clk);
    harness.apb.penable <= 1'b1;
    force_sample = 1'b1;
    force_sample_dest = chan_t'(5);
    force_sample_data = 32'h1234_5678;
    force_credit = 1'b1;
    force_credit_dest = chan_t'(0);
    withhold[0] = 1'b1;
    reset_block(1'b0);
    release_ready = ready_cycle;

    // The first accepting cycle: an APB write, a sample and a credit
    reg_write(REG_RATE_CAP, 32'h0001_2345);
    reg_expect(REG_RATE_CAP, 32'h0001_2345, "write started in the first accepting cycle");
    reg_expect(REG_ID, ID_VALUE, "after reset");
    if (force_sample || force_sample_cycle != release_ready) begin
      error($sformatf(
            "sample held through reset transferred in cycle %0d, expected %0d",
            force_sample ? -1 : longint'(force_sample_cycle),
            release_ready
            ));
    end
    if (force_credit || force_credit_cycle != release_ready) begin
      error($sformatf(
            "credit held through reset transferred in cycle %0d, expected %0d",
            force_credit ? -1 : longint'(force_credit_cycle),
            release_ready
            ));
    end
    wait_cycles(SETTLE_CYCLES);
    expect_irq(1'b0, "after reset");
    reset_override[int'(REG_RATE_CAP)] = 32'h0001_2345;
    reset_override[int'(chan_reg(5, REG_CNT_DISCARD))] = 32'd1;
    check_all_resets("after reset in traffic");
    reset_override.delete();
    reg_write(chan_reg(5, REG_CNT_DISCARD), '0);
    reg_expect(chan_reg(5, REG_CNT_DISCARD), '0, "clear on write");
    reg_write(REG_RATE_CAP, RATE_CAP_DEFAULT);

    // The credit taken in the first accepting cycle lets channel 0 send once
    program_channel(0, cfg0_64, CFG1_RESET, CFG2_RESET, part_word(0, 128), FRONT_RESET);
    program_channel(1, cfg0_16, CFG1_RESET, CFG2_RESET, part_word(128, 128), FRONT_RESET);
    arm(0, MODE_CHECK, cfg0_64, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    arm(1, MODE_CHECK, cfg0_16, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    write_enable(16'h0003, 1'b1, '0, '0, "enable after reset");
    feed(0, samples0, pace_for(8.0e6));
    feed(1, samples1, pace_for(8.0e6));
    waits = 0;
    while (received[0] == 0) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_LIMIT / 4) begin
        error("channel 0 never sent with the credit returned in the first accepting cycle");
        break;
      end
    end
    wait_cycles(SETTLE_CYCLES);
    if (received[0] != 1) begin
      error($sformatf("channel 0 sent %0d symbols on one credit", received[0]));
    end
    withhold[0] = 1'b0;
    drain(0, "channel 0 after reset");
    drain(1, "channel 1 after reset");
    for (int unsigned c = 0; c < 2; c++) begin
      if (received[c] != produced[c] || produced[c] == 0) begin
        error($sformatf("channel %0d sent %0d symbols, model %0d", c, received[c], produced[c]));
      end
      check_counters(c, '0, '0, '0, "after reset traffic");
      check_channel_state(c, "after reset traffic");
    end
    reg_read(REG_IRQ_STATUS, data);
    if (data != 0) begin
      error($sformatf("IRQ_STATUS 0x%08h after clean traffic", data));
    end
  endtask

  // ==========================================================================
  // regs_irq
  // ==========================================================================
  // Checks the mask and the clear of one raised IRQ_STATUS bit, with other
  // bits possibly set
  task automatic check_irq_bit(input int unsigned bit_index, input string context_text);
    logic [31:0] status;
    logic [31:0] only;
    only = 32'h1 << bit_index;
    reg_read(REG_IRQ_STATUS, status);
    if (!status[bit_index]) begin
      error($sformatf("%s: IRQ_STATUS 0x%08h without bit %0d", context_text, status, bit_index));
      return;
    end
    reg_write(REG_IRQ_ENABLE, '0);
    expect_irq(1'b0, {context_text, ": IRQ_ENABLE clear"});
    reg_write(REG_IRQ_ENABLE, only);
    expect_irq(1'b1, {context_text, ": only this bit enabled"});
    reg_write_strobe(REG_IRQ_STATUS, only, 4'h1, 1'b0);
    reg_expect_masked(REG_IRQ_STATUS, only, only, {context_text, ": W1C with a partial strobe"});
    reg_write(REG_IRQ_STATUS, IRQ_MASK & ~status);
    reg_expect_masked(REG_IRQ_STATUS, status, IRQ_MASK, {context_text, ": W1C of clear bits"});
    expect_irq(1'b1, {context_text, ": W1C of clear bits"});
    reg_write(REG_IRQ_ENABLE, IRQ_MASK & ~only);
    expect_irq(|(status & IRQ_MASK & ~only), {context_text, ": every other bit enabled"});
    reg_write(REG_IRQ_ENABLE, only);
    reg_write(REG_IRQ_STATUS, only);
    reg_expect_masked(REG_IRQ_STATUS, '0, only, {context_text, ": W1C"});
    expect_irq(1'b0, {context_text, ": after W1C"});
    reg_write(REG_IRQ_ENABLE, '0);
  endtask

  task automatic test_irq();
    logic [31:0] samples[$];
    logic [31:0] data;
    logic [31:0] drops;
    logic [31:0] declared;
    longint unsigned before_block;
    logic [31:0] cfg0_noise;
    longint unsigned first;
    int unsigned waits;
    int position;
    symbol_t want;
    symbol_t got;

    // Events raised over APB
    reg_write(chan_reg(0, REG_CFG0), with_rate(CFG0_RESET, RATE_8M5));
    reg_write(REG_ENABLE, 32'h1);
    check_irq_bit(IRQ_ADMIT, "admission refused");
    reg_write_strobe(REG_ADMIT_ERR, 32'h1, 4'hE, 1'b0);
    reg_expect(REG_ADMIT_ERR, 32'h1, "ADMIT_ERR W1C with a partial strobe");
    reg_write(REG_ADMIT_ERR, 32'h1);
    reg_expect(REG_ADMIT_ERR, '0, "ADMIT_ERR W1C");

    reg_write(chan_reg(1, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    reg_write(chan_reg(1, REG_PART), part_word(128, 8));
    reg_write(REG_ENABLE, 32'h2);
    check_irq_bit(IRQ_PART, "partition refused");
    reg_expect(REG_PART_ERR, 32'h2, "partition refused");
    reg_write(REG_PART_ERR, 32'h2);
    reg_expect(REG_PART_ERR, '0, "PART_ERR W1C");

    reg_write(chan_reg(2, REG_CFG0), with_rate(CFG0_RESET, RATE_LOW));
    write_enable(16'h0004, 1'b1, '0, '0, "channel 2");
    reg_write_refused(REG_SAT_LIMIT, 32'd5);
    check_irq_bit(IRQ_STATIC, "static write refused");
    write_enable(16'h0000, 1'b1, '0, '0, "disable channel 2");
    reg_expect(REG_IRQ_STATUS, '0, "after the APB events");

    // Traffic: overflow on 7, blocked sink on 8, acquisition timeout on 9.
    // The search is off, so the timeout counts from the first symbol and the
    // short noise block reaches it.
    reg_write(REG_LOCK_MISC, 32'h0000_0104);
    glb_now.acq_timeout = 8'd1;
    reg_write(REG_SEARCH, SEARCH_RESET & ~32'h1);
    glb_now.search_en = 1'b0;
    reg_write(REG_BLOCK_TIMEOUT, 32'd200);
    cfg0_noise = cfg0_word(RATE_HIGH, 0, 2, 1'b1);
    program_channel(7, with_rate(CFG0_RESET, RATE_LOW), CFG1_RESET, CFG2_RESET, part_word(
                    1536, PART_SIZE_MIN), FRONT_RESET);
    program_channel(8, cfg0_noise, CFG1_RESET, CFG2_RESET, part_word(1024, 128), FRONT_RESET);
    program_channel(9, cfg0_noise, CFG1_RESET, CFG2_RESET, part_word(1152, 128), FRONT_RESET);
    arm(7, MODE_SINK, CFG0_RESET, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    arm(8, MODE_RECORD, cfg0_noise, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    arm(9, MODE_CHECK, cfg0_noise, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    withhold[8] = 1'b1;
    write_enable(16'h0380, 1'b1, '0, '0, "channels 7, 8 and 9");
    noise_block(3000, samples);
    feed(7, samples, PACE_ONE / 2);
    noise_block(800, samples);
    feed(8, samples, pace_for(8.0e6));
    noise_block(700, samples);
    feed(9, samples, pace_for(8.0e6));

    poll(REG_BLOCKED, 32'h100, 32'h100, "channel 8 without sink credits");
    before_block = received[8];
    $display("NOTE channel 8 blocked by cycle %0d after %0d beats", cycle_now(), before_block);
    reg_expect_masked(chan_reg(8, REG_STATUS), 32'h1 << STATUS_BLOCKED, 32'h1 << STATUS_BLOCKED,
                      "channel 8 blocked");
    reg_expect_masked(REG_IRQ_STATUS, 32'h1 << IRQ_BLOCKED, 32'h1 << IRQ_BLOCKED,
                      "channel 8 blocked");
    waits = 0;
    while (accepted[8] < 400) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_LIMIT) begin
        error("channel 8 samples stopped");
        break;
      end
    end
    withhold[8] = 1'b0;
    $display("NOTE channel 8 sink credits from cycle %0d", cycle_now());
    poll(REG_BLOCKED, 32'h100, 32'h000, "channel 8 with sink credits again");
    $display("NOTE channel 8 unblocked by cycle %0d", cycle_now());
    reg_expect_masked(chan_reg(8, REG_STATUS), '0, 32'h1 << STATUS_BLOCKED, "channel 8 unblocked");

    wait_source(7);
    wait_source(8);
    drain(9, "channel 9");
    wait_cycles(4000);

    // Overflow
    reg_read(chan_reg(7, REG_CNT_OVERFLOW), data);
    if (data == 0 || data > 3000) begin
      error($sformatf("channel 7 overflow count %0d, expected 1 to 3000", data));
    end
    reg_expect(chan_reg(7, REG_CNT_OVERFLOW), data, "CNT_OVERFLOW read twice");
    reg_write_strobe(chan_reg(7, REG_CNT_OVERFLOW), '0, 4'h7, 1'b0);
    reg_expect(chan_reg(7, REG_CNT_OVERFLOW), data, "CNT_OVERFLOW after a partial-strobe write");
    reg_write(chan_reg(7, REG_CNT_OVERFLOW), 32'h0000_0005);
    reg_expect(chan_reg(7, REG_CNT_OVERFLOW), '0, "CNT_OVERFLOW after a write");
    reg_expect(REG_OVF_FLAGS, 32'h80, "channel 7 overflowed");
    reg_write(REG_OVF_FLAGS, 32'h80);
    reg_expect(REG_OVF_FLAGS, '0, "OVF_FLAGS W1C");
    check_irq_bit(IRQ_OVERFLOW, "overflow");

    // Blocked and its drops. The beats sent on the credits granted before the
    // block are the model's first symbols, the rest are its last symbols, and
    // every symbol between them was dropped.
    reg_read(chan_reg(8, REG_CNT_DROP), drops);
    if (received[8] + longint'(drops) != produced[8] || drops == 0) begin
      error($sformatf(
            "channel 8: %0d beats and CNT_DROP %0d, model %0d symbols",
            received[8],
            drops,
            produced[8]
            ));
    end else begin
      first = 64'(produced_list[8].size() - beat_list[8].size());
      for (int k = 0; k < beat_list[8].size(); k++) begin
        position = k < int'(before_block) ? k : int'(first) + k;
        want = produced_list[8][position];
        got = beat_list[8][k];
        compare_symbol(chan_t'(8), 64'(position), want, got);
      end
    end
    reg_write(chan_reg(8, REG_CNT_DROP), '1);
    reg_expect(chan_reg(8, REG_CNT_DROP), '0, "CNT_DROP after a write");
    reg_expect(REG_BLOCKED, '0, "end of traffic");
    check_irq_bit(IRQ_BLOCKED, "blocked");

    // Declaration at the acquisition timeout
    if (declares[9] == 0) begin
      error("the model declares nothing on channel 9, the stimulus is too short");
    end
    check_channel_state(9, "channel 9 after its declarations");
    reg_expect(chan_reg(8, REG_CNT_DECLARE), 32'(declares[8]), "channel 8 declarations");
    reg_expect(chan_reg(9, REG_CNT_DECLARE), 32'(declares[9]), "channel 9 declarations");
    declared = 32'h200;
    declared[8] = declares[8] != 0;
    reg_expect(REG_DECLARED, declared, "channels 8 and 9 declarations");
    reg_write(REG_DECLARED, 32'h200);
    reg_expect(REG_DECLARED, declared & ~32'h200, "DECLARED W1C of bit 9");
    reg_write(REG_DECLARED, declared);
    reg_expect(REG_DECLARED, '0, "DECLARED W1C");
    reg_write(chan_reg(9, REG_CNT_DECLARE), '0);
    reg_expect(chan_reg(9, REG_CNT_DECLARE), '0, "CNT_DECLARE after a write");
    check_irq_bit(IRQ_DECLARE, "declaration");
    reg_expect(REG_IRQ_STATUS, '0, "after every event");
    $display("NOTE channel 8: %0d symbols, %0d sent, %0d dropped; channel 9: %0d declarations",
             produced[8], received[8], drops, declares[9]);

    // CNT_DISCARD saturates at 65535
    noise_block(65534, samples);
    feed(10, samples, PACE_ONE);
    wait_source(10);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(10, REG_CNT_DISCARD), 32'd65534, "65534 discarded samples");
    noise_block(1, samples);
    feed(10, samples, PACE_ONE);
    wait_source(10);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(10, REG_CNT_DISCARD), COUNTER_MAX, "65535 discarded samples");
    noise_block(7, samples);
    feed(10, samples, PACE_ONE);
    wait_source(10);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(10, REG_CNT_DISCARD), COUNTER_MAX, "65542 discarded samples");
    reg_write(chan_reg(10, REG_CNT_DISCARD), '0);
    reg_expect(chan_reg(10, REG_CNT_DISCARD), '0, "CNT_DISCARD after a write");

    // CNT_OVERFLOW saturates too. Channel 7 drains a few hundred samples in
    // this time, so 66000 samples overflow more than 65535 times.
    noise_block(66000, samples);
    feed(7, samples, PACE_ONE);
    wait_source(7);
    wait_cycles(SETTLE_CYCLES);
    reg_expect(chan_reg(7, REG_CNT_OVERFLOW), COUNTER_MAX, "66000 samples on 16 words");
    reg_write(chan_reg(7, REG_CNT_OVERFLOW), '0);
    reg_expect(chan_reg(7, REG_CNT_OVERFLOW), '0, "CNT_OVERFLOW after a write");
    reg_write(REG_OVF_FLAGS, CHANNEL_MASK);
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    reg_expect(REG_IRQ_STATUS, '0, "end of the interrupt test");
  endtask

  // ==========================================================================
  // regs_race
  // ==========================================================================
  // A dropped sample sets OVF_FLAGS, IRQ_STATUS bit 0 and CNT_OVERFLOW, and a
  // sample for a disabled channel counts in CNT_DISCARD. A W1C or clearing
  // write completes at a swept offset from the sample's transfer cycle. The
  // partition of the race channel is kept full by short bursts,
  // and the channel's rate credit only allows a pick every 600 cycles or so.
  // A pick between a burst and the race sample may free a place, so the
  // sample is checked to have been dropped and the trial is repeated if not.
  localparam int unsigned RACE_CHANNEL = 6;
  localparam int unsigned RACE_IDLE_CHANNEL = 11;
  localparam int RACE_FIRST = -3;
  localparam int RACE_LAST = 2;
  localparam int unsigned RACE_FILL = 40;
  localparam int unsigned RACE_TOP_UP = 6;
  localparam int unsigned RACE_SETTLE = 30;
  localparam int unsigned RACE_RETRIES = 6;

  typedef enum int unsigned {
    RACE_OVF_FLAGS,
    RACE_IRQ_STATUS,
    RACE_CNT_OVERFLOW,
    RACE_CNT_DISCARD
  } race_e;

  function automatic string race_name(input race_e target);
    case (target)
      RACE_OVF_FLAGS: return "OVF_FLAGS";
      RACE_IRQ_STATUS: return "IRQ_STATUS";
      RACE_CNT_OVERFLOW: return "CNT_OVERFLOW";
      default: return "CNT_DISCARD";
    endcase
  endfunction

  // Starts at the next rising edge, cycle first. The write's setup phase is
  // in cycle first + 3, so it completes in cycle first + 5, and the forced
  // sample transfers in cycle first + 5 + offset.
  task automatic race_write(
      input logic [11:0] address, input logic [31:0] data, input int unsigned channel,
      input int offset, output longint unsigned write_cycle, output longint unsigned sample_cycle);
    @(posedge harness.clk);
    write_cycle = NEVER;
    for (int k = 0; k < 8; k++) begin
      if (k == 3) begin
        harness.apb.psel    <= 1'b1;
        harness.apb.penable <= 1'b0;
        harness.apb.pwrite  <= 1'b1;
        harness.apb.paddr   <= address;
        harness.apb.pwdata  <= data;
        harness.apb.pstrb   <= 4'hF;
      end
      if (k == 4) begin
        harness.apb.penable <= 1'b1;
      end
      if (k == 6) begin
        harness.apb.psel    <= 1'b0;
        harness.apb.penable <= 1'b0;
      end
      if (k == 4 + offset) begin
        force_sample_dest = chan_t'(channel);
        force_sample_data = noise_sample();
        force_sample = 1'b1;
      end
      @(negedge harness.clk);
      if (k == 5) begin
        write_cycle = cycle_now();
        if (harness.apb.pready !== 1'b1 || harness.apb.pslverr !== 1'b0) begin
          error($sformatf(
                "race write to %s: pready %b pslverr %b in its completion cycle",
                reg_name(
                    address
                ),
                harness.apb.pready,
                harness.apb.pslverr
                ));
        end
      end
      @(posedge harness.clk);
    end
    sample_cycle = force_sample ? NEVER : force_sample_cycle;
    if (write_cycle == NEVER || sample_cycle != write_cycle + 64'(offset)) begin
      error($sformatf(
            "race on %s: write completed in cycle %0d, sample in cycle %0d, offset %0d",
            reg_name(
                address
            ),
            write_cycle,
            sample_cycle,
            offset
            ));
    end
  endtask

  task automatic race_top_up();
    logic [31:0] samples[$];
    noise_block(RACE_TOP_UP, samples);
    feed(RACE_CHANNEL, samples, PACE_ONE);
    wait_source(RACE_CHANNEL);
    wait_cycles(RACE_SETTLE);
  endtask

  // One trial: returns the register's bit or whether the counter reads 1,
  // and whether the race sample was dropped as intended
  task automatic race_trial(input race_e target, input int offset, output bit result,
                            output bit valid);
    logic [11:0] address;
    logic [31:0] data;
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] flags;
    longint unsigned write_cycle;
    longint unsigned sample_cycle;
    logic [31:0] ovf_bit;

    ovf_bit = 32'h1 << RACE_CHANNEL;
    case (target)
      RACE_OVF_FLAGS, RACE_IRQ_STATUS: begin
        address = target == RACE_OVF_FLAGS ? REG_OVF_FLAGS : REG_IRQ_STATUS;
        data = target == RACE_OVF_FLAGS ? ovf_bit : 32'h1 << IRQ_OVERFLOW;
        race_top_up();
        reg_expect_masked(address, data, data, {race_name(target), " set before the race"});
        reg_read(chan_reg(RACE_CHANNEL, REG_CNT_OVERFLOW), count_before);
        race_write(address, data, RACE_CHANNEL, offset, write_cycle, sample_cycle);
        wait_cycles(RACE_SETTLE);
        reg_read(chan_reg(RACE_CHANNEL, REG_CNT_OVERFLOW), count_after);
        valid = count_after == count_before + 1;
        reg_read(address, flags);
        result = (flags & data) != 0;
      end
      RACE_CNT_OVERFLOW: begin
        address = chan_reg(RACE_CHANNEL, REG_CNT_OVERFLOW);
        race_top_up();
        reg_write(REG_OVF_FLAGS, ovf_bit);
        reg_read(address, count_before);
        if (count_before == 0) begin
          error("CNT_OVERFLOW reads 0 after a burst into a full partition");
        end
        race_write(address, '0, RACE_CHANNEL, offset, write_cycle, sample_cycle);
        wait_cycles(RACE_SETTLE);
        reg_read(REG_OVF_FLAGS, flags);
        valid = (flags & ovf_bit) != 0;
        reg_read(address, count_after);
        result = count_after == 1;
        if (count_after > 1) begin
          error($sformatf("CNT_OVERFLOW reads %0d after a clear and one drop", count_after));
        end
      end
      default: begin
        address = chan_reg(RACE_IDLE_CHANNEL, REG_CNT_DISCARD);
        force_sample_dest = chan_t'(RACE_IDLE_CHANNEL);
        force_sample_data = noise_sample();
        force_sample = 1'b1;
        wait_cycles(RACE_SETTLE);
        reg_read(address, count_before);
        if (count_before == 0) begin
          error("CNT_DISCARD reads 0 after a sample for a disabled channel");
        end
        race_write(address, '0, RACE_IDLE_CHANNEL, offset, write_cycle, sample_cycle);
        wait_cycles(RACE_SETTLE);
        valid = 1'b1;
        reg_read(address, count_after);
        result = count_after == 1;
        if (count_after > 1) begin
          error($sformatf("CNT_DISCARD reads %0d after a clear and one sample", count_after));
        end
      end
    endcase
  endtask

  task automatic test_race();
    logic [31:0] samples[$];
    logic [31:0] cfg0;
    bit results[int];
    bit result;
    bit valid;
    int unsigned tries;
    int first_counted;
    int first_kept;
    string text;

    first_kept = 0;
    cfg0 = with_rate(CFG0_RESET, RATE_LOW);
    program_channel(RACE_CHANNEL, cfg0, CFG1_RESET, CFG2_RESET, part_word(1536, PART_SIZE_MIN),
                    FRONT_RESET);
    arm(RACE_CHANNEL, MODE_SINK, cfg0, CFG1_RESET, CFG2_RESET, FRONT_RESET);
    write_enable(16'h1 << RACE_CHANNEL, 1'b1, '0, '0, "race channel");
    noise_block(RACE_FILL, samples);
    feed(RACE_CHANNEL, samples, PACE_ONE);
    wait_source(RACE_CHANNEL);
    wait_cycles(RACE_SETTLE);
    reg_expect(REG_OVF_FLAGS, 32'h1 << RACE_CHANNEL, "burst into a 16-word partition");

    for (int t = 0; t <= int'(RACE_CNT_DISCARD); t++) begin
      results.delete();
      text = "";
      for (int offset = RACE_FIRST; offset <= RACE_LAST; offset++) begin
        tries = 0;
        do begin
          race_trial(race_e'(t), offset, result, valid);
          tries++;
        end while (!valid && tries < RACE_RETRIES);
        if (!valid) begin
          error($sformatf(
                "%s race at offset %0d: the race sample was never dropped",
                race_name(
                    race_e'(t)
                ),
                offset
                ));
        end
        results[offset] = result;
        text = {text, $sformatf(" %0d:%0d", offset, result)};
      end
      $display("NOTE race %s, sample offset from the write's completion cycle:%s", race_name(
               race_e'(t)), text);

      // An event in the write's own completion cycle or later is seen after
      // the clear, and one well before it is cleared. Registers see a
      // sample's event a fixed number of cycles after its transfer, so the
      // kept offsets form one run, and it must start at the same offset for
      // every register, or one of them lets the clear win its own cycle.
      first_counted = RACE_LAST + 1;
      for (int offset = RACE_LAST; offset >= RACE_FIRST; offset--) begin
        if (results[offset]) begin
          first_counted = offset;
        end else begin
          break;
        end
      end
      for (int offset = RACE_FIRST; offset < first_counted; offset++) begin
        if (results[offset]) begin
          error(
              $sformatf(
              "%s race: offsets%s are not one run of cleared then kept", race_name(race_e'(t)), text
              ));
          break;
        end
      end
      if (first_counted > 0) begin
        error($sformatf(
              "%s race: an event in the completion cycle of the clearing write is lost",
              race_name(
                  race_e'(t)
              )
              ));
      end
      if (results[RACE_FIRST]) begin
        error($sformatf(
              "%s race: an event %0d cycles before the clearing write survives it",
              race_name(
                  race_e'(t)
              ),
              -RACE_FIRST
              ));
      end
      if (t == 0) begin
        first_kept = first_counted;
      end else if (first_counted != first_kept) begin
        error($sformatf(
              "%s race: kept from offset %0d, OVF_FLAGS from offset %0d",
              race_name(
                  race_e'(t)
              ),
              first_counted,
              first_kept
              ));
      end
    end
    $display("NOTE race: registers see a sample's event %0d cycles after its transfer",
             -first_kept);
    reg_write(REG_OVF_FLAGS, CHANNEL_MASK);
    reg_write(REG_IRQ_STATUS, IRQ_MASK);
    write_enable(16'h0, 1'b1, '0, '0, "race channel disabled");
    reg_expect(REG_OVF_FLAGS, '0, "end of the race test");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  // Each test runs in its own process to keep the generated code of each
  // process small.
  bit test_started = 1'b0;
  bit test_finished = 1'b0;

  initial begin : run_map
    wait (test_started);
    if (test_name == "map") begin
      test_map();
      test_finished = 1'b1;
    end
  end

  initial begin : run_admission
    wait (test_started);
    if (test_name == "admission") begin
      test_admission();
      test_finished = 1'b1;
    end
  end

  initial begin : run_partition
    wait (test_started);
    if (test_name == "partition") begin
      test_partition();
      test_finished = 1'b1;
    end
  end

  initial begin : run_reset
    wait (test_started);
    if (test_name == "reset") begin
      test_reset();
      test_finished = 1'b1;
    end
  end

  initial begin : run_irq
    wait (test_started);
    if (test_name == "irq") begin
      test_irq();
      test_finished = 1'b1;
    end
  end

  initial begin : run_race
    wait (test_started);
    if (test_name == "race") begin
      test_race();
      test_finished = 1'b1;
    end
  end

  initial begin
    errors = 0;
    traffic_on = 1'b0;
    reset_seen = 1'b0;
    ready_cycle = NEVER;
    enabled_mirror = '0;
    glb_now = global_reset();
    holding = 1'b0;
    hold_channel = '0;
    hold_data = '0;
    force_sample = 1'b0;
    force_sample_dest = '0;
    force_sample_data = '0;
    force_sample_cycle = 0;
    presenting_force = 1'b0;
    force_credit = 1'b0;
    force_credit_dest = '0;
    force_credit_cycle = 0;
    offering = 1'b0;
    offer_channel = '0;
    beat_held = 1'b0;
    held_data = '0;
    held_user = 1'b0;
    held_dest = '0;
    source_pointer = 0;
    sink_pointer = 0;
    ready_percent = 80;
    consume_percent = 30;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      pace_step[c] = 0;
      pace_phase[c] = 0;
      due[c] = 0;
      places[c] = int'(SINK_PLACES);
      granted[c] = 0;
      occupied[c] = 0;
      withhold[c] = 1'b0;
      accepted[c] = 0;
      discarded[c] = 0;
      mode[c] = MODE_OFF;
      model[c] = null;
    end

    next_s_valid = 1'b0;
    next_s_dest = '0;
    next_s_data = '0;
    next_m_ready = 1'b0;
    next_credit_valid = 1'b0;
    next_credit_dest = '0;
    harness.rst_n = 1'b1;
    harness.apb.idle();

    trace_apb = $test$plusargs("trace_apb");
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "map";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = DEFAULT_MAX_CYCLES;
    end
    if (!$value$plusargs("stim=%s", stim_dir)) begin
      stim_dir = "build/stim/smoke";
    end
    harness.start($sformatf("test %s seed %0d", test_name, seed), max_cycles);
    test_state  = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h1;
    sink_state  = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h2;
    noise_state = 64'(seed) * 64'h9E37_79B9_7F4A_7C15 + 64'h3;
    for (int k = 0; k < 4; k++) begin
      void'(test_random());
      void'(sink_random());
      void'(noise_random());
    end
    build_map();
    traffic_on = 1'b1;

    if (test_name != "map" && test_name != "admission" && test_name != "partition"
        && test_name != "reset" && test_name != "irq" && test_name != "race") begin
      $fatal(1, "FAIL: unknown test '%s'", test_name);
    end
    reset_block(test_name == "map");
    test_started = 1'b1;
    wait (test_finished);

    if (errors != 0) begin
      $fatal(1, "FAIL: test %s seed %0d: %0d errors", test_name, seed, errors);
    end
    $display("test %s seed %0d cycles %0d", test_name, seed, cycle_now());
    $display("PASS");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
