// ============================================================================
// fv_sal_scheduler.sv: formal harness for the scheduler wait bound
// ============================================================================

module fv_sal_scheduler
  import sal_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input sal_cfg_t                                     cfg,
    input chan_ctl_t                                    chan_ctl,
    input logic      [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count,
    input logic      [NUM_CHANNELS-1:0]                 out_credit
);

  localparam int unsigned RETIRE_DELAY = PREFETCH_CYCLES + RETIRE_LATENCY;

  // A channel that becomes eligible just after an evaluation is passed over
  // at most once by every other channel.
  localparam int unsigned WAIT_WORST = SLOT_CYCLES * NUM_CHANNELS - 1;

  pick_t                      pick;
  logic    [NUM_CHANNELS-1:0] in_flight;
  retire_t                    retire;
  pick_t   [RETIRE_DELAY-1:0] pick_delay;

  // Formal convention: the only initialized flop, so the first cycle is reset
  logic                       started = 1'b0;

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
  // Engine and carrier
  // ==========================================================================
  // Every pick retires exactly PREFETCH_CYCLES + RETIRE_LATENCY cycles later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_delay <= '0;
    end else begin
      pick_delay <= {pick_delay[RETIRE_DELAY-2:0], pick};
    end
  end

  always_comb begin
    retire         = '0;
    retire.valid   = pick_delay[RETIRE_DELAY-1].valid;
    retire.channel = pick_delay[RETIRE_DELAY-1].channel;
  end

  // ==========================================================================
  // Input constraints
  // ==========================================================================
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_legal
    rate_in_range :
    assume property (@(posedge clk) cfg.chan[c].rate >= RATE_MIN && cfg.chan[c].rate <= RATE_MAX);

    t2_count_in_range :
    assume property (@(posedge clk) t2_count[c] <= T2_COUNT_W'(T2_FIFO_DEPTH));
  end

  // ==========================================================================
  // Harness checks
  // ==========================================================================
  retire_in_flight :
  assert property (@(posedge clk) !rst_n || !retire.valid || in_flight[retire.channel]);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_tight
    wait_within_worst :
    assert property (@(posedge clk)
        !rst_n || !u_scheduler.eligible[c] || u_scheduler.wait_count[c] <= WAIT_WORST);
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // From reset the round-robin order makes the last channel wait longest
  all_in_flight :
  cover property (@(posedge clk) rst_n && &in_flight);

  longest_wait :
  cover property (@(posedge clk)
      rst_n && u_scheduler.charge[NUM_CHANNELS-1]
      && u_scheduler.wait_count[NUM_CHANNELS-1] == WAIT_WORST);

  retire_seen :
  cover property (@(posedge clk) rst_n && retire.valid);

endmodule
