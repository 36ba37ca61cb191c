// ============================================================================
// tb_sal_throughput.sv: admissible rate mixes through ingress to scheduler
// ============================================================================

module tb_sal_throughput;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned DEFAULT_MIXES = 10;
  localparam int unsigned DEFAULT_PHASES = 2;
  localparam int unsigned DEFAULT_FAST_SYMBOLS = 3000;
  localparam int unsigned SETTLE_CYCLES = 4000;
  localparam int unsigned PART_SIZE = SAMPLE_RAM_DEPTH / NUM_CHANNELS;
  localparam int unsigned BACKLOG_SLACK = PART_SIZE / 4;
  localparam int unsigned RETIRE_DELAY = PREFETCH_CYCLES + RETIRE_LATENCY;
  localparam longint unsigned PACE_ONE = 64'(1) << RATE_FRAC_W;
  localparam real CLOCK_MHZ = 1000.0 / 3.0;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000_000;
  localparam int unsigned MAX_CASES = 20;

  // Edge rates, in units of 2^-20 symbols per cycle
  localparam int unsigned RATE_6M = 18874;
  localparam int unsigned RATE_5M86 = 18434;
  localparam int unsigned RATE_CAP = int'(RATE_CAP_RESET);
  localparam int unsigned DRIFT_MAX = 24;
  localparam int unsigned FAST_COUNT_MAX = 11;

  // Block reset values of the front-end registers
  localparam logic [AGC_TARGET_W-1:0] AGC_TARGET_RESET = AGC_TARGET_W'(320000);
  localparam logic [AID_COUNT_W-1:0] AGC_FAST_LEN_RESET = AID_COUNT_W'(256);
  localparam logic [4:0] AGC_FAST_SHIFT_RESET = 5'd10;
  localparam logic [4:0] AGC_SHIFT_RESET = 5'd14;
  localparam logic [4:0] TR_KP_RESET = 5'd8;
  localparam logic [4:0] TR_KI_RESET = 5'd16;

  typedef enum logic [2:0] {
    MIX_EQUAL,
    MIX_ONE_FAST,
    MIX_TWELVE_FAST,
    MIX_SLOW_FAST,
    MIX_DRIFT,
    MIX_RANDOM
  } mix_e;

  typedef struct packed {
    logic  valid;
    chan_t channel;
    gen_t  gen;
  } engine_slot_t;

  // ==========================================================================
  // Ingress, front end and scheduler
  // ==========================================================================
  logic                                               clk;
  logic                                               rst_n;
  sal_cfg_t                                           cfg;
  chan_ctl_t                                          chan_ctl;
  logic                                               s_axis_tvalid;
  logic                                               s_axis_tready;
  logic            [            31:0]                 s_axis_tdata;
  logic            [        CH_W-1:0]                 s_axis_tdest;
  sample_req_t                                        sample_req;
  sample_rsp_t                                        sample_rsp;
  logic            [NUM_CHANNELS-1:0]                 avail;
  ingress_events_t                                    ingress_events;
  logic            [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count;
  t2_pop_req_t                                        t2_pop;
  logic            [NUM_CHANNELS-1:0]                 out_credit;
  retire_t                                            retire;
  pick_t                                              pick;
  engine_slot_t                                       picked;
  engine_slot_t    [RETIRE_DELAY-1:0]                 in_engine;
  // The egress threshold, the pair and the in-flight flags go to units that
  // the stand-ins replace.
  // verilator lint_off UNUSEDSIGNAL
  logic            [NUM_CHANNELS-1:0]                 fill_high;
  t2_pair_t                                           t2_pair;
  logic            [NUM_CHANNELS-1:0]                 in_flight;
  // verilator lint_on UNUSEDSIGNAL

  sal_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .chan_ctl     (chan_ctl),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tdest (s_axis_tdest),
      .sample_req   (sample_req),
      .sample_rsp   (sample_rsp),
      .avail        (avail),
      .fill_high    (fill_high),
      .events       (ingress_events)
  );

  sal_frontend u_frontend (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .chan_ctl  (chan_ctl),
      .avail     (avail),
      .sample_req(sample_req),
      .sample_rsp(sample_rsp),
      .t2_count  (t2_count),
      .t2_pop    (t2_pop),
      .t2_pair   (t2_pair)
  );

  sal_scheduler u_scheduler (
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
  // Context manager, engine and egress stand-ins
  // ==========================================================================
  // The pair is popped in the pick cycle and the symbol retires a fixed
  // RETIRE_DELAY cycles after it. The sink takes every symbol at once.
  assign t2_pop = '{valid: pick.valid, channel: pick.channel};
  assign out_credit = '1;
  assign picked = '{valid: pick.valid, channel: pick.channel, gen: chan_ctl.gen[pick.channel]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_engine <= '0;
    end else begin
      in_engine <= {in_engine[RETIRE_DELAY-2:0], picked};
    end
  end

  always_comb begin
    retire = '0;
    retire.valid = in_engine[RETIRE_DELAY-1].valid;
    retire.channel = in_engine[RETIRE_DELAY-1].channel;
    retire.gen = in_engine[RETIRE_DELAY-1].gen;
  end

  // ==========================================================================
  // Clock, watchdog, reset and sample source
  // ==========================================================================
  localparam int unsigned SOURCE_CHANNELS = NUM_CHANNELS;

  `include "sal_unit_clock.svh"
  `include "sal_unit_samples.svh"

  // ==========================================================================
  // Mix, pacing and counters
  // ==========================================================================
  int unsigned     seed;
  int unsigned     rate            [NUM_CHANNELS];
  bit              active          [NUM_CHANNELS];
  longint unsigned pace            [NUM_CHANNELS];
  int unsigned     due             [NUM_CHANNELS];
  int unsigned     pointer;

  int unsigned     run_mix_index;
  int unsigned     run_phase;
  int unsigned     run_cycle;
  bit              measuring;
  longint unsigned arrived         [NUM_CHANNELS];
  longint unsigned taken           [NUM_CHANNELS];
  longint unsigned retired         [NUM_CHANNELS];
  longint unsigned outputs         [NUM_CHANNELS];
  longint unsigned overflows       [NUM_CHANNELS];
  longint unsigned discards        [NUM_CHANNELS];
  int unsigned     first_overflow  [NUM_CHANNELS];
  int unsigned     occupancy_max   [NUM_CHANNELS];
  int unsigned     t2_count_seen   [NUM_CHANNELS];
  bit              popped          [NUM_CHANNELS];

  // Totals over every run
  int unsigned     runs;
  int unsigned     cases;
  longint unsigned cycles_run;
  int unsigned     worst_occupancy;
  real             worst_ratio;

  function automatic real msym(input int unsigned code);
    return real'(code) * CLOCK_MHZ / real'(PACE_ONE);
  endfunction

  function automatic string mix_text();
    string text;
    text = "";
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      text = {text, active[c] ? $sformatf(" %0.3f", msym(rate[c])) : " off"};
    end
    return text;
  endfunction

  function automatic void report_case(input int unsigned mix, input int unsigned phase,
                                      input int unsigned channel, input int unsigned at_cycle,
                                      input string expected, input string got);
    cases++;
    $display("FAILCASE seed %0d mix %0d phase %0d channel %0d cycle %0d expected %s got %s", seed,
             mix, phase, channel, at_cycle, expected, got);
    $display("FAILCASE   rates (Msym/s):%s", mix_text());
    if (cases >= MAX_CASES) begin
      $fatal(1, "FAIL: %0d failed cases", cases);
    end
  endfunction

  // ==========================================================================
  // Mix draws
  // ==========================================================================
  function automatic void clear_mix();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      rate[c]   = 0;
      active[c] = 1'b0;
    end
  endfunction

  function automatic void set_all(input int unsigned code);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      rate[c]   = code;
      active[c] = 1'b1;
    end
  endfunction

  // Marks count channels at random positions
  function automatic void pick_channels(input int unsigned count, output bit chosen[NUM_CHANNELS]);
    int unsigned order [NUM_CHANNELS];
    chan_t       other;
    int unsigned held;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      order[c]  = c;
      chosen[c] = 1'b0;
    end
    for (int unsigned c = NUM_CHANNELS - 1; c > 0; c--) begin
      other = chan_t'($urandom_range(c));
      held = order[c];
      order[c] = order[other];
      order[other] = held;
    end
    for (int unsigned k = 0; k < count; k++) begin
      chosen[order[k]] = 1'b1;
    end
  endfunction

  // Rates spread at random, then their parts above RATE_MIN scaled towards a
  // total drawn between 70% and 100% of what the channels can take
  function automatic void draw_random();
    int unsigned count;
    real         target;
    real         excess;
    real         scale;
    longint      sum;
    count = $urandom_range(3) == 0 ? $urandom_range(NUM_CHANNELS - 1, 2) : NUM_CHANNELS;
    pick_channels(count, active);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      rate[c] = active[c] ? $urandom_range(int'(RATE_MAX), int'(RATE_MIN)) : 0;
    end
    target = real'(count * int'(RATE_MAX) < RATE_CAP ? count * int'(RATE_MAX) : RATE_CAP);
    target = target * real'($urandom_range(100, 70)) / 100.0;
    for (int pass = 0; pass < 8; pass++) begin
      sum = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        sum += active[c] ? longint'(rate[c]) : 0;
      end
      excess = real'(sum) - real'(count) * real'(RATE_MIN);
      if (excess <= 0.0) begin
        break;
      end
      scale = (target - real'(count) * real'(RATE_MIN)) / excess;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (active[c]) begin
          rate[c] = int'(RATE_MIN) + int'($floor(real'(rate[c] - int'(RATE_MIN)) * scale));
          rate[c] = rate[c] > int'(RATE_MAX) ? int'(RATE_MAX) : rate[c];
        end
      end
    end
  endfunction

  // Near-equal rates whose arrivals drift in and out of phase over the run,
  // some with one channel at 8 Msym/s beside them
  function automatic void draw_drift();
    bit          fast      [NUM_CHANNELS];
    bit          with_fast;
    int unsigned base_max;
    int unsigned base;
    with_fast = $urandom_range(1) == 0;
    pick_channels(with_fast ? 1 : 0, fast);
    base_max = with_fast ? (RATE_CAP - int'(RATE_MAX)) / (NUM_CHANNELS - 1) : RATE_CAP / NUM_CHANNELS;
    base = $urandom_range(base_max - DRIFT_MAX, base_max - DRIFT_MAX - 2000);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      active[c] = 1'b1;
      rate[c] = fast[c] ? int'(RATE_MAX) :
          int'(base) + $urandom_range(2 * DRIFT_MAX) - int'(DRIFT_MAX);
    end
  endfunction

  // The fixed draw of one fast channel is the in-step tests' mix, with the
  // fast channel last and the others at 5.86 Msym/s
  function automatic void draw_mix(input mix_e kind, input bit fixed);
    bit          fast  [NUM_CHANNELS];
    int unsigned other;
    clear_mix();
    case (kind)
      MIX_EQUAL: begin
        set_all(RATE_6M);
      end
      MIX_ONE_FAST: begin
        pick_channels(1, fast);
        other = RATE_5M86 - $urandom_range(400);
        if (fixed) begin
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            fast[c] = c == NUM_CHANNELS - 1;
          end
          other = RATE_5M86;
        end
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          active[c] = 1'b1;
          rate[c]   = fast[c] ? int'(RATE_MAX) : other;
        end
      end
      MIX_TWELVE_FAST: begin
        pick_channels(RATE_CAP / int'(RATE_MAX), fast);
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          active[c] = fast[c];
          rate[c]   = fast[c] ? int'(RATE_MAX) : 0;
        end
      end
      MIX_SLOW_FAST: begin
        pick_channels($urandom_range(FAST_COUNT_MAX, 1), fast);
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          active[c] = 1'b1;
          rate[c]   = fast[c] ? int'(RATE_MAX) : int'(RATE_MIN);
        end
      end
      MIX_DRIFT: begin
        draw_drift();
      end
      default: begin
        draw_random();
      end
    endcase
  endfunction

  // The first three mixes are the fixed edges
  function automatic mix_e mix_kind(input int unsigned mix);
    mix_e cycle_kinds[5] = '{MIX_ONE_FAST, MIX_SLOW_FAST, MIX_DRIFT, MIX_RANDOM, MIX_RANDOM};
    case (mix)
      0: return MIX_EQUAL;
      1: return MIX_ONE_FAST;
      2: return MIX_TWELVE_FAST;
      default: return cycle_kinds[(mix-3)%5];
    endcase
  endfunction

  function automatic int unsigned fastest();
    int unsigned top;
    top = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      top = active[c] && rate[c] > top ? rate[c] : top;
    end
    return top;
  endfunction

  function automatic void check_admissible(input int unsigned mix);
    longint sum;
    sum = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        if (rate[c] < int'(RATE_MIN) || rate[c] > int'(RATE_MAX)) begin
          $fatal(1, "FAIL: mix %0d channel %0d rate %0d outside the admission range", mix, c,
                 rate[c]);
        end
        sum += longint'(rate[c]);
      end
    end
    if (sum > longint'(RATE_CAP) || sum == 0) begin
      $fatal(1, "FAIL: mix %0d sum of rates %0d, cap %0d", mix, sum, RATE_CAP);
    end
  endfunction

  // ==========================================================================
  // Configuration and source shape
  // ==========================================================================
  function automatic void configure();
    cfg = '0;
    cfg.glb.agc_target = AGC_TARGET_RESET;
    cfg.glb.agc_fast_len = AGC_FAST_LEN_RESET;
    cfg.glb.agc_fast_shift = AGC_FAST_SHIFT_RESET;
    chan_ctl = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      cfg.chan[c].rate = RATE_W'(rate[c]);
      cfg.stat[c].part_base = SAMPLE_ADDR_W'(c * PART_SIZE);
      cfg.stat[c].part_size = PART_SIZE_W'(PART_SIZE);
      cfg.stat[c].agc_shift = AGC_SHIFT_RESET;
      cfg.stat[c].tr_kp = TR_KP_RESET;
      cfg.stat[c].tr_ki = TR_KI_RESET;
      chan_ctl.active[c] = active[c];
      amplitude[c] = real'($urandom_range(12000, 2000));
      noise[c] = amplitude[c] * real'($urandom_range(5)) / 100.0;
      levels[c] = 2 * $urandom_range(8, 1);
      symbol_i[c] = random_level(levels[c]);
      symbol_q[c] = random_level(levels[c]);
      on_time_next[c] = 1'b1;
    end
  endfunction

  // In step, channels of one rate present their samples in channel order, as
  // a channelizer sending its channels in turn does. Otherwise every pacing
  // phase and the merge pointer are drawn.
  function automatic void start_source(input bit in_step);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      pace[c] = in_step ? 0 : {$urandom(), $urandom()} % PACE_ONE;
      due[c]  = 0;
    end
    pointer = in_step ? 0 : $urandom_range(NUM_CHANNELS - 1);
  endfunction

  function automatic void clear_counters();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      arrived[c] = 0;
      taken[c] = 0;
      retired[c] = 0;
      outputs[c] = 0;
      overflows[c] = 0;
      discards[c] = 0;
      first_overflow[c] = 0;
      occupancy_max[c] = 0;
      t2_count_seen[c] = 0;
      popped[c] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Monitor
  // ==========================================================================
  // Counts at each rising edge on the values of the cycle that ends there.
  // Front-end outputs are the change of t2_count plus the pairs popped.
  task automatic monitor_cycle();
    if (rst_n) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        int unsigned occupancy;
        if (int'(t2_count[c]) > T2_FIFO_DEPTH) begin
          report_case(run_mix_index, run_phase, c, run_cycle, $sformatf(
                      "t2_count at most %0d", T2_FIFO_DEPTH), $sformatf("%0d", t2_count[c]));
        end
        outputs[c] += longint'(t2_count[c]) + (popped[c] ? 2 : 0) - longint'(t2_count_seen[c]);
        t2_count_seen[c] = int'(t2_count[c]);
        popped[c] = t2_pop.valid && int'(t2_pop.channel) == c;
        if (ingress_events.overflow[c]) begin
          if (overflows[c] == 0) begin
            first_overflow[c] = run_cycle;
          end
          overflows[c]++;
        end
        if (ingress_events.discard[c]) begin
          discards[c]++;
        end
        if (sample_req.valid && int'(sample_req.channel) == c) begin
          taken[c]++;
        end
        if (retire.valid && int'(retire.channel) == c) begin
          retired[c]++;
        end
        occupancy = int'(arrived[c] - overflows[c] - taken[c]);
        if (measuring && occupancy > occupancy_max[c]) begin
          occupancy_max[c] = occupancy;
        end
      end
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      monitor_cycle();
    end
  end

  // ==========================================================================
  // One cycle of the source, driven in the low clock phase
  // ==========================================================================
  // s_axis_tready is registered, so a beat presented while it is high is
  // taken at the next edge and never has to be held.
  task automatic source_cycle();
    int unsigned channel;
    bit          found;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        pace[c] += 64'(2 * rate[c]);
        if (pace[c] >= PACE_ONE) begin
          pace[c] -= PACE_ONE;
          due[c]++;
        end
      end
    end

    s_axis_tvalid = 1'b0;
    if (s_axis_tready) begin
      found = 1'b0;
      for (int unsigned k = 0; k < NUM_CHANNELS && !found; k++) begin
        channel = (pointer + k) % NUM_CHANNELS;
        found   = due[channel] != 0;
      end
      if (found) begin
        due[channel]--;
        pointer       = (channel + 1) % NUM_CHANNELS;
        s_axis_tvalid = 1'b1;
        s_axis_tdest  = CH_W'(channel);
        s_axis_tdata  = next_sample(source_channel_t'(channel));
        arrived[channel]++;
      end
    end
    run_cycle++;
    @(negedge clk);
  endtask

  // ==========================================================================
  // One run: a mix at one arrival phase
  // ==========================================================================
  task automatic run_mix(input int unsigned mix, input int unsigned phase,
                         input int unsigned fast_symbols);
    int unsigned     window;
    longint unsigned arrived_start     [NUM_CHANNELS];
    longint unsigned taken_start       [NUM_CHANNELS];
    longint unsigned retired_start     [NUM_CHANNELS];
    longint unsigned outputs_start     [NUM_CHANNELS];
    longint unsigned overflows_start   [NUM_CHANNELS];
    longint          growth;
    longint          deficit;
    real             ratio;
    real             ratio_min;
    int unsigned     occupancy_top;
    int unsigned     occupancy_channel;
    int unsigned     growth_top;
    mix_e            kind;

    kind = mix_kind(mix);
    window = int'(64'(fast_symbols) * PACE_ONE / 64'(fastest()));
    s_axis_tvalid = 1'b0;
    configure();
    apply_reset();
    clear_counters();
    start_source(phase == 0);
    run_mix_index = mix;
    run_phase = phase;
    run_cycle = 0;
    measuring = 1'b0;

    repeat (SETTLE_CYCLES) source_cycle();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      arrived_start[c] = arrived[c];
      taken_start[c] = taken[c];
      retired_start[c] = retired[c];
      outputs_start[c] = outputs[c];
      overflows_start[c] = overflows[c];
    end
    measuring = 1'b1;
    repeat (window) source_cycle();
    measuring = 1'b0;
    s_axis_tvalid = 1'b0;

    // No sample dropped or discarded, at any time of the run
    ratio_min = 2.0;
    occupancy_top = 0;
    occupancy_channel = 0;
    growth_top = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (overflows[c] != 0) begin
        report_case(mix, phase, c, first_overflow[c], "no overflow", $sformatf(
                    "%0d samples dropped on a full partition", overflows[c]));
      end
      if (discards[c] != 0) begin
        report_case(mix, phase, c, run_cycle, "no discard", $sformatf(
                    "%0d samples discarded", discards[c]));
      end
      if (!active[c]) begin
        continue;
      end

      // The partition does not fill over the window, and the symbols served
      // cover the samples that arrived
      growth = longint'(arrived[c] - overflows[c] - taken[c])
          - longint'(arrived_start[c] - overflows_start[c] - taken_start[c]);
      deficit = longint'(arrived[c] - arrived_start[c])
          - 2 * longint'(retired[c] - retired_start[c]);
      if (growth > longint'(BACKLOG_SLACK)) begin
        report_case(mix, phase, c, run_cycle, $sformatf(
                    "partition growth at most %0d samples", BACKLOG_SLACK), $sformatf(
                    "%0d (%0d arrived, %0d taken in %0d cycles)",
                    growth,
                    arrived[c] - arrived_start[c],
                    taken[c] - taken_start[c],
                    window
                    ));
      end
      if (deficit > longint'(BACKLOG_SLACK) || retired[c] == retired_start[c]) begin
        report_case(mix, phase, c, run_cycle, $sformatf(
                    "at least %0d symbols served",
                    (arrived[c] - arrived_start[c]) / 2 - 64'(BACKLOG_SLACK / 2)
                    ), $sformatf(
                    "%0d in %0d cycles (front end made %0d T/2 samples)",
                    retired[c] - retired_start[c],
                    window,
                    outputs[c] - outputs_start[c]
                    ));
      end
      ratio = 2.0 * real'(retired[c] - retired_start[c]) / real'(arrived[c] - arrived_start[c]);
      ratio_min = ratio < ratio_min ? ratio : ratio_min;
      if (occupancy_max[c] > occupancy_top) begin
        occupancy_top = occupancy_max[c];
        occupancy_channel = c;
      end
      growth_top = growth > longint'(growth_top) ? int'(growth) : growth_top;
    end

    $display(
        "run mix %0d (%s) phase %0d: %0d cycles, fullest partition %0d of %0d (channel %0d), growth %0d, served/arrived min %0.4f",
        mix, kind.name(), phase, window, occupancy_top, PART_SIZE, occupancy_channel, growth_top,
        ratio_min);
    if (phase == 0) begin
      $display("  rates (Msym/s):%s", mix_text());
    end
    runs++;
    cycles_run += 64'(SETTLE_CYCLES) + 64'(window);
    worst_occupancy = occupancy_top > worst_occupancy ? occupancy_top : worst_occupancy;
    worst_ratio = ratio_min < worst_ratio ? ratio_min : worst_ratio;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned mixes;
    int unsigned phases;
    int unsigned fast_symbols;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("mixes=%d", mixes)) begin
      mixes = DEFAULT_MIXES;
    end
    if (!$value$plusargs("phases=%d", phases)) begin
      phases = DEFAULT_PHASES;
    end
    if (!$value$plusargs("fast_symbols=%d", fast_symbols)) begin
      fast_symbols = DEFAULT_FAST_SYMBOLS;
    end
    rst_n = 1'b0;
    void'($urandom(seed));
    $display("seed %0d, %0d mixes, %0d arrival phases each, %0d symbols of the fastest channel",
             seed, mixes, phases, fast_symbols);

    runs = 0;
    cases = 0;
    cycles_run = 0;
    worst_occupancy = 0;
    worst_ratio = 2.0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tdest = '0;
    run_cycle = 0;
    measuring = 1'b0;
    clear_mix();
    clear_counters();
    @(negedge clk);

    for (int unsigned mix = 0; mix < mixes; mix++) begin
      draw_mix(mix_kind(mix), mix < 3);
      check_admissible(mix);
      for (int unsigned phase = 0; phase < phases; phase++) begin
        run_mix(mix, phase, fast_symbols);
      end
    end

    $display("MEASURE runs %0d (%0d mixes, %0d arrival phases each), %0d cycles", runs, mixes,
             phases, cycles_run);
    $display("MEASURE fullest_partition %0d of %0d", worst_occupancy, PART_SIZE);
    $display("MEASURE served_over_arrived_min %0.4f", worst_ratio);
    if (cases != 0) begin
      $fatal(1, "FAIL: %0d failed cases", cases);
    end
    $display("PASS");
    $finish;
  end

endmodule
