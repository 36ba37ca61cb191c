// ============================================================================
// tb_sal_scheduler.sv: scheduler test against an eligibility and credit model
// ============================================================================

module tb_sal_scheduler;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam longint unsigned RETIRE_DELAY = 64'(PREFETCH_CYCLES + RETIRE_LATENCY);
  localparam longint unsigned SLOT_START_DELAY = 64'(PREFETCH_CYCLES);
  localparam int unsigned FIRST_RANDOM_CYCLES = 40000;
  localparam int unsigned SECOND_RANDOM_CYCLES = 30000;
  localparam longint unsigned EPOCH_CYCLES = 1000;
  localparam longint unsigned BURST_PERIOD = 1500;
  localparam int unsigned BURST_HOLD = 60;
  localparam int unsigned FULL_ROUNDS = 8;
  localparam int unsigned FULL_HOLD = 300;
  localparam int unsigned FULL_RUN = 300;
  localparam longint unsigned FULL_WAIT_MIN = 49;
  localparam int unsigned SOLO_FILL_CYCLES = 200;
  localparam int unsigned SOLO_STEADY_PICK = 60;
  localparam int unsigned SOLO_CYCLES = 6000;
  localparam int unsigned SOLO_GAPS = 20;
  localparam longint unsigned SOLO_TURNAROUND = 33;
  localparam longint unsigned TURNAROUND_LIMIT = 36;
  localparam longint unsigned WAIT_LIMIT = 64'(ISSUE_WAIT_MAX);
  localparam longint unsigned IN_STEP_PERIOD = 57;
  localparam logic [RATE_W-1:0] IN_STEP_RATE = RATE_W'(18434);  // 5.86 Msym/s
  localparam int unsigned IN_STEP_FILL_CYCLES = 600;
  localparam int unsigned IN_STEP_CYCLES = 6000;
  localparam real FAST_SYMBOL_CYCLES = 333.333 / 8.0;
  localparam longint unsigned WATCHDOG_CYCLES = 100000;
  localparam longint CREDIT_UNIT = longint'(CREDIT_ONE);
  localparam longint CREDIT_CAP = longint'(CREDIT_BURST);

  typedef enum int unsigned {
    MODE_RESET,
    MODE_RANDOM,
    MODE_FULL,
    MODE_SOLO,
    MODE_IN_STEP
  } mode_e;

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  logic                                         clk;
  logic                                         rst_n;
  sal_cfg_t                                     cfg;
  chan_ctl_t                                    chan_ctl;
  logic      [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count;
  logic      [NUM_CHANNELS-1:0]                 out_credit;
  retire_t                                      retire;
  pick_t                                        pick;
  logic      [NUM_CHANNELS-1:0]                 in_flight;

  sal_scheduler dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .chan_ctl  (chan_ctl),
      .t2_count  (t2_count),
      .out_credit(out_credit),
      .retire    (retire),
      .pick      (pick),
      .in_flight (in_flight)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  longint unsigned cycle;
  int unsigned     seed;
  bit              trace;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  function automatic void fail(input string message);
    $fatal(1, "FAIL: seed %0d cycle %0d: %s", seed, cycle, message);
  endfunction

  function automatic bit chance_permille(input int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic logic [RATE_W-1:0] random_rate();
    return RATE_W'($urandom_range(int'(RATE_MAX), int'(RATE_MIN)));
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
  // Register contents of the current cycle, and what the previous cycle
  // presented, from which the state at this edge is derived once the pick
  // registered at that edge is visible.
  longint                             credit              [NUM_CHANNELS];
  bit                                 flight              [NUM_CHANNELS];
  logic            [NUM_CHANNELS-1:0] eligible;
  logic            [NUM_CHANNELS-1:0] prev_eligible;
  bit                                 prev_running;
  bit                                 prev_evaluated;
  logic            [NUM_CHANNELS-1:0] prev_chan_reset;
  logic            [NUM_CHANNELS-1:0] prev_active;
  logic            [      RATE_W-1:0] prev_rate           [NUM_CHANNELS];
  bit                                 prev_retire_valid;
  chan_t                              prev_retire_channel;

  bit                                 phase_known;
  int unsigned                        pick_phase;
  int unsigned                        idle_eligible;
  bit                                 waiting             [NUM_CHANNELS];
  longint unsigned                    eligible_since      [NUM_CHANNELS];
  int unsigned                        passed              [NUM_CHANNELS] [NUM_CHANNELS];

  longint unsigned                    picks;
  longint unsigned                    wait_max;
  longint unsigned                    full_wait_max;
  int unsigned                        passed_max;

  function automatic longint grown(input longint value, input logic [RATE_W-1:0] rate);
    longint sum;
    sum = value + longint'(rate) + longint'(RATE_W'(rate >> 3)) + longint'(RATE_W'(rate >> 5));
    return sum > CREDIT_CAP ? CREDIT_CAP : sum;
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] flight_vector();
    logic [NUM_CHANNELS-1:0] vector;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      vector[c] = flight[c];
    end
    return vector;
  endfunction

  function automatic int unsigned slot_phase(input longint unsigned at_cycle);
    return int'(at_cycle % 64'(SLOT_CYCLES));
  endfunction

  function automatic string channel_state(input int unsigned c);
    return $sformatf(
        "active %0b reset %0b t2_count %0d out_credit %0b in flight %0b credit %0d/%0d",
        chan_ctl.active[c],
        chan_ctl.chan_reset[c],
        t2_count[c],
        out_credit[c],
        flight[c],
        credit[c],
        CREDIT_UNIT
    );
  endfunction

  task automatic model_reset();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      credit[c]  = 0;
      flight[c]  = 1'b0;
      waiting[c] = 1'b0;
      for (int unsigned other = 0; other < NUM_CHANNELS; other++) begin
        passed[c][other] = 0;
      end
    end
    eligible = '0;
    prev_eligible = '0;
    prev_running = 1'b0;
    prev_evaluated = 1'b0;
    phase_known = 1'b0;
    idle_eligible = 0;
  endtask

  // Runs at a rising edge on the values of the cycle that ends there
  task automatic model_cycle();
    int unsigned p;

    if (!rst_n) begin
      if (pick.valid !== 1'b0 || in_flight !== '0) begin
        fail("pick or in-flight flags set in reset");
      end
      model_reset();
      return;
    end
    if (pick.valid !== 1'b0 && pick.valid !== 1'b1) begin
      fail("pick.valid unknown");
    end
    p = int'(pick.channel);

    // State of this cycle
    if (prev_running) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (prev_chan_reset[c]) begin
          credit[c] = 0;
        end else if (prev_active[c]) begin
          credit[c] = grown(credit[c], prev_rate[c]);
          if (pick.valid && p == c) begin
            credit[c] -= CREDIT_UNIT;
          end
        end
        if (prev_retire_valid && int'(prev_retire_channel) == c) begin
          flight[c] = 1'b0;
        end
        if (pick.valid && p == c) begin
          flight[c] = 1'b1;
        end
      end
    end

    // Pick
    if (pick.valid) begin
      picks++;
      if (!prev_running || !prev_eligible[p]) begin
        fail($sformatf(
             "channel %0d picked while not eligible in the cycle before (now %s)",
             p,
             channel_state(
                 p
             )
             ));
      end
      if (phase_known && slot_phase(cycle) != pick_phase) begin
        fail($sformatf("pick of channel %0d outside phase 0", p));
      end
      phase_known = 1'b1;
      pick_phase  = slot_phase(cycle);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (c != p && prev_eligible[c]) begin
          passed[c][p]++;
          if (passed[c][p] > passed_max) begin
            passed_max = passed[c][p];
          end
          if (passed[c][p] > 1) begin
            fail($sformatf("eligible channel %0d passed over twice for channel %0d", c, p));
          end
        end
      end
      for (int unsigned other = 0; other < NUM_CHANNELS; other++) begin
        passed[p][other] = 0;
      end
      if (waiting[p]) begin
        if (cycle + SLOT_START_DELAY - eligible_since[p] > wait_max) begin
          wait_max = cycle + SLOT_START_DELAY - eligible_since[p];
        end
        if (mode == MODE_FULL && cycle + SLOT_START_DELAY - eligible_since[p] > full_wait_max) begin
          full_wait_max = cycle + SLOT_START_DELAY - eligible_since[p];
        end
        waiting[p] = 1'b0;
      end
      idle_eligible = 0;
    end else if (prev_running && prev_evaluated && phase_known && prev_eligible != '0) begin
      fail($sformatf("no pick although channels 0x%04h were eligible", prev_eligible));
    end

    if (in_flight !== flight_vector()) begin
      fail($sformatf("in_flight 0x%04h, model 0x%04h", in_flight, flight_vector()));
    end

    // Eligibility of this cycle, evaluated for a pick in phase-2 cycles
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      eligible[c] = chan_ctl.active[c] && !chan_ctl.chan_reset[c] && t2_count[c] >= 2
          && out_credit[c] && !flight[c] && credit[c] >= CREDIT_UNIT;
    end
    prev_evaluated = !phase_known || slot_phase(cycle + 1) == pick_phase;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (eligible[c] && !waiting[c]) begin
        waiting[c] = 1'b1;
        eligible_since[c] = cycle;
      end
      if (prev_evaluated && !eligible[c]) begin
        waiting[c] = 1'b0;
        for (int unsigned other = 0; other < NUM_CHANNELS; other++) begin
          passed[c][other] = 0;
        end
      end
    end
    if (eligible != '0 && !pick.valid) begin
      idle_eligible++;
      if (idle_eligible > SLOT_CYCLES) begin
        fail($sformatf(
             "no pick for %0d cycles with channels 0x%04h eligible", idle_eligible, eligible));
      end
    end else begin
      idle_eligible = 0;
    end

    if (trace) begin
      $display(
          "cycle %0d pick %0b/%0d eligible %04h in_flight %04h active %04h reset %04h credit %04h",
          cycle, pick.valid, pick.channel, eligible, in_flight, chan_ctl.active,
          chan_ctl.chan_reset, out_credit);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_ctl.active[c]) begin
          $display("  channel %0d: %s rate %0d", c, channel_state(c), cfg.chan[c].rate);
        end
      end
    end

    prev_running = 1'b1;
    prev_eligible = eligible;
    prev_chan_reset = chan_ctl.chan_reset;
    prev_active = chan_ctl.active;
    prev_retire_valid = retire.valid;
    prev_retire_channel = retire.channel;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      prev_rate[c] = cfg.chan[c].rate;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Inputs are registered like the units that drive them: the front end
  // fills the T/2 FIFOs, the context manager pops two samples at each pick,
  // and the carrier retires each pick RETIRE_DELAY cycles after it.
  mode_e           mode;
  int unsigned     solo_channel;
  int unsigned     push_percent;
  int unsigned     credit_drop_permille;
  bit              pending_disable      [NUM_CHANNELS];
  longint unsigned retire_cycle         [NUM_CHANNELS];
  bit              retire_due           [NUM_CHANNELS];
  gen_t            retire_gen           [NUM_CHANNELS];
  longint unsigned solo_picks           [           $];
  longint unsigned solo_start;
  longint unsigned full_release;
  longint unsigned in_step_picks;
  longint unsigned in_step_start;

  task automatic drive_next();
    int unsigned p;
    chan_ctl_t next_ctl;
    logic [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] next_t2;
    logic [NUM_CHANNELS-1:0] next_credit;
    retire_t next_retire;
    int unsigned in_burst;
    int unsigned epoch_kind;
    bit push;

    p = int'(pick.channel);
    if (rst_n && pick.valid) begin
      retire_due[p]   = 1'b1;
      retire_cycle[p] = cycle + RETIRE_DELAY;
      retire_gen[p]   = chan_ctl.gen[p];
      if (mode == MODE_SOLO && p == solo_channel && cycle > solo_start) begin
        solo_picks.push_back(cycle);
      end
      if (mode == MODE_IN_STEP && p == NUM_CHANNELS - 1 && cycle > in_step_start) begin
        in_step_picks++;
      end
    end

    next_ctl = chan_ctl;
    next_ctl.chan_reset = '0;
    next_t2 = t2_count;
    next_credit = out_credit;
    next_retire = '0;
    in_burst = int'(cycle % 64'(BURST_PERIOD));
    if (cycle % EPOCH_CYCLES == 0) begin
      epoch_kind = $urandom_range(4);
      case (epoch_kind)
        0: push_percent = 2;
        1: push_percent = 5;
        2: push_percent = 10;
        3: push_percent = 30;
        default: push_percent = 70;
      endcase
      credit_drop_permille = $urandom_range(40, 2);
    end

    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      // Retire
      if (retire_due[c] && retire_cycle[c] == cycle + 1) begin
        next_retire.valid = 1'b1;
        next_retire.channel = chan_t'(c);
        next_retire.gen = retire_gen[c];
        retire_due[c] = 1'b0;
      end

      // Enable, disable and per-channel reset
      if (chan_ctl.chan_reset[c]) begin
        next_ctl.gen[c] = chan_ctl.gen[c] + 1'b1;
        if (pending_disable[c]) begin
          next_ctl.active[c] = 1'b0;
          pending_disable[c] = 1'b0;
        end
      end else if (mode == MODE_RANDOM && chan_ctl.active[c]) begin
        if (chance_permille(1)) begin
          next_ctl.chan_reset[c] = 1'b1;
          pending_disable[c] = $urandom_range(1) == 0;
        end
      end else if (mode == MODE_RANDOM && chance_permille(3)) begin
        next_ctl.active[c] = 1'b1;
      end
      if (mode == MODE_SOLO) begin
        next_ctl.active[c] = c == solo_channel;
      end

      // T/2 FIFO
      push = chance_permille(10 * push_percent);
      if (pick.valid && p == c) begin
        next_t2[c] = t2_count[c] - T2_COUNT_W'(2);
      end
      if (chan_ctl.chan_reset[c]) begin
        next_t2[c] = '0;
      end else if (chan_ctl.active[c] && next_t2[c] < T2_COUNT_W'(T2_FIFO_DEPTH) && push) begin
        next_t2[c] = next_t2[c] + 1'b1;
      end

      // Output credit, released for every channel at once after a hold
      if (in_burst < BURST_HOLD) begin
        next_credit[c] = 1'b0;
      end else if (in_burst == BURST_HOLD) begin
        next_credit[c] = 1'b1;
      end else if (out_credit[c]) begin
        next_credit[c] = !chance_permille(credit_drop_permille);
      end else begin
        next_credit[c] = chance_permille(100);
      end

      // Rate, as a commit changes it
      if (mode == MODE_RANDOM && chance_permille(1)) begin
        cfg.chan[c].rate <= random_rate();
      end
    end

    if (mode == MODE_FULL) begin
      next_ctl.active = '1;
      next_ctl.chan_reset = '0;
      next_t2 = {NUM_CHANNELS{T2_COUNT_W'(T2_FIFO_DEPTH)}};
      next_credit = {NUM_CHANNELS{cycle + 1 >= full_release}};
    end
    if (mode == MODE_IN_STEP) begin
      next_ctl.active = '1;
      next_ctl.chan_reset = '0;
      next_credit = '1;
      for (int unsigned c = 0; c < NUM_CHANNELS - 1; c++) begin
        next_t2[c] = pick.valid && p == c ? t2_count[c] - T2_COUNT_W'(2) : t2_count[c];
        if (cycle % IN_STEP_PERIOD == 64'(c) && next_t2[c] <= T2_COUNT_W'(T2_FIFO_DEPTH - 2)) begin
          next_t2[c] = next_t2[c] + T2_COUNT_W'(2);
        end
      end
      next_t2[NUM_CHANNELS-1] = T2_COUNT_W'(T2_FIFO_DEPTH);
    end
    if (mode == MODE_SOLO) begin
      next_t2[solo_channel] = T2_COUNT_W'(T2_FIFO_DEPTH);
      next_credit[solo_channel] = cycle >= solo_start;
      cfg.chan[solo_channel].rate <= RATE_MAX;
    end

    chan_ctl   <= next_ctl;
    t2_count   <= next_t2;
    out_credit <= next_credit;
    retire     <= next_retire;
  endtask

  task automatic step();
    @(posedge clk);
    cycle++;
    model_cycle();
    if (rst_n) begin
      drive_next();
    end
  endtask

  task automatic run_reset(input int unsigned cycles);
    mode = MODE_RESET;
    rst_n <= 1'b0;
    chan_ctl <= '0;
    t2_count <= '0;
    out_credit <= '0;
    retire <= '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      retire_due[c] = 1'b0;
      pending_disable[c] = 1'b0;
    end
    repeat (cycles) step();
    rst_n <= 1'b1;
  endtask

  task automatic run_random(input int unsigned cycles);
    mode = MODE_RANDOM;
    repeat (cycles) step();
  endtask

  // Every channel active with a full T/2 FIFO, its output credit released for
  // all at once after its rate credit has filled
  task automatic run_full();
    mode = MODE_FULL;
    for (int unsigned round = 0; round < FULL_ROUNDS; round++) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        cfg.chan[c].rate <= RATE_W'($urandom_range(int'(RATE_MAX), int'(RATE_MAX) / 2));
      end
      full_release = cycle + 64'(FULL_HOLD + $urandom_range(2));
      repeat (FULL_HOLD + FULL_RUN) step();
    end
    $display("MEASURE all_eligible_to_slot_max %0d", full_wait_max);
    if (full_wait_max < FULL_WAIT_MIN) begin
      fail($sformatf(
           "with every channel eligible the longest wait was only %0d cycles", full_wait_max));
    end
  endtask

  // A lone backlogged channel at 8 Msym/s, first with full rate credits and
  // then limited by its rate
  task automatic run_solo();
    longint unsigned gap;
    longint unsigned gap_min;
    longint unsigned gap_max;
    longint unsigned first;
    real rate_measured;

    mode = MODE_SOLO;
    solo_channel = $urandom_range(NUM_CHANNELS - 1);
    solo_start = cycle + 64'(SOLO_FILL_CYCLES);
    solo_picks.delete();
    repeat (SOLO_FILL_CYCLES + SOLO_CYCLES) step();

    if (solo_picks.size() < SOLO_STEADY_PICK + SOLO_GAPS) begin
      fail($sformatf("lone channel %0d picked only %0d times", solo_channel, solo_picks.size()));
    end
    gap_min = '1;
    gap_max = 0;
    for (int unsigned k = 1; k <= SOLO_GAPS; k++) begin
      gap = solo_picks[k] - solo_picks[k-1];
      gap_min = gap < gap_min ? gap : gap_min;
      gap_max = gap > gap_max ? gap : gap_max;
    end
    first = solo_picks[SOLO_STEADY_PICK];
    rate_measured = real'(solo_picks.size() - SOLO_STEADY_PICK - 1) / real'(solo_picks[$] - first);
    $display("MEASURE solo_turnaround_min %0d", gap_min);
    $display("MEASURE solo_turnaround_max %0d", gap_max);
    $display("MEASURE solo_symbols_per_cycle %0.5f", rate_measured);
    $display("MEASURE solo_credit_rate %0.5f",
             real'(RATE_MAX + (RATE_MAX >> 3) + (RATE_MAX >> 5)) / real'(CREDIT_UNIT));
    if (gap_max > TURNAROUND_LIMIT) begin
      fail($sformatf(
           "lone channel turned around in %0d cycles, limit %0d", gap_max, TURNAROUND_LIMIT));
    end
    if (gap_min != SOLO_TURNAROUND || gap_max != SOLO_TURNAROUND) begin
      fail($sformatf(
           "lone channel turnaround %0d to %0d cycles, expected %0d",
           gap_min,
           gap_max,
           SOLO_TURNAROUND
           ));
    end
  endtask

  // Fifteen channels at 5.86 Msym/s receive their two T/2 samples each
  // symbol period one after another in channel order, as in-phase arrivals
  // leave the front end, while the last channel at 8 Msym/s stays backlogged.
  // The backlogged channel must still get a symbol every 41.7 cycles.
  task automatic run_in_step();
    real interval;

    mode = MODE_IN_STEP;
    for (int unsigned c = 0; c < NUM_CHANNELS - 1; c++) begin
      cfg.chan[c].rate <= IN_STEP_RATE;
    end
    cfg.chan[NUM_CHANNELS-1].rate <= RATE_MAX;
    in_step_picks = 0;
    in_step_start = cycle + 64'(IN_STEP_FILL_CYCLES);
    repeat (IN_STEP_FILL_CYCLES + IN_STEP_CYCLES) step();

    interval = in_step_picks == 0 ? real'(IN_STEP_CYCLES) :
        real'(IN_STEP_CYCLES) / real'(in_step_picks);
    $display("MEASURE in_step_fast_cycles_per_symbol %0.2f", interval);
    if (interval > FAST_SYMBOL_CYCLES) begin
      fail($sformatf(
           "backlogged 8 Msym/s channel among in-step channels got a symbol every %0.2f cycles, limit %0.2f",
           interval,
           FAST_SYMBOL_CYCLES
           ));
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    trace = $test$plusargs("trace");

    cycle = 0;
    picks = 0;
    wait_max = 0;
    full_wait_max = 0;
    passed_max = 0;
    push_percent = 10;
    credit_drop_permille = 10;
    cfg <= '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      cfg.chan[c].rate <= random_rate();
    end
    chan_ctl <= '0;
    t2_count <= '0;
    out_credit <= '0;
    retire <= '0;
    model_reset();

    // A falling edge applies the asynchronous reset whatever the initial state
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;

    run_reset($urandom_range(8, 3));
    run_random(FIRST_RANDOM_CYCLES);
    run_reset($urandom_range(5, 1));
    run_random(SECOND_RANDOM_CYCLES);
    run_full();
    run_in_step();
    run_solo();

    $display("MEASURE picks %0d", picks);
    $display("MEASURE eligible_to_slot_max %0d", wait_max);
    $display("MEASURE passed_over_max %0d", passed_max);
    if (wait_max > WAIT_LIMIT) begin
      fail(
          $sformatf(
          "a channel waited %0d cycles from eligible to slot start, limit %0d", wait_max, WAIT_LIMIT
          ));
    end
    $display("PASS");
    $finish;
  end

endmodule
