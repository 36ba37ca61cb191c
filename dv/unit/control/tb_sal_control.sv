// ============================================================================
// tb_sal_control.sv: control retire rules against a register model
// ============================================================================

module tb_sal_control;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam longint unsigned SLOT_PERIOD = 64'(SLOT_CYCLES);
  localparam longint unsigned RETIRE_DELAY = 64'(PREFETCH_CYCLES + RETIRE_LATENCY);
  localparam longint unsigned REPICK_GAP = 3;
  localparam longint unsigned SETTLE_CYCLES = 8;
  localparam longint unsigned PLAN_LEAD = 6;
  localparam longint unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned LIVE_SLOTS = 400;
  localparam int unsigned COUNTER_MAX = 65535;
  localparam logic [RATE_W-1:0] TEST_RATE = RATE_W'(12000);
  localparam logic [NUM_CHANNELS-1:0] DECLARE_IRQ = NUM_CHANNELS'(1) << 3;

  // Global registers
  localparam logic [11:0] ID_ADDR = 12'h000;
  localparam logic [11:0] ENABLE_ADDR = 12'h004;
  localparam logic [11:0] CHAN_RESET_ADDR = 12'h008;
  localparam logic [11:0] IRQ_STATUS_ADDR = 12'h020;
  localparam logic [11:0] IRQ_ENABLE_ADDR = 12'h024;
  localparam logic [11:0] ADMIT_ERR_ADDR = 12'h02C;
  localparam logic [11:0] PART_ERR_ADDR = 12'h030;
  localparam logic [11:0] DECLARED_ADDR = 12'h034;
  localparam logic [11:0] RATE_CAP_ADDR = 12'h038;
  localparam logic [31:0] BLOCK_ID = 32'h5A1D_0100;
  localparam logic [31:0] RATE_CAP_AT_RESET = 32'd301989;

  // Channel registers
  localparam logic [11:0] CHAN_BASE = 12'h100;
  localparam logic [11:0] CHAN_STRIDE = 12'h040;
  localparam logic [11:0] CFG0_OFFSET = 12'h00;
  localparam logic [11:0] CNT_DECLARE_OFFSET = 12'h2C;
  localparam logic [11:0] CNT_SAT_OFFSET = 12'h30;
  localparam logic [11:0] MER_OFFSET = 12'h34;
  localparam logic [11:0] UPDATE_RATE_OFFSET = 12'h38;
  localparam logic [31:0] CFG0_RESET = 32'h0121_0000;

  localparam logic [31:0] COUNTER_MASK = 32'h0000_FFFF;
  localparam logic [31:0] MER_MASK = 32'h3FFF_FFFF;
  localparam logic [31:0] UPDATE_RATE_MASK = 32'h0000_03FF;
  localparam logic [31:0] CHANNEL_MASK = 32'h0000_FFFF;
  localparam logic [31:0] IRQ_MASK = 32'h0000_003F;
  localparam logic [31:0] RATE_CAP_MASK = 32'h000F_FFFF;
  localparam int unsigned RESET_HOLD = 4;

  // Channels of the test and the one the review names
  localparam int unsigned TEST_CHANNELS[6] = '{0, 3, 5, 9, 12, 15};
  localparam int unsigned REVIEW_CHANNEL = 0;
  localparam int unsigned RESET_CYCLE_RETIRES = 5;
  localparam int unsigned RESET_CYCLE_OWN = 3;
  localparam int unsigned OLD_GEN_RETIRES = 3;

  typedef enum int unsigned {
    CASE_LIVE = 1,
    CASE_OLD_GEN = 2,
    CASE_RESET_CYCLE = 3,
    CASE_OTHER_CHANNEL = 4
  } case_e;

  typedef enum int unsigned {
    PATH_CHAN_RESET,
    PATH_DISABLE
  } path_e;

  // ==========================================================================
  // Control unit
  // ==========================================================================
  logic                   clk;
  logic                   rst_n;
  // The configuration and most of the pick's fields go to units outside the test
  // verilator lint_off UNUSEDSIGNAL
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [ 2:0] pprot;
  logic            [31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  sal_cfg_t               cfg;
  chan_ctl_t              chan_ctl;
  pick_t                  pick;
  pick_ctl_t              pick_ctl;
  retire_t                retire;
  ingress_events_t        ingress_events;
  egress_events_t         egress_events;
  // verilator lint_on UNUSEDSIGNAL

  sal_control dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg),
      .chan_ctl      (chan_ctl),
      .pick          (pick),
      .pick_ctl      (pick_ctl),
      .retire        (retire),
      .ingress_events(ingress_events),
      .egress_events (egress_events)
  );

  // ==========================================================================
  // Clock, watchdog and reporting
  // ==========================================================================
  // Cycle n runs from the n-th rising edge to the next one. Inputs change and
  // outputs are sampled at falling edges, so a value registered at the end of
  // cycle n is seen in cycle n + 1.
  longint unsigned cycle;
  int unsigned     seed;
  int unsigned     errors;
  int unsigned     checks;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void fail(input string message);
    $fatal(1, "FAIL: cycle %0d: %s", cycle, message);
  endfunction

  // Mismatches of register contents are collected so that every case reports
  function automatic void mismatch(input string message);
    errors++;
    $display("ERROR: %s", message);
  endfunction

  task automatic wait_cycle(input longint unsigned target);
    if (cycle > target) begin
      fail($sformatf("cycle %0d already passed", target));
    end
    while (cycle < target) begin
      @(negedge clk);
    end
  endtask

  // ==========================================================================
  // Register model
  // ==========================================================================
  // Channel numbers are integers that index sixteen-entry arrays, and the
  // state and symbol of a retire are not seen by Control's registers.
  // verilator lint_off UNUSEDSIGNAL

  // Register contents that retires define, from the interface specification
  logic            [NUM_CHANNELS-1:0] model_declared;
  logic            [            31:0] model_irq_status;
  logic            [            31:0] model_irq_enable;
  logic            [NUM_CHANNELS-1:0] model_enabled;
  int unsigned                        model_cnt_declare[NUM_CHANNELS];
  int unsigned                        model_cnt_sat    [NUM_CHANNELS];
  logic            [            29:0] model_mer        [NUM_CHANNELS];
  logic            [             9:0] model_update_rate[NUM_CHANNELS];

  // Initializations due at the next pick
  bit                                 full_due         [NUM_CHANNELS];
  bit                                 reacq_due        [NUM_CHANNELS];

  // Reset cycles of each channel, written before the write that causes them
  longint unsigned                    reset_cycles     [NUM_CHANNELS] [$];

  function automatic void model_reset();
    model_declared   = '0;
    model_irq_status = '0;
    model_irq_enable = '0;
    model_enabled    = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      model_cnt_declare[c] = 0;
      model_cnt_sat[c]     = 0;
      model_mer[c]         = '0;
      model_update_rate[c] = '0;
      full_due[c]          = 1'b0;
      reacq_due[c]         = 1'b0;
      reset_cycles[c].delete();
    end
  endfunction

  function automatic int unsigned saturated(input int unsigned value);
    return value > COUNTER_MAX ? COUNTER_MAX : value;
  endfunction

  // A symbol is stale when its channel's generation advanced after its pick,
  // which a reset cycle after the pick does, when it retires in a reset cycle
  // of its channel, or when it carries a generation other than its pick's.
  function automatic bit symbol_stale(input int unsigned channel, input longint unsigned picked,
                                      input longint unsigned retired, input bit gen_moved);
    if (gen_moved) begin
      return 1'b1;
    end
    foreach (reset_cycles[channel][i]) begin
      if (reset_cycles[channel][i] > picked && reset_cycles[channel][i] <= retired) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void model_retire(input retire_t symbol);
    int unsigned c;
    c = int'(symbol.channel);
    if (symbol.declare) begin
      model_declared[c] = 1'b1;
      model_irq_status[3] = 1'b1;
      model_cnt_declare[c] = saturated(model_cnt_declare[c] + 1);
      if (cfg.chan[c].auto_reacq) begin
        reacq_due[c] = 1'b1;
      end
    end
    model_cnt_sat[c] = saturated(model_cnt_sat[c] + int'(symbol.sat_count));
    if (symbol.window_end) begin
      model_mer[c]         = symbol.window_pwr;
      model_update_rate[c] = symbol.window_flags;
    end
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Every access takes one wait state, so a write started in cycle t
  // completes in cycle t + 2.
  localparam longint unsigned APB_CYCLES = 3;

  logic            [31:0] apb_data;
  longint unsigned        apb_completion;

  task automatic apb_access(input bit write, input logic [11:0] address, input logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = address;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    if (pready !== 1'b0) begin
      fail($sformatf("pready in the first access cycle at 0x%03h", address));
    end
    @(negedge clk);
    if (pready !== 1'b1) begin
      fail($sformatf("pready low in the second access cycle at 0x%03h", address));
    end
    if (pslverr !== 1'b0) begin
      fail($sformatf("pslverr on access to 0x%03h", address));
    end
    apb_data       = prdata;
    apb_completion = cycle;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    apb_access(1'b1, address, data);
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    apb_access(1'b0, address, 32'h0);
    data = apb_data;
  endtask

  function automatic logic [11:0] chan_addr(input int unsigned channel, input logic [11:0] offset);
    return CHAN_BASE + CHAN_STRIDE * 12'(channel) + offset;
  endfunction

  // Writes so that the write completes in cycle `completion`, and records the
  // reset cycle that follows for every channel in `resets`
  task automatic apb_write_at(input logic [11:0] address, input logic [31:0] data,
                              input longint unsigned completion,
                              input logic [NUM_CHANNELS-1:0] resets);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (resets[c]) begin
        reset_cycles[c].push_back(completion + 1);
      end
    end
    wait_cycle(completion - (APB_CYCLES - 1));
    apb_access(1'b1, address, data);
    if (apb_completion != completion) begin
      fail(
          $sformatf(
          "write to 0x%03h completed in cycle %0d, planned %0d", address, apb_completion, completion
          ));
    end
  endtask

  // ==========================================================================
  // Stand-in scheduler and engine
  // ==========================================================================
  // A symbol is picked in a phase-0 cycle and retires RETIRE_DELAY cycles
  // later with the generation that Control gave it at the pick.
  typedef struct {
    case_e           test_case;
    int unsigned     channel;
    longint unsigned picked;
    longint unsigned retired;
    bit              gen_moved;
    int              reset_channel;
    retire_t         fields;
  } symbol_plan_t;

  symbol_plan_t    plans        [                   $];
  int unsigned     pick_index   [longint unsigned];
  int unsigned     retire_index [longint unsigned];
  longint unsigned busy_until   [        NUM_CHANNELS];
  longint unsigned last_retire;
  int unsigned     live_retires [CASE_OTHER_CHANNEL+1];
  int unsigned     stale_retires[CASE_OTHER_CHANNEL+1];
  int unsigned     aligned_hits;

  function automatic retire_t random_fields();
    retire_t fields;
    fields              = '0;
    fields.state        = chan_state_t'({$urandom(), $urandom(), $urandom(), $urandom()});
    fields.symbol       = symbol_t'($urandom());
    fields.flags        = 2'($urandom());
    fields.sat_count    = SAT_COUNT_W'($urandom_range(2 * NUM_TAPS));
    fields.window_end   = $urandom_range(2) == 0;
    fields.window_pwr   = 30'($urandom());
    fields.window_flags = 10'($urandom());
    fields.declare      = $urandom_range(3) == 0;
    return fields;
  endfunction

  function automatic void plan_symbol(input case_e test_case, input int unsigned channel,
                                      input longint unsigned picked, input retire_t fields,
                                      input bit gen_moved, input int reset_channel);
    symbol_plan_t plan;
    if (picked % SLOT_PERIOD != 0) begin
      fail($sformatf("pick of channel %0d planned outside phase 0", channel));
    end
    if (picked < busy_until[channel] + REPICK_GAP) begin
      fail($sformatf("channel %0d planned for a pick while in flight", channel));
    end
    if (pick_index.exists(picked)) begin
      fail($sformatf("two picks planned in cycle %0d", picked));
    end
    plan.test_case             = test_case;
    plan.channel               = channel;
    plan.picked                = picked;
    plan.retired               = picked + RETIRE_DELAY;
    plan.gen_moved             = gen_moved;
    plan.reset_channel         = reset_channel;
    plan.fields                = fields;
    pick_index[picked]         = plans.size();
    retire_index[plan.retired] = plans.size();
    plans.push_back(plan);
    busy_until[channel] = plan.retired;
    if (plan.retired > last_retire) begin
      last_retire = plan.retired;
    end
  endfunction

  function automatic bit channel_free(input int unsigned channel, input longint unsigned at);
    return at >= busy_until[channel] + REPICK_GAP;
  endfunction

  function automatic longint unsigned next_slot(input longint unsigned at);
    return ((at + SLOT_PERIOD - 1) / SLOT_PERIOD) * SLOT_PERIOD;
  endfunction

  // First phase-0 cycle at which the channel can be picked, far enough ahead
  // of the program for the writes planned around it
  function automatic longint unsigned free_slot(input int unsigned channel);
    longint unsigned at;
    at = busy_until[channel] + REPICK_GAP;
    if (at < cycle + PLAN_LEAD) begin
      at = cycle + PLAN_LEAD;
    end
    return next_slot(at);
  endfunction

  // Pick: the generation and the initialization of the symbol
  task automatic engine_pick(input int unsigned index);
    init_e expected_init;
    int unsigned c;
    c = plans[index].channel;
    if (!model_enabled[c]) begin
      fail($sformatf("pick of disabled channel %0d planned", c));
    end
    pick.valid   = 1'b1;
    pick.channel = chan_t'(c);
    #1;
    if (pick_ctl.gen !== chan_ctl.gen[c]) begin
      mismatch($sformatf(
               "channel %0d pick in cycle %0d: pick_ctl.gen %0d, chan_ctl.gen %0d",
               c,
               cycle,
               pick_ctl.gen,
               chan_ctl.gen[c]
               ));
    end
    expected_init = full_due[c] ? INIT_FULL : reacq_due[c] ? INIT_REACQ : INIT_NONE;
    if (pick_ctl.init !== expected_init) begin
      mismatch($sformatf(
               "case %0d: channel %0d pick in cycle %0d: init expected %s got %0d",
               plans[index].test_case,
               c,
               cycle,
               expected_init.name(),
               pick_ctl.init
               ));
    end
    full_due[c] = 1'b0;
    reacq_due[c] = 1'b0;
    plans[index].fields.gen = plans[index].gen_moved ? pick_ctl.gen - gen_t'(1) : pick_ctl.gen;
  endtask

  // Retire: liveness from the plan and the recorded reset cycles
  task automatic engine_retire(input int unsigned index);
    symbol_plan_t plan;
    bit           stale;
    plan = plans[index];
    retire = plan.fields;
    retire.valid = 1'b1;
    retire.channel = chan_t'(plan.channel);
    stale = symbol_stale(plan.channel, plan.picked, plan.retired, plan.gen_moved);

    // Planned alignment with a reset cycle, the generation not yet advanced
    if (plan.reset_channel >= 0) begin
      if (chan_ctl.chan_reset[plan.reset_channel] !== 1'b1) begin
        fail($sformatf(
             "channel %0d retire in cycle %0d missed the reset cycle of channel %0d",
             plan.channel,
             cycle,
             plan.reset_channel
             ));
      end
      if (plan.reset_channel == int'(plan.channel) && chan_ctl.gen[plan.channel] !== retire.gen) begin
        fail($sformatf(
             "channel %0d generation advanced before the end of its reset cycle", plan.channel));
      end
      aligned_hits++;
    end

    if (stale) begin
      stale_retires[int'(plan.test_case)]++;
    end else begin
      live_retires[int'(plan.test_case)]++;
      model_retire(retire);
    end
  endtask

  initial begin
    pick   = '0;
    retire = '0;
    forever begin
      @(negedge clk);
      pick   = '0;
      retire = '0;
      if (pick_index.exists(cycle)) begin
        engine_pick(pick_index[cycle]);
      end
      if (retire_index.exists(cycle)) begin
        engine_retire(retire_index[cycle]);
      end
    end
  end

  // The one-cycle reset and the generation step at its end. The control
  // outputs hold random values until rst_n first falls, so the check waits.
  gen_t prev_gen[NUM_CHANNELS];
  logic [NUM_CHANNELS-1:0] prev_chan_reset;
  bit reset_applied = 1'b0;

  function automatic bit reset_planned(input int unsigned channel, input longint unsigned at);
    foreach (reset_cycles[channel][i]) begin
      if (reset_cycles[channel][i] == at) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (!reset_applied || !rst_n) begin
      prev_chan_reset <= '0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        prev_gen[c] <= chan_ctl.gen[c];
      end
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_ctl.chan_reset[c] !== reset_planned(c, cycle)) begin
          fail($sformatf(
               "channel %0d chan_reset %0b, its planned reset cycles %p",
               c,
               chan_ctl.chan_reset[c],
               reset_cycles[c]
               ));
        end
        if (prev_chan_reset[c] && chan_ctl.chan_reset[c]) begin
          fail($sformatf("channel %0d reset held for two cycles", c));
        end
        if (prev_chan_reset[c] && chan_ctl.gen[c] == prev_gen[c]) begin
          fail($sformatf("channel %0d generation not advanced after its reset cycle", c));
        end
        if (!prev_chan_reset[c] && chan_ctl.gen[c] != prev_gen[c]) begin
          fail($sformatf("channel %0d generation changed outside a reset cycle", c));
        end
        prev_gen[c] <= chan_ctl.gen[c];
      end
      prev_chan_reset <= chan_ctl.chan_reset;
    end
  end

  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Register checks
  // ==========================================================================
  task automatic check_word(input string label, input string register, input logic [11:0] address,
                            input logic [31:0] mask, input logic [31:0] expected);
    logic [31:0] data;
    apb_read(address, data);
    checks++;
    if ((data & mask) !== (expected & mask)) begin
      mismatch($sformatf(
               "%s: %s expected %0d (0x%0h) got %0d (0x%0h)",
               label,
               register,
               expected & mask,
               expected & mask,
               data & mask,
               data & mask
               ));
    end
  endtask

  // Waits for the planned retires to settle and compares every register
  // that a retire can change
  task automatic check_registers(input string label);
    if (cycle < last_retire + SETTLE_CYCLES) begin
      wait_cycle(last_retire + SETTLE_CYCLES);
    end
    check_word(label, "DECLARED", DECLARED_ADDR, CHANNEL_MASK, 32'(model_declared));
    check_word(label, "IRQ_STATUS", IRQ_STATUS_ADDR, IRQ_MASK, model_irq_status);
    checks++;
    if (irq !== |(model_irq_status & model_irq_enable)) begin
      mismatch($sformatf(
               "%s: irq expected %0b got %0b", label, |(model_irq_status & model_irq_enable), irq));
    end
    foreach (TEST_CHANNELS[i]) begin
      automatic int unsigned c = TEST_CHANNELS[i];
      automatic string where = $sformatf("%s, channel %0d", label, c);
      check_word(where, "CNT_DECLARE", chan_addr(c, CNT_DECLARE_OFFSET), COUNTER_MASK,
                 32'(model_cnt_declare[c]));
      check_word(where, "CNT_SAT", chan_addr(c, CNT_SAT_OFFSET), COUNTER_MASK,
                 32'(model_cnt_sat[c]));
      check_word(where, "MER", chan_addr(c, MER_OFFSET), MER_MASK, 32'(model_mer[c]));
      check_word(where, "UPDATE_RATE", chan_addr(c, UPDATE_RATE_OFFSET), UPDATE_RATE_MASK,
                 32'(model_update_rate[c]));
    end
  endtask

  task automatic clear_status();
    apb_write(DECLARED_ADDR, CHANNEL_MASK);
    apb_write(IRQ_STATUS_ADDR, IRQ_MASK);
    model_declared   = '0;
    model_irq_status = '0;
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================
  task automatic enable_channels();
    logic [NUM_CHANNELS-1:0] mask;
    logic [            31:0] data;
    mask = '0;
    foreach (TEST_CHANNELS[i]) begin
      mask[TEST_CHANNELS[i]] = 1'b1;
      apb_write(chan_addr(TEST_CHANNELS[i], CFG0_OFFSET), CFG0_RESET | 32'(TEST_RATE));
    end
    apb_write(IRQ_ENABLE_ADDR, 32'(DECLARE_IRQ));
    model_irq_enable = 32'(DECLARE_IRQ);
    apb_write(ENABLE_ADDR, 32'(mask));
    apb_read(ENABLE_ADDR, data);
    if (data[NUM_CHANNELS-1:0] !== mask) begin
      fail($sformatf("enable of 0x%04h refused, ENABLE reads 0x%04h", mask, data));
    end
    apb_read(ADMIT_ERR_ADDR, data);
    if (data !== '0) begin
      fail($sformatf("ADMIT_ERR reads 0x%04h after enable", data));
    end
    apb_read(PART_ERR_ADDR, data);
    if (data !== '0) begin
      fail($sformatf("PART_ERR reads 0x%04h after enable", data));
    end
    model_enabled = mask;
    foreach (TEST_CHANNELS[i]) begin
      full_due[TEST_CHANNELS[i]] = 1'b1;
    end
  endtask

  // Case 1: random live traffic on every test channel
  task automatic run_live(input int unsigned slots);
    longint unsigned at;
    at = next_slot(cycle + 4);
    for (int unsigned slot = 0; slot < slots; slot++) begin
      automatic int unsigned c = TEST_CHANNELS[$urandom_range($size(TEST_CHANNELS)-1)];
      if (model_enabled[c] && channel_free(c, at) && $urandom_range(9) < 8) begin
        plan_symbol(CASE_LIVE, c, at, random_fields(), 1'b0, -1);
      end
      at += SLOT_PERIOD;
    end
    check_registers("case 1, live retires");
  endtask

  // Case 1, the review's values on a live symbol
  task automatic run_review_live();
    retire_t         fields;
    longint unsigned at;
    at = free_slot(REVIEW_CHANNEL);
    fields = random_fields();
    fields.declare = 1'b1;
    fields.sat_count = SAT_COUNT_W'(5);
    fields.window_end = 1'b1;
    plan_symbol(CASE_LIVE, REVIEW_CHANNEL, at, fields, 1'b0, -1);
    check_registers("case 1, declare, sat_count 5 and window end");
  endtask

  // Case 1 boundary: a retire in the completion cycle of its channel's reset
  // write is still live
  task automatic run_completion_live(input int unsigned channel);
    retire_t         fields;
    longint unsigned at;
    fields = random_fields();
    fields.declare = 1'b1;
    fields.window_end = 1'b1;
    at = free_slot(channel);
    plan_symbol(CASE_LIVE, channel, at, fields, 1'b0, -1);
    apb_write_at(CHAN_RESET_ADDR, 32'(1) << channel, at + RETIRE_DELAY,
                 NUM_CHANNELS'(1) << channel);
    full_due[channel] = 1'b1;
    check_registers($sformatf("case 1, channel %0d retire in its reset's completion cycle", channel
                    ));
  endtask

  // Case 2: the channel is reset while its symbol is in flight, at `lead`
  // cycles before the retire (a lead of one puts the reset cycle just before it)
  task automatic run_old_gen_reset(input int unsigned channel, input longint unsigned lead);
    retire_t         fields;
    longint unsigned at;
    fields = random_fields();
    fields.declare = 1'b1;
    fields.sat_count = SAT_COUNT_W'($urandom_range(2 * NUM_TAPS, 1));
    fields.window_end = 1'b1;
    at = free_slot(channel);
    plan_symbol(CASE_OLD_GEN, channel, at, fields, 1'b0, -1);
    apb_write_at(CHAN_RESET_ADDR, 32'(1) << channel, at + RETIRE_DELAY - lead - 1,
                 NUM_CHANNELS'(1) << channel);
    full_due[channel] = 1'b1;
    check_registers($sformatf(
                    "case 2, channel %0d reset %0d cycles before its retire", channel, lead));
  endtask

  // Case 2: a symbol that carries the generation before its pick's
  task automatic run_old_gen_tag(input int unsigned channel);
    retire_t         fields;
    longint unsigned at;
    fields = random_fields();
    fields.declare = 1'b1;
    fields.sat_count = SAT_COUNT_W'($urandom_range(2 * NUM_TAPS, 1));
    fields.window_end = 1'b1;
    at = free_slot(channel);
    plan_symbol(CASE_OLD_GEN, channel, at, fields, 1'b1, -1);
    check_registers($sformatf("case 2, channel %0d symbol of the previous generation", channel));

    // A stale declaration requests no reacquire at the next pick
    fields = random_fields();
    fields.declare = 1'b0;
    plan_symbol(CASE_LIVE, channel, free_slot(channel), fields, 1'b0, -1);
    check_registers($sformatf("case 1, channel %0d after a stale declaration", channel));
  endtask

  // Case 3: the retire lands in the reset cycle of its channel, reset by
  // CHAN_RESET (with `others` reset too) or by a disable. Case 4: when
  // `bystander` differs from `channel`, that channel retires in the reset
  // cycle instead and counts.
  task automatic run_reset_cycle(input int unsigned channel, input path_e path,
                                 input logic [NUM_CHANNELS-1:0] others,
                                 input int unsigned bystander);
    retire_t                            fields;
    longint unsigned                    at;
    logic            [NUM_CHANNELS-1:0] resets;
    logic            [NUM_CHANNELS-1:0] remaining;
    case_e                              test_case;
    string                              label;

    resets = others | (NUM_CHANNELS'(1) << channel);
    test_case = (bystander == channel) ? CASE_RESET_CYCLE : CASE_OTHER_CHANNEL;
    fields = random_fields();
    fields.declare = 1'b1;
    fields.sat_count = SAT_COUNT_W'(5);
    fields.window_end = 1'b1;
    at = free_slot(bystander);
    plan_symbol(test_case, bystander, at, fields, 1'b0, int'(channel));

    if (path == PATH_DISABLE) begin
      remaining = model_enabled & ~resets;
      apb_write_at(ENABLE_ADDR, 32'(remaining), at + RETIRE_DELAY - 1, resets);
      model_enabled = remaining;
      label = "disable";
    end else begin
      apb_write_at(CHAN_RESET_ADDR, 32'(resets), at + RETIRE_DELAY - 1, resets);
      foreach (TEST_CHANNELS[i]) begin
        if (resets[TEST_CHANNELS[i]]) begin
          full_due[TEST_CHANNELS[i]] = 1'b1;
        end
      end
      label = $sformatf("CHAN_RESET 0x%04h", resets);
    end
    check_registers($sformatf(
                    "case %0d, channel %0d retire in cycle %0d, reset cycle of channel %0d by %s",
                    test_case,
                    bystander,
                    at + RETIRE_DELAY,
                    channel,
                    label
                    ));
  endtask

  // Case 5: block reset, then an access whose setup phase is the first cycle
  // after the release. rst_n rises just after a rising edge, as it leaves the
  // block's synchronizer, so pready must still be low in that cycle and the
  // access completes two cycles later. The first access writes IRQ_ENABLE
  // when `write_first` is set and reads DECLARED otherwise.
  task automatic reset_block(input bit write_first);
    longint unsigned        released;
    logic            [31:0] data;

    if (plans.size() != 0 && cycle <= last_retire) begin
      fail("block reset planned with a symbol in flight");
    end
    rst_n = 1'b0;
    reset_applied = 1'b1;
    model_reset();
    repeat (RESET_HOLD) begin
      @(negedge clk);
      checks++;
      if (pready !== 1'b0) begin
        mismatch($sformatf("case 5: pready high in reset, cycle %0d", cycle));
      end
    end
    @(posedge clk);
    #1 rst_n = 1'b1;
    released = cycle;

    // First cycle after the release
    @(negedge clk);
    checks++;
    if (pready !== 1'b0) begin
      mismatch("case 5: pready high in the first cycle after the release");
    end
    if (write_first) begin
      apb_write(IRQ_ENABLE_ADDR, IRQ_MASK);
    end else begin
      apb_read(DECLARED_ADDR, data);
      checks++;
      if (data !== '0) begin
        mismatch($sformatf("case 5: DECLARED read 0x%04h in the first access after reset", data));
      end
    end
    if (apb_completion != released + 2) begin
      mismatch(
          $sformatf(
          "case 5: first access completed in cycle %0d, expected %0d", apb_completion, released + 2
          ));
    end

    // Reset values
    if (write_first) begin
      check_word("case 5, first access", "IRQ_ENABLE", IRQ_ENABLE_ADDR, IRQ_MASK, IRQ_MASK);
      apb_write(IRQ_ENABLE_ADDR, '0);
    end
    check_word("case 5, after reset", "ID", ID_ADDR, '1, BLOCK_ID);
    check_word("case 5, after reset", "RATE_CAP", RATE_CAP_ADDR, RATE_CAP_MASK, RATE_CAP_AT_RESET);
    check_word("case 5, after reset", "ENABLE", ENABLE_ADDR, CHANNEL_MASK, '0);
    check_registers("case 5, after reset");
  endtask

  // ==========================================================================
  // Test program
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors = 0;
    checks = 0;
    aligned_hits = 0;
    last_retire = 0;
    cycle = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      busy_until[c] = 0;
    end
    foreach (live_retires[i]) begin
      live_retires[i]  = 0;
      stale_retires[i] = 0;
    end
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = 4'hF;
    pprot = 3'b000;
    ingress_events = '0;
    egress_events = '0;
    model_reset();

    // A falling edge applies the asynchronous reset whatever the initial state
    rst_n = 1'b1;
    #0.5;
    reset_block(1'b1);

    // Case 1: live retires
    enable_channels();
    run_live(LIVE_SLOTS);
    run_review_live();
    clear_status();
    run_completion_live(5);
    clear_status();

    // Case 2: old generation
    run_old_gen_reset(3, 20);
    run_old_gen_reset(12, 1);
    run_old_gen_tag(5);
    clear_status();

    // Case 4: another channel's reset cycle
    run_reset_cycle(3, PATH_CHAN_RESET, '0, 15);
    clear_status();
    run_reset_cycle(9, PATH_CHAN_RESET, NUM_CHANNELS'(1) << 12, 5);
    clear_status();

    // Case 3: the review's case, then several channels and the disable
    run_reset_cycle(REVIEW_CHANNEL, PATH_CHAN_RESET, '0, REVIEW_CHANNEL);
    run_reset_cycle(12, PATH_CHAN_RESET, (NUM_CHANNELS'(1) << 3) | (NUM_CHANNELS'(1) << 15), 12);
    run_reset_cycle(9, PATH_DISABLE, '0, 9);

    // Live again after the resets
    run_live(LIVE_SLOTS / 4);

    // Case 5: block reset with a declaration standing, then live again
    run_review_live();
    reset_block(1'b0);
    enable_channels();
    run_live(LIVE_SLOTS / 4);

    for (int unsigned i = CASE_LIVE; i <= CASE_OTHER_CHANNEL; i++) begin
      $display("MEASURE case %0d live_retires %0d stale_retires %0d", i, live_retires[i],
               stale_retires[i]);
    end
    if (stale_retires[CASE_LIVE] != 0 || live_retires[CASE_OLD_GEN] != 0 ||
        stale_retires[CASE_OLD_GEN] != OLD_GEN_RETIRES || live_retires[CASE_RESET_CYCLE] != 0 ||
        stale_retires[CASE_RESET_CYCLE] != RESET_CYCLE_OWN || stale_retires[CASE_OTHER_CHANNEL] != 0 ||
        live_retires[CASE_OTHER_CHANNEL] != RESET_CYCLE_RETIRES - RESET_CYCLE_OWN) begin
      fail("a case did not retire its symbols as planned");
    end
    $display("MEASURE reset_cycle_alignments %0d", aligned_hits);
    $display("MEASURE register_checks %0d", checks);
    if (aligned_hits != RESET_CYCLE_RETIRES) begin
      fail($sformatf(
           "%0d retires landed in a reset cycle, planned %0d", aligned_hits, RESET_CYCLE_RETIRES));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
