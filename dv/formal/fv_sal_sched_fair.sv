// ============================================================================
// fv_sal_sched_fair.sv: formal harness for scheduler fairness
// ============================================================================

module fv_sal_sched_fair
  import sal_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input sal_cfg_t                                     cfg,
    input chan_ctl_t                                    chan_ctl,
    input logic      [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count,
    input logic      [NUM_CHANNELS-1:0]                 out_credit,
    input logic                                         retire_valid,
    input chan_t                                        retire_channel
);

  pick_t                      pick;
  logic    [NUM_CHANNELS-1:0] in_flight;
  retire_t                    retire;
  logic    [NUM_CHANNELS-1:0] picked;
  logic    [NUM_CHANNELS-1:0] pick_onehot;
  pick_t   [ SLOT_CYCLES-1:0] pick_history;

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
  // The carrier may retire a picked channel at any cycle after its pick, not
  // only after the fixed latency. At four channels the fixed latency keeps a
  // channel in flight for longer than the others take to be served, which
  // would hide the arbitration order from the property.
  assign pick_onehot = pick.valid ? (NUM_CHANNELS'(1) << pick.channel) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked <= '0;
    end else begin
      picked <= (picked & ~(retire.valid ? (NUM_CHANNELS'(1) << retire.channel) : '0))
          | pick_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_history <= '0;
    end else begin
      pick_history <= {pick_history[SLOT_CYCLES-2:0], pick};
    end
  end

  always_comb begin
    retire         = '0;
    retire.valid   = retire_valid;
    retire.channel = retire_channel;
  end

  // ==========================================================================
  // Input constraints
  // ==========================================================================
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  retire_after_pick :
  assume property (@(posedge clk) !retire_valid || picked[retire_channel]);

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

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The last channel waits while every other channel overtakes it once
  overtaken_by_all :
  cover property (@(posedge clk)
      rst_n && u_scheduler.eligible[NUM_CHANNELS-1]
      && u_scheduler.overtaken[NUM_CHANNELS-1] == {1'b0, {(NUM_CHANNELS - 1) {1'b1}}});

  // A pick retired one slot after it, far ahead of the fixed latency
  early_retire :
  cover property (@(posedge clk)
      rst_n && retire.valid && pick_history[SLOT_CYCLES-1].valid
      && pick_history[SLOT_CYCLES-1].channel == retire.channel);

endmodule
