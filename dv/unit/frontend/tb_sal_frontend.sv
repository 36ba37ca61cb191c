// ============================================================================
// tb_sal_frontend.sv: front end against the channel model
// ============================================================================

module tb_sal_frontend;

  import sal_pkg::*;
  import sal_model_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam int unsigned BACKLOG_FILL = 400;
  localparam int unsigned BACKLOG_SETTLE = 200;
  localparam int unsigned BACKLOG_CYCLES = 4000;
  localparam int unsigned SATURATE_CYCLES = 80000;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned PASS_INTERVAL = 16;
  localparam int unsigned IN_STEP_PERIOD = 28;
  localparam int unsigned IN_STEP_SETTLE = 400;
  localparam int unsigned IN_STEP_CYCLES = 4000;
  localparam real FAST_PASS_CYCLES = 333.333 / 16.0;
  localparam int unsigned DRAIN_LIMIT = 2 * BACKLOG_FILL * PASS_INTERVAL;
  localparam int unsigned WATCHDOG_CYCLES = 2 * RANDOM_CYCLES + BACKLOG_CYCLES + SATURATE_CYCLES
      + IN_STEP_SETTLE + IN_STEP_CYCLES + 2 * DRAIN_LIMIT + 20000;
  localparam int unsigned AGC_COUNT_MAX = (1 << AID_COUNT_W) - 1;
  localparam int unsigned RESET_OFFSET_MAX = 16;
  localparam int unsigned MAX_ERRORS = 10;

  typedef logic [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] count_array_t;

  logic                            clk;
  logic                            rst_n;
  sal_cfg_t                        cfg;
  chan_ctl_t                       chan_ctl;
  logic         [NUM_CHANNELS-1:0] avail;
  sample_req_t                     sample_req;
  sample_rsp_t                     sample_rsp;
  count_array_t                    t2_count;
  t2_pop_req_t                     t2_pop;
  t2_pair_t                        t2_pair;

  sal_frontend #(
      .req_t (sample_req_t),
      .rsp_t (sample_rsp_t),
      .pop_t (t2_pop_req_t),
      .pair_t(t2_pair_t)
  ) u_dut (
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

  // ==========================================================================
  // Clock, watchdog and reset
  // ==========================================================================
  `include "sal_unit_clock.svh"

  // ==========================================================================
  // Channel sources, ingress stand-in and models
  // ==========================================================================
  localparam int unsigned SOURCE_CHANNELS = NUM_CHANNELS;

  `include "sal_unit_samples.svh"

  // A queued sample remembers how many T/2 outputs the model released for it,
  // which gives the number of passes it costs.
  typedef struct {
    sample_t sample;
    int unsigned     outputs;
  } queued_t;

  typedef struct {
    logic    valid;
    sample_t sample;
  } response_t;

  // Timing-loop state after an on-time output
  typedef struct {
    longint integ;
    longint step_adj;
  } loop_t;

  sal_fe_model                    model               [     NUM_CHANNELS];
  queued_t                        ingress             [     NUM_CHANNELS] [$];
  t2_t                            expected            [     NUM_CHANNELS] [$];
  loop_t                          loop_expected       [     NUM_CHANNELS] [$];
  response_t                      response_pipe       [SAMPLE_RD_LATENCY];
  t2_t                            pair_expected       [                2];
  logic                           pair_due;
  chan_t                          pair_channel;

  // Source shape per channel
  int unsigned                    arrival_permille    [     NUM_CHANNELS];
  int unsigned                    stall_until         [     NUM_CHANNELS];

  // Reset plan and statistics
  int unsigned                    reset_at            [     NUM_CHANNELS];
  bit                             reset_armed         [     NUM_CHANNELS];
  int unsigned                    reset_count;
  int unsigned                    reset_in_pass;
  int unsigned                    samples_in          [     NUM_CHANNELS];
  int unsigned                    pairs_checked       [     NUM_CHANNELS];
  int unsigned                    full_fifo_cycles;
  int unsigned                    two_output_samples;
  int unsigned                    zero_output_samples;
  int unsigned                    errors;
  int unsigned                    passes              [     NUM_CHANNELS];
  bit                             measuring;
  bit                             in_step;
  bit                             in_step_measuring;
  int unsigned                    in_step_passes;
  logic        [NUM_CHANNELS-1:0] avail_next;
  bit                             resets_enabled;

  // Fast start: samples taken under each shift, and whole-block restarts
  int unsigned                    taken_since_reset   [     NUM_CHANNELS];
  int unsigned                    fast_samples;
  int unsigned                    slow_samples;
  int unsigned                    saturated_channels;
  bit                             restart_due;
  logic        [ AID_COUNT_W-1:0] restart_fast_len;
  logic        [             4:0] restart_fast_shift;

  // Timing-loop write-backs checked, and those at each limit
  int unsigned                    loops_checked;
  int unsigned                    integ_high;
  int unsigned                    integ_low;
  int unsigned                    step_high;
  int unsigned                    step_low;

  // A new sample enters the ingress queue and the model at once, because the
  // model output depends only on the sample sequence.
  task automatic arrive(input chan_t channel);
    queued_t entry;
    t2_t     produced[$];
    entry.sample = next_sample(channel);
    if (model[channel].agc_count < model[channel].fast_len) begin
      fast_samples++;
    end else begin
      slow_samples++;
    end
    model[channel].push_sample(int'(entry.sample.i), int'(entry.sample.q), produced);
    entry.outputs = produced.size();

    // Outputs alternate, so a sample releases at most one on-time output
    if (entry.outputs == 2 || (entry.outputs == 1 && !model[channel].on_time)) begin
      loop_expected[channel].push_back('{integ: model[channel].integ,
                                       step_adj: model[channel].step_adj});
    end
    if (entry.outputs == 2) begin
      two_output_samples++;
    end
    if (entry.outputs == 0) begin
      zero_output_samples++;
    end
    foreach (produced[k]) begin
      expected[channel].push_back(produced[k]);
    end
    ingress[channel].push_back(entry);
    samples_in[channel]++;
  endtask

  function automatic void fail_case(input string message);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
  endfunction

  // On-time write-back of the pass ending in this cycle
  function automatic void check_loop();
    chan_t  channel;
    loop_t  want;
    longint got_integ;
    longint got_step_adj;
    if (!(u_dut.u_pass.write && u_dut.u_pass.has_output && u_dut.u_pass.s14_on_time)) begin
      return;
    end
    channel = chan_t'(u_dut.u_pass.done_channel);
    if (loop_expected[channel].size() == 0) begin
      fail_case($sformatf("channel %0d timing-loop write-back the model did not release", channel));
      return;
    end
    want = loop_expected[channel].pop_front();
    got_integ = longint'(u_dut.u_pass.s14_integ);
    got_step_adj = longint'(u_dut.u_pass.s14_step_adj);
    if (got_integ != want.integ || got_step_adj != want.step_adj) begin
      fail_case($sformatf(
                "channel %0d integ %0d step_adj %0d, model %0d %0d",
                channel,
                got_integ,
                got_step_adj,
                want.integ,
                want.step_adj
                ));
    end
    loops_checked++;
    integ_high += (want.integ == longint'(TR_INTEG_LIMIT));
    integ_low += (want.integ == -longint'(TR_INTEG_LIMIT));
    step_high += (want.step_adj == longint'(TR_STEP_LIMIT));
    step_low += (want.step_adj == -longint'(TR_STEP_LIMIT));
  endfunction

  // ==========================================================================
  // Configuration
  // ==========================================================================
  // Short fast starts are drawn most often, so that channels leave the fast
  // start between their frequent resets.
  function automatic logic [AID_COUNT_W-1:0] draw_fast_len();
    if ($urandom_range(3) == 0) begin
      return AID_COUNT_W'($urandom_range(AGC_COUNT_MAX, 256));
    end
    return AID_COUNT_W'($urandom_range(64, 1));
  endfunction

  function automatic logic [4:0] draw_fast_shift();
    return 5'($urandom_range(4) == 0 ? $urandom_range(31) : $urandom_range(12, 4));
  endfunction

  task automatic setup_channels();
    cfg = '0;
    for (int k = 0; k < $bits(sal_cfg_t) / 32 + 1; k++) begin
      cfg = (cfg << 32) | sal_cfg_t'($urandom());
    end
    cfg.glb.agc_target = ($urandom_range(1) == 0) ? AGC_TARGET_W'(320000) :
        AGC_TARGET_W'($urandom_range(1 << 23, 1000));
    cfg.glb.agc_fast_len = draw_fast_len();
    cfg.glb.agc_fast_shift = draw_fast_shift();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cfg.stat[c].agc_shift =
          5'($urandom_range(4) == 0 ? $urandom_range(31) : $urandom_range(16, 6));
      cfg.stat[c].tr_kp = 5'($urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(14, 4));
      cfg.stat[c].tr_ki = 5'($urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(24, 10));
      model[c] = new(
          32'(cfg.glb.agc_target),
          32'(cfg.stat[c].agc_shift),
          32'(cfg.stat[c].tr_kp),
          32'(cfg.stat[c].tr_ki),
          32'(cfg.glb.agc_fast_len),
          32'(cfg.glb.agc_fast_shift)
      );
      amplitude[c] = real'($urandom_range(20000, 300));
      noise[c] = amplitude[c] * real'($urandom_range(30)) / 100.0;
      levels[c] = 2 * $urandom_range(8, 1);
      arrival_permille[c] = $urandom_range(80, 10);
      symbol_i[c] = random_level(levels[c]);
      symbol_q[c] = random_level(levels[c]);
      on_time_next[c] = 1'b1;
    end
  endtask

  // ==========================================================================
  // One cycle of the testbench, run in the low clock phase
  // ==========================================================================
  // Registered DUT outputs are read first, then the inputs of this cycle are
  // driven, then the request of this cycle is read.
  task automatic run_cycle(input bit arrivals, input bit fill_all);
    int unsigned ready         [$];
    int unsigned pop_channel;
    chan_t       reset_channel;
    bit          reset_now;

    // Pair popped in the previous cycle
    if (pair_due) begin
      if (t2_pair.older !== pair_expected[0] || t2_pair.newer !== pair_expected[1]) begin
        fail_case($sformatf(
                  "channel %0d pair %0d expected (%0d,%0d) (%0d,%0d) got (%0d,%0d) (%0d,%0d)",
                  pair_channel,
                  pairs_checked[pair_channel],
                  pair_expected[0].i,
                  pair_expected[0].q,
                  pair_expected[1].i,
                  pair_expected[1].q,
                  t2_pair.older.i,
                  t2_pair.older.q,
                  t2_pair.newer.i,
                  t2_pair.newer.q
                  ));
      end
      pairs_checked[pair_channel]++;
    end

    // Occupancy never exceeds the FIFO or what the model has released
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(t2_count[c]) > T2_FIFO_DEPTH || int'(t2_count[c]) > expected[c].size()) begin
        fail_case($sformatf(
                  "channel %0d t2_count %0d with %0d model outputs outstanding",
                  c,
                  t2_count[c],
                  expected[c].size()
                  ));
      end
      if (int'(t2_count[c]) == T2_FIFO_DEPTH) begin
        full_fifo_cycles++;
      end
    end

    // Per-channel reset: gen advances at the end of the reset cycle
    chan_ctl.gen = chan_ctl.gen;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_ctl.chan_reset[c]) begin
        chan_ctl.gen[c] = chan_ctl.gen[c] + 1'b1;
        if (t2_count[c] != 0) begin
          fail_case($sformatf("channel %0d t2_count %0d after its reset", c, t2_count[c]));
        end
      end
    end
    chan_ctl.chan_reset = '0;
    reset_now = 1'b0;
    reset_channel = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (reset_armed[c] && reset_at[c] == cycle && !reset_now) begin
        reset_now = 1'b1;
        reset_channel = chan_t'(c);
        reset_armed[c] = 1'b0;
      end
    end
    if (resets_enabled && !reset_now && $urandom_range(1999) == 0) begin
      reset_now = 1'b1;
      reset_channel = chan_t'($urandom_range(NUM_CHANNELS - 1));
    end
    if (reset_now) begin
      chan_ctl.chan_reset[reset_channel] = 1'b1;
      ingress[reset_channel].delete();
      expected[reset_channel].delete();
      loop_expected[reset_channel].delete();
      model[reset_channel].reset();
      taken_since_reset[reset_channel] = 0;
      reset_count++;
    end

    // Every channel reset at once, the only time the global fast start can
    // change, as it would with every channel disabled
    if (restart_due) begin
      restart_due = 1'b0;
      cfg.glb.agc_fast_len = restart_fast_len;
      cfg.glb.agc_fast_shift = restart_fast_shift;
      chan_ctl.chan_reset = '1;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        reset_armed[c] = 1'b0;
        ingress[c].delete();
        expected[c].delete();
        loop_expected[c].delete();
        model[c].set_fast_start(int'(restart_fast_len), int'(restart_fast_shift));
        model[c].reset();
        taken_since_reset[c] = 0;
      end
    end

    // Ingress outputs of this cycle
    avail = avail_next;
    sample_rsp.valid = response_pipe[SAMPLE_RD_LATENCY-1].valid;
    sample_rsp.sample = response_pipe[SAMPLE_RD_LATENCY-1].valid
                      ? response_pipe[SAMPLE_RD_LATENCY-1].sample : sample_t'($urandom());
    for (int k = SAMPLE_RD_LATENCY - 1; k > 0; k--) begin
      response_pipe[k] = response_pipe[k-1];
    end
    response_pipe[0].valid = 1'b0;

    // Consumer pops one pair of a channel it is not stalling
    t2_pop = '{valid: 1'b0, channel: '0};
    pair_due = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (t2_count[c] >= 2 && stall_until[c] <= cycle && !chan_ctl.chan_reset[c]) begin
        ready.push_back(c);
      end
      if (stall_until[c] <= cycle && $urandom_range(2999) == 0 && !fill_all && !in_step) begin
        stall_until[c] = cycle + $urandom_range(300, 20);
      end
    end
    if (ready.size() != 0 && (fill_all || in_step || $urandom_range(99) < 60)) begin
      pop_channel = ready[$urandom_range(ready.size()-1)];
      t2_pop = '{valid: 1'b1, channel: chan_t'(pop_channel)};
      if (expected[pop_channel].size() < 2) begin
        fail_case($sformatf(
                  "channel %0d t2_count %0d but the model holds %0d outputs",
                  pop_channel,
                  t2_count[pop_channel],
                  expected[pop_channel].size()
                  ));
        pair_expected[0] = 'x;
        pair_expected[1] = 'x;
      end else begin
        pair_expected[0] = expected[pop_channel].pop_front();
        pair_expected[1] = expected[pop_channel].pop_front();
      end
      pair_due = 1'b1;
      pair_channel = chan_t'(pop_channel);
    end

    // Arrivals, at most one per cycle like the sample port
    if (arrivals) begin
      chan_t channel;
      channel = chan_t'($urandom_range(NUM_CHANNELS - 1));
      if ($urandom_range(
              999
          ) < arrival_permille[channel] * NUM_CHANNELS / 2 && !chan_ctl.chan_reset[channel]) begin
        arrive(channel);
      end
    end
    if (in_step) begin
      if (cycle % IN_STEP_PERIOD < NUM_CHANNELS - 1) begin
        arrive(chan_t'(cycle % IN_STEP_PERIOD));
      end
      while (ingress[NUM_CHANNELS-1].size() < BACKLOG_FILL) begin
        arrive(chan_t'(NUM_CHANNELS - 1));
      end
    end
    if (fill_all) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        while (ingress[c].size() < BACKLOG_FILL) begin
          arrive(chan_t'(c));
        end
      end
    end

    // Request and write-back of this cycle
    #1;
    check_loop();
    if (sample_req.valid) begin
      int unsigned channel;
      queued_t     entry;
      channel = int'(sample_req.channel);
      if (!avail[channel]) begin
        fail_case($sformatf("channel %0d sample_req without avail", channel));
      end
      if (chan_ctl.chan_reset[channel]) begin
        fail_case($sformatf("channel %0d sample_req in its reset cycle", channel));
      end
      if (ingress[channel].size() == 0) begin
        fail_case($sformatf("channel %0d sample_req with an empty partition", channel));
        entry.sample  = '0;
        entry.outputs = 0;
      end else begin
        entry = ingress[channel].pop_front();
        taken_since_reset[channel]++;
      end
      response_pipe[0] = '{valid: 1'b1, sample : entry.sample};
      if (measuring) begin
        passes[channel] += (entry.outputs == 2) ? 2 : 1;
      end
      if (in_step_measuring && channel == NUM_CHANNELS - 1) begin
        in_step_passes += (entry.outputs == 2) ? 2 : 1;
      end

      // Reset of this channel at a random offset into the pass just started
      if (resets_enabled && !reset_armed[channel] && $urandom_range(99) < 3) begin
        reset_armed[channel] = 1'b1;
        reset_at[channel] = cycle + $urandom_range(RESET_OFFSET_MAX, 1);
        reset_in_pass++;
      end
    end

    // Registered availability, driven in the next cycle
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      avail_next[c] = ingress[c].size() != 0;
    end
    @(negedge clk);
  endtask

  // Runs with no arrivals until every ingress queue is empty, at most
  // DRAIN_LIMIT cycles
  task automatic drain_ingress();
    for (int unsigned k = 0; k < DRAIN_LIMIT; k++) begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        busy |= ingress[c].size() != 0;
      end
      if (!busy) begin
        break;
      end
      run_cycle(1'b0, 1'b0);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned seed;
    int unsigned passes_min;
    int unsigned total_pairs;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    setup_channels();
    chan_ctl = '{active: '1, chan_reset: '0, gen: '0};
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_ctl.gen[c] = gen_t'($urandom());
    end
    avail = '0;
    avail_next = '0;
    restart_due = 1'b0;
    fast_samples = 0;
    slow_samples = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      taken_since_reset[c] = 0;
    end
    sample_rsp = '0;
    t2_pop = '0;
    pair_due = 1'b0;
    measuring = 1'b0;
    in_step = 1'b0;
    in_step_measuring = 1'b0;
    in_step_passes = 0;
    for (int k = 0; k < SAMPLE_RD_LATENCY; k++) begin
      response_pipe[k].valid = 1'b0;
    end

    apply_reset();
    @(negedge clk);

    // Random rates, random consumer and per-channel resets
    resets_enabled = 1'b1;
    repeat (RANDOM_CYCLES) run_cycle(1'b1, 1'b0);

    // Every channel backlogged: no resets, an eager consumer, then measure
    resets_enabled = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reset_armed[c] = 1'b0;
      stall_until[c] = 0;
    end
    repeat (BACKLOG_SETTLE) run_cycle(1'b0, 1'b1);
    measuring = 1'b1;
    repeat (BACKLOG_CYCLES) run_cycle(1'b0, 1'b1);
    measuring = 1'b0;

    // Fifteen channels at 5.86 Msym/s whose samples arrive one per cycle in
    // channel order, and the last channel backlogged, which needs a pass
    // every 20.8 cycles at 8 Msym/s. The backlog above is drained first.
    drain_ingress();
    in_step = 1'b1;
    repeat (IN_STEP_SETTLE) run_cycle(1'b0, 1'b0);
    in_step_measuring = 1'b1;
    repeat (IN_STEP_CYCLES) run_cycle(1'b0, 1'b0);
    in_step_measuring = 1'b0;
    in_step = 1'b0;

    // Random traffic again with the fast start off
    restart_due = 1'b1;
    restart_fast_len = '0;
    restart_fast_shift = draw_fast_shift();
    resets_enabled = 1'b1;
    repeat (RANDOM_CYCLES) run_cycle(1'b1, 1'b0);

    // Every channel backlogged without resets past the end of its count
    resets_enabled = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reset_armed[c] = 1'b0;
      stall_until[c] = 0;
    end
    restart_due = 1'b1;
    restart_fast_len = draw_fast_len();
    restart_fast_shift = draw_fast_shift();
    repeat (SATURATE_CYCLES) run_cycle(1'b0, 1'b1);
    saturated_channels = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (taken_since_reset[c] > AGC_COUNT_MAX) begin
        saturated_channels++;
      end
    end

    // Drain
    drain_ingress();
    repeat (DRAIN_CYCLES) run_cycle(1'b0, 1'b0);

    // Everything the model released was produced, and nothing else
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (ingress[c].size() != 0 || int'(t2_count[c]) != expected[c].size()
          || expected[c].size() >= 2 || loop_expected[c].size() != 0) begin
        fail_case($sformatf(
                  "channel %0d after drain: %0d samples left, t2_count %0d, model %0d",
                  c,
                  ingress[c].size(),
                  t2_count[c],
                  expected[c].size()
                  ));
      end
    end

    // Channel state after the drain, agc_count included
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      fe_state_t dut_state;
      fe_state_t model_state;
      dut_state   = u_dut.u_pass.state[c];
      model_state = model[c].state();
      if (dut_state !== model_state) begin
        fail_case($sformatf(
                  "channel %0d state after drain: gain %0d agc_count %0d need %0d, model %0d %0d %0d",
                  c,
                  dut_state.gain,
                  dut_state.agc_count,
                  dut_state.need,
                  model_state.gain,
                  model_state.agc_count,
                  model_state.need
                  ));
      end
    end

    // Service with every channel backlogged
    passes_min  = '1;
    total_pairs = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      total_pairs += pairs_checked[c];
      if (passes[c] < passes_min) begin
        passes_min = passes[c];
      end
    end
    $display("backlog: %0d cycles, passes per channel min %0d, mean interval %0.2f max %0.2f",
             BACKLOG_CYCLES, passes_min, real'(BACKLOG_CYCLES * NUM_CHANNELS) / real'(passes.sum()),
             real'(BACKLOG_CYCLES) / real'(passes_min));
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      // Allow one pass at each end of the window
      if (passes[c] + 2 < BACKLOG_CYCLES / PASS_INTERVAL) begin
        fail_case(
            $sformatf(
            "channel %0d served %0d times in %0d backlogged cycles", c, passes[c], BACKLOG_CYCLES));
      end
    end

    $display("in step: backlogged channel served every %0.2f cycles, limit %0.2f",
             real'(IN_STEP_CYCLES) / real'(in_step_passes), FAST_PASS_CYCLES);
    if (real'(IN_STEP_CYCLES) > FAST_PASS_CYCLES * real'(in_step_passes)) begin
      fail_case($sformatf(
                "backlogged channel served %0d times in %0d cycles among in-step arrivals",
                in_step_passes,
                IN_STEP_CYCLES
                ));
    end

    $display("pairs checked %0d, resets %0d (%0d timed into a pass)", total_pairs, reset_count,
             reset_in_pass);
    $display("samples with no output %0d, with two outputs %0d", zero_output_samples,
             two_output_samples);
    $display("channel-cycles with a full T/2 FIFO %0d", full_fifo_cycles);
    $display(
        "timing-loop write-backs %0d, integ at +%0d %0d -%0d %0d, step_adj at +%0d %0d -%0d %0d",
        loops_checked, TR_INTEG_LIMIT, integ_high, TR_INTEG_LIMIT, integ_low, TR_STEP_LIMIT,
        step_high, TR_STEP_LIMIT, step_low);
    $display("samples under the fast shift %0d, under agc_shift %0d, channels past %0d samples %0d",
             fast_samples, slow_samples, AGC_COUNT_MAX, saturated_channels);
    if (reset_in_pass == 0 || two_output_samples == 0 || zero_output_samples == 0
        || full_fifo_cycles == 0 || fast_samples == 0 || slow_samples == 0
        || saturated_channels == 0 || integ_high == 0 || integ_low == 0 || step_high == 0
        || step_low == 0) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
