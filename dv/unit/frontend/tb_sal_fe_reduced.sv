// ============================================================================
// tb_sal_fe_reduced.sv: four-channel front end against the full front end
// ============================================================================

module tb_sal_fe_reduced;

  import sal_pkg::*;

  localparam int unsigned REDUCED_CHANNELS = 4;
  localparam int unsigned RANDOM_CYCLES = 50000;
  localparam int unsigned BACKLOG_FILL = 300;
  localparam int unsigned BACKLOG_CYCLES = 6000;
  localparam int unsigned SATURATE_CYCLES = 70000;
  localparam int unsigned DRAIN_CYCLES = 400;
  localparam int unsigned DRAIN_LIMIT = 2 * BACKLOG_FILL * 2 * FE_PASS_LATENCY_MAX;
  localparam int unsigned WATCHDOG_CYCLES = 2 * RANDOM_CYCLES + BACKLOG_CYCLES + SATURATE_CYCLES
      + DRAIN_LIMIT + DRAIN_CYCLES + 1000;
  localparam int unsigned AGC_COUNT_MAX = (1 << AID_COUNT_W) - 1;
  localparam int unsigned RESET_OFFSET_MAX = 16;
  localparam int unsigned MAX_ERRORS = 10;

  typedef logic [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] count_array_t;
  typedef logic [$clog2(REDUCED_CHANNELS)-1:0] served_t;

  // ==========================================================================
  // Front ends
  // ==========================================================================
  // Both take the same stimulus on the served channels. The full front end
  // sees the other channels disabled, while the reduced one gets random
  // controls, configuration and availability there, which it must ignore.
  logic                            clk;
  logic                            rst_n;
  sal_cfg_t                        full_cfg;
  sal_cfg_t                        reduced_cfg;
  chan_ctl_t                       full_ctl;
  chan_ctl_t                       reduced_ctl;
  logic         [NUM_CHANNELS-1:0] full_avail;
  logic         [NUM_CHANNELS-1:0] reduced_avail;
  sample_req_t                     full_req;
  sample_req_t                     reduced_req;
  sample_rsp_t                     sample_rsp;
  count_array_t                    full_count;
  count_array_t                    reduced_count;
  t2_pop_req_t                     t2_pop;
  t2_pair_t                        full_pair;
  t2_pair_t                        reduced_pair;

  sal_frontend #(
      .req_t (sample_req_t),
      .rsp_t (sample_rsp_t),
      .pop_t (t2_pop_req_t),
      .pair_t(t2_pair_t)
  ) u_full (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (full_cfg),
      .chan_ctl  (full_ctl),
      .avail     (full_avail),
      .sample_req(full_req),
      .sample_rsp(sample_rsp),
      .t2_count  (full_count),
      .t2_pop    (t2_pop),
      .t2_pair   (full_pair)
  );

  // Port types are left at their defaults, as in the layout flow
  sal_frontend #(
      .NUM_FE_CHANNELS(REDUCED_CHANNELS)
  ) u_reduced (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (reduced_cfg),
      .chan_ctl  (reduced_ctl),
      .avail     (reduced_avail),
      .sample_req(reduced_req),
      .sample_rsp(sample_rsp),
      .t2_count  (reduced_count),
      .t2_pop    (t2_pop),
      .t2_pair   (reduced_pair)
  );

  // ==========================================================================
  // Clock, watchdog and reset
  // ==========================================================================
  `include "sal_unit_clock.svh"

  // ==========================================================================
  // Channel sources and ingress stand-in
  // ==========================================================================
  localparam int unsigned SOURCE_CHANNELS = REDUCED_CHANNELS;

  `include "sal_unit_samples.svh"

  typedef struct {
    logic    valid;
    sample_t sample;
  } response_t;

  sample_t                            ingress            [ REDUCED_CHANNELS] [$];
  response_t                          response_pipe      [SAMPLE_RD_LATENCY];
  logic        [REDUCED_CHANNELS-1:0] avail_next;
  logic                               pair_due;

  // Source shape per channel
  int unsigned                        arrival_permille   [ REDUCED_CHANNELS];
  int unsigned                        stall_until        [ REDUCED_CHANNELS];

  // Reset plan
  int unsigned                        reset_at           [ REDUCED_CHANNELS];
  bit                                 reset_armed        [ REDUCED_CHANNELS];
  bit                                 resets_enabled;
  bit                                 restart_due;
  logic        [     AID_COUNT_W-1:0] restart_fast_len;
  logic        [                 4:0] restart_fast_shift;

  // Statistics
  int unsigned                        errors;
  int unsigned                        outputs_compared;
  int unsigned                        counts_compared;
  int unsigned                        requests_compared;
  int unsigned                        reset_count;
  int unsigned                        reset_in_pass;
  int unsigned                        full_fifo_cycles;
  int unsigned                        inactive_cycles;
  int unsigned                        taken_since_reset  [ REDUCED_CHANNELS];
  int unsigned                        saturated_channels;
  int unsigned                        unserved_resets;
  int unsigned                        integ_limits;
  int unsigned                        step_limits;

  function automatic bit chance(input int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic sal_cfg_t random_cfg();
    sal_cfg_t value;
    value = '0;
    for (int k = 0; k < $bits(sal_cfg_t) / 32 + 1; k++) begin
      value = (value << 32) | sal_cfg_t'($urandom());
    end
    return value;
  endfunction

  // Short fast starts are drawn most often, so that channels leave the fast
  // start between their resets.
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
    full_cfg = random_cfg();
    full_cfg.glb.agc_target = ($urandom_range(1) == 0) ? AGC_TARGET_W'(320000) :
        AGC_TARGET_W'($urandom_range(1 << 23, 1000));
    full_cfg.glb.agc_fast_len = draw_fast_len();
    full_cfg.glb.agc_fast_shift = draw_fast_shift();
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      full_cfg.stat[c].agc_shift =
          5'($urandom_range(4) == 0 ? $urandom_range(31) : $urandom_range(16, 6));
      full_cfg.stat[c].tr_kp =
          5'($urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(14, 4));
      full_cfg.stat[c].tr_ki =
          5'($urandom_range(3) == 0 ? $urandom_range(31) : $urandom_range(24, 10));
      amplitude[c] = real'($urandom_range(20000, 300));
      noise[c] = amplitude[c] * real'($urandom_range(30)) / 100.0;
      levels[c] = 2 * $urandom_range(8, 1);
      arrival_permille[c] = $urandom_range(120, 20);
      symbol_i[c] = random_level(levels[c]);
      symbol_q[c] = random_level(levels[c]);
      on_time_next[c] = 1'b1;
    end
  endtask

  // The reduced front end gets the served fields of the full configuration
  // and random values everywhere else.
  function automatic void drive_reduced_cfg();
    reduced_cfg = random_cfg();
    reduced_cfg.glb = full_cfg.glb;
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      reduced_cfg.chan[c] = full_cfg.chan[c];
      reduced_cfg.stat[c] = full_cfg.stat[c];
    end
  endfunction

  function automatic void fail_case(input string message);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  function automatic void compare_pair();
    if (full_pair !== reduced_pair) begin
      fail_case($sformatf(
                "t2_pair full (%0d,%0d) (%0d,%0d) reduced (%0d,%0d) (%0d,%0d)",
                full_pair.older.i,
                full_pair.older.q,
                full_pair.newer.i,
                full_pair.newer.q,
                reduced_pair.older.i,
                reduced_pair.older.q,
                reduced_pair.newer.i,
                reduced_pair.newer.q
                ));
    end
    outputs_compared += 2;
  endfunction

  function automatic void compare_counts();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ($isunknown(full_count[c]) || full_count[c] !== reduced_count[c]) begin
        fail_case($sformatf(
                  "channel %0d t2_count full %0d reduced %0d", c, full_count[c], reduced_count[c]));
      end
      if (c >= REDUCED_CHANNELS && reduced_count[c] != '0) begin
        fail_case($sformatf("unserved channel %0d t2_count %0d", c, reduced_count[c]));
      end
      if (int'(full_count[c]) == T2_FIFO_DEPTH) begin
        full_fifo_cycles++;
      end
      counts_compared++;
    end
  endfunction

  function automatic void compare_requests();
    if ($isunknown(full_req.valid) || full_req.valid !== reduced_req.valid) begin
      fail_case($sformatf("sample_req.valid full %b reduced %b", full_req.valid, reduced_req.valid
                ));
      return;
    end
    if (full_req.valid) begin
      if (full_req.channel !== reduced_req.channel) begin
        fail_case($sformatf(
                  "sample_req.channel full %0d reduced %0d", full_req.channel, reduced_req.channel
                  ));
      end
      requests_compared++;
    end
  endfunction

  // Timing-loop write-backs at a limit, on the full front end
  function automatic void count_limits();
    longint integ;
    longint step_adj;
    if (!(u_full.u_pass.write && u_full.u_pass.has_output && u_full.u_pass.s14_on_time)) begin
      return;
    end
    integ = longint'(u_full.u_pass.s14_integ);
    step_adj = longint'(u_full.u_pass.s14_step_adj);
    integ_limits += (integ == longint'(TR_INTEG_LIMIT) || integ == -longint'(TR_INTEG_LIMIT));
    step_limits += (step_adj == longint'(TR_STEP_LIMIT) || step_adj == -longint'(TR_STEP_LIMIT));
  endfunction

  // ==========================================================================
  // One cycle of the testbench, run in the low clock phase
  // ==========================================================================
  // Registered outputs are compared first, then the inputs of this cycle are
  // driven, then the requests of this cycle are compared and served.
  task automatic run_cycle(input bit arrivals, input bit fill_all);
    int unsigned ready     [$];
    int unsigned channel;
    bit          reset_now;

    // Pair popped in the previous cycle, and every occupancy
    if (pair_due) begin
      compare_pair();
    end
    compare_counts();

    // Served channels: gen advances at the end of the reset cycle
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (full_ctl.chan_reset[c]) begin
        full_ctl.gen[c] = full_ctl.gen[c] + 1'b1;
      end
    end
    full_ctl.chan_reset = '0;
    reset_now = 1'b0;
    channel = 0;
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (reset_armed[c] && reset_at[c] == cycle && !reset_now) begin
        reset_now = 1'b1;
        channel = c;
        reset_armed[c] = 1'b0;
      end
    end
    if (resets_enabled && !reset_now && chance(1)) begin
      reset_now = 1'b1;
      channel   = $urandom_range(REDUCED_CHANNELS - 1);
    end
    if (reset_now) begin
      full_ctl.chan_reset[channel] = 1'b1;
      ingress[channel].delete();
      taken_since_reset[channel] = 0;
      reset_count++;
    end

    // Every served channel reset at once, the only time the global fast start
    // changes
    if (restart_due) begin
      restart_due = 1'b0;
      full_cfg.glb.agc_fast_len = restart_fast_len;
      full_cfg.glb.agc_fast_shift = restart_fast_shift;
      full_ctl.chan_reset[REDUCED_CHANNELS-1:0] = '1;
      for (int c = 0; c < REDUCED_CHANNELS; c++) begin
        reset_armed[c] = 1'b0;
        ingress[c].delete();
        taken_since_reset[c] = 0;
      end
    end

    // A served channel is now and then disabled for a while
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (resets_enabled && chance(full_ctl.active[c] ? 1 : 20)) begin
        full_ctl.active[c] = !full_ctl.active[c];
      end
      if (!resets_enabled) begin
        full_ctl.active[c] = 1'b1;
      end
      if (!full_ctl.active[c]) begin
        inactive_cycles++;
      end
    end

    // Unserved channels: random on the reduced front end only
    drive_reduced_cfg();
    reduced_ctl.active = NUM_CHANNELS'($urandom());
    reduced_ctl.chan_reset = NUM_CHANNELS'($urandom()) & NUM_CHANNELS'($urandom());
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      reduced_ctl.gen[c] = gen_t'($urandom());
    end
    reduced_avail = NUM_CHANNELS'($urandom());
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      reduced_ctl.active[c] = full_ctl.active[c];
      reduced_ctl.chan_reset[c] = full_ctl.chan_reset[c];
      reduced_ctl.gen[c] = full_ctl.gen[c];
    end
    for (int c = REDUCED_CHANNELS; c < NUM_CHANNELS; c++) begin
      if (reduced_ctl.chan_reset[c]) begin
        unserved_resets++;
      end
    end

    // Ingress outputs of this cycle
    full_avail = '0;
    full_avail[REDUCED_CHANNELS-1:0] = avail_next;
    reduced_avail[REDUCED_CHANNELS-1:0] = avail_next;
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
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (full_count[c] >= 2 && stall_until[c] <= cycle && !full_ctl.chan_reset[c]) begin
        ready.push_back(c);
      end
      if (stall_until[c] <= cycle && chance(1) && !fill_all) begin
        stall_until[c] = cycle + $urandom_range(300, 20);
      end
    end
    if (ready.size() != 0 && (fill_all || $urandom_range(99) < 60)) begin
      t2_pop   = '{valid: 1'b1, channel: chan_t'(ready[$urandom_range(ready.size()-1)])};
      pair_due = 1'b1;
    end

    // Arrivals, at most one per cycle like the sample port
    if (arrivals) begin
      channel = $urandom_range(REDUCED_CHANNELS - 1);
      if (chance(arrival_permille[channel]) && !full_ctl.chan_reset[channel]) begin
        ingress[channel].push_back(next_sample(served_t'(channel)));
      end
    end
    if (fill_all) begin
      for (int c = 0; c < REDUCED_CHANNELS; c++) begin
        while (ingress[c].size() < BACKLOG_FILL) begin
          ingress[c].push_back(next_sample(served_t'(c)));
        end
      end
    end

    // Requests of this cycle
    #1;
    compare_requests();
    count_limits();
    if (full_req.valid) begin
      sample_t sample;
      channel = int'(full_req.channel);
      if (channel >= REDUCED_CHANNELS || ingress[channel].size() == 0) begin
        fail_case($sformatf("sample_req for channel %0d without a queued sample", channel));
        sample = '0;
      end else begin
        sample = ingress[channel].pop_front();
        taken_since_reset[channel]++;

        // Reset of this channel at a random offset into the pass just started
        if (resets_enabled && !reset_armed[channel] && $urandom_range(99) < 3) begin
          reset_armed[channel] = 1'b1;
          reset_at[channel] = cycle + $urandom_range(RESET_OFFSET_MAX, 1);
          reset_in_pass++;
        end
      end
      response_pipe[0] = '{valid: 1'b1, sample : sample};
    end

    // Registered availability, driven in the next cycle
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      avail_next[c] = ingress[c].size() != 0;
    end
    @(negedge clk);
  endtask

  // Backlog on every served channel, no resets and an eager consumer
  task automatic backlog(input int unsigned cycles);
    resets_enabled = 1'b0;
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      reset_armed[c] = 1'b0;
      stall_until[c] = 0;
    end
    repeat (cycles) run_cycle(1'b0, 1'b1);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned seed;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    errors = 0;
    outputs_compared = 0;
    counts_compared = 0;
    requests_compared = 0;
    reset_count = 0;
    reset_in_pass = 0;
    full_fifo_cycles = 0;
    inactive_cycles = 0;
    unserved_resets = 0;
    integ_limits = 0;
    step_limits = 0;
    setup_channels();
    full_ctl = '{active: '0, chan_reset: '0, gen: '0};
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      full_ctl.active[c] = 1'b1;
      full_ctl.gen[c] = gen_t'($urandom());
      taken_since_reset[c] = 0;
      reset_armed[c] = 1'b0;
      stall_until[c] = 0;
    end
    reduced_ctl = full_ctl;
    drive_reduced_cfg();
    full_avail = '0;
    reduced_avail = '0;
    avail_next = '0;
    restart_due = 1'b0;
    sample_rsp = '0;
    t2_pop = '0;
    pair_due = 1'b0;
    for (int k = 0; k < SAMPLE_RD_LATENCY; k++) begin
      response_pipe[k].valid = 1'b0;
    end

    apply_reset();
    @(negedge clk);

    // Random rates, random consumer, resets and disabled spells
    resets_enabled = 1'b1;
    repeat (RANDOM_CYCLES) run_cycle(1'b1, 1'b0);
    backlog(BACKLOG_CYCLES);

    // Random traffic again with the fast start off
    restart_due = 1'b1;
    restart_fast_len = '0;
    restart_fast_shift = draw_fast_shift();
    resets_enabled = 1'b1;
    repeat (RANDOM_CYCLES) run_cycle(1'b1, 1'b0);

    // Backlog past the end of the AGC sample count
    restart_due = 1'b1;
    restart_fast_len = draw_fast_len();
    restart_fast_shift = draw_fast_shift();
    backlog(SATURATE_CYCLES);
    saturated_channels = 0;
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (taken_since_reset[c] > AGC_COUNT_MAX) begin
        saturated_channels++;
      end
    end

    // Drain
    for (int unsigned k = 0; k < DRAIN_LIMIT; k++) begin
      bit busy;
      busy = 1'b0;
      for (int c = 0; c < REDUCED_CHANNELS; c++) begin
        busy |= ingress[c].size() != 0;
      end
      if (!busy) begin
        break;
      end
      run_cycle(1'b0, 1'b0);
    end
    repeat (DRAIN_CYCLES) run_cycle(1'b0, 1'b0);

    // Channel state after the drain
    for (int c = 0; c < REDUCED_CHANNELS; c++) begin
      if (u_full.u_pass.state[c] !== u_reduced.u_pass.state[c]) begin
        fail_case($sformatf("channel %0d state after drain differs", c));
      end
    end

    $display("MEASURE compared_t2_outputs %0d compared_t2_counts %0d compared_requests %0d",
             outputs_compared, counts_compared, requests_compared);
    $display("resets %0d (%0d timed into a pass), unserved resets %0d, inactive channel-cycles %0d",
             reset_count, reset_in_pass, unserved_resets, inactive_cycles);
    $display("channel-cycles with a full T/2 FIFO %0d, channels past %0d samples %0d",
             full_fifo_cycles, AGC_COUNT_MAX, saturated_channels);
    $display("timing-loop write-backs at the integrator limit %0d, at the step limit %0d",
             integ_limits, step_limits);
    if (outputs_compared == 0 || reset_in_pass == 0 || unserved_resets == 0
        || inactive_cycles == 0 || full_fifo_cycles == 0 || saturated_channels == 0
        || integ_limits == 0 || step_limits == 0) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
