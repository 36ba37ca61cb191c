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

  localparam int unsigned INCREMENT_W = RATE_W + 1;
  localparam int unsigned CREDIT_SUM_W = CREDIT_W + 1;
  localparam logic [T2_COUNT_W-1:0] T2_PER_SYMBOL = T2_COUNT_W'(2);

  pick_t                                        pick;
  logic    [NUM_CHANNELS-1:0]                   in_flight;
  retire_t                                      retire;
  logic    [NUM_CHANNELS-1:0]                   picked;
  logic    [NUM_CHANNELS-1:0]                   pick_onehot;
  pick_t   [ SLOT_CYCLES-1:0]                   pick_history;

  logic    [NUM_CHANNELS-1:0][    CREDIT_W-1:0] credit_before_pick;
  logic    [NUM_CHANNELS-1:0][    CREDIT_W-1:0] credit;
  logic    [NUM_CHANNELS-1:0]                   eligible;
  logic    [NUM_CHANNELS-1:0]                   eligible_before;
  logic    [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] overtaken;
  logic    [NUM_CHANNELS-1:0]                   overtake_ok;

  // Formal convention: the only initialized flop, so the first cycle is reset
  logic                                         started = 1'b0;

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
  // Eligibility from the ports
  // ==========================================================================
  // The scheduler charges a credit at the edge that registers its pick, so
  // credit_before_pick grows without the charge and the pick on the port
  // takes one symbol off in that cycle.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_credit
    logic [ INCREMENT_W-1:0] increment;
    logic [CREDIT_SUM_W-1:0] grown;
    logic [    CREDIT_W-1:0] capped;

    assign credit[c] = credit_before_pick[c] - (pick_onehot[c] ? CREDIT_ONE : '0);

    assign increment = INCREMENT_W'(cfg.chan[c].rate) + INCREMENT_W'(cfg.chan[c].rate >> 3) +
        INCREMENT_W'(cfg.chan[c].rate >> 5);
    assign grown = CREDIT_SUM_W'(credit[c]) + CREDIT_SUM_W'(increment);
    assign capped = (grown > CREDIT_SUM_W'(CREDIT_BURST)) ? CREDIT_BURST : grown[CREDIT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit_before_pick[c] <= '0;
      end else if (!chan_ctl.active[c] || chan_ctl.chan_reset[c]) begin
        credit_before_pick[c] <= '0;
      end else begin
        credit_before_pick[c] <= capped;
      end
    end

    assign eligible[c] = chan_ctl.active[c]
        && !chan_ctl.chan_reset[c]
        && (t2_count[c] >= T2_PER_SYMBOL)
        && out_credit[c]
        && !(picked[c] || pick_onehot[c])
        && (credit[c] >= CREDIT_ONE);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eligible_before <= '0;
    end else begin
      eligible_before <= eligible;
    end
  end

  // ==========================================================================
  // Overtake record
  // ==========================================================================
  // The record runs one cycle behind the scheduler, because a choice shows
  // only as the next cycle's pick. Bit d of overtaken[c] is set once d has
  // been picked while c stayed eligible without being picked itself.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_overtake
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overtaken[c] <= '0;
      end else if (!eligible_before[c] || pick_onehot[c]) begin
        overtaken[c] <= '0;
      end else begin
        overtaken[c] <= overtaken[c] | pick_onehot;
      end
    end

    assign overtake_ok[c] = !eligible_before[c] || ((overtaken[c] & pick_onehot) == '0);
  end

  // ==========================================================================
  // Harness checks
  // ==========================================================================
  retire_in_flight :
  assert property (@(posedge clk) !rst_n || !retire.valid || in_flight[retire.channel]);

  in_flight_from_picks :
  assert property (@(posedge clk) !rst_n || in_flight == (picked | pick_onehot));

  // A pick of a channel that was not eligible would also leave the credit
  // model above out of step with the scheduler.
  pick_was_eligible :
  assert property (@(posedge clk) !rst_n || !pick.valid || eligible_before[pick.channel]);

  overtaken_at_most_once :
  assert property (@(posedge clk) !rst_n || &overtake_ok);

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // These tie the harness credits and record to the scheduler's registers,
  // which closes the induction. They are proved like the checks above, and
  // nothing above reads a scheduler register.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_invariant
    credit_matches :
    assert property (@(posedge clk) !rst_n || credit[c] == u_scheduler.credit[c]);

    record_matches :
    assert property (@(posedge clk)
        !rst_n || u_scheduler.passed[c]
        == ((!eligible_before[c] || pick_onehot[c]) ? '0 : (overtaken[c] | pick_onehot)));
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  // The last channel waits while every other channel overtakes it once
  overtaken_by_all :
  cover property (@(posedge clk)
      rst_n && eligible_before[NUM_CHANNELS-1]
      && overtaken[NUM_CHANNELS-1] == {1'b0, {(NUM_CHANNELS - 1) {1'b1}}});

  // A pick retired one slot after it, far ahead of the fixed latency
  early_retire :
  cover property (@(posedge clk)
      rst_n && retire.valid && pick_history[SLOT_CYCLES-1].valid
      && pick_history[SLOT_CYCLES-1].channel == retire.channel);

endmodule
