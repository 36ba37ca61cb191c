// ============================================================================
// sal_scheduler.sv: slot phase, rate credits and channel pick
// ============================================================================

module sal_scheduler
  import sal_pkg::*;
#(
    parameter type pick_t   = sal_pkg::pick_t,
    parameter type retire_t = sal_pkg::retire_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Every unit takes the whole structs, and only the rates and the active
    // and reset flags are read here
    // verilator lint_off UNUSEDSIGNAL
    input  sal_cfg_t                                     cfg,
    input  chan_ctl_t                                    chan_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count,
    input  logic      [NUM_CHANNELS-1:0]                 out_credit,
    // Only the valid flag and channel of a retire are read
    // verilator lint_off UNUSEDSIGNAL
    input  retire_t                                      retire,
    // verilator lint_on UNUSEDSIGNAL
    output pick_t                                        pick,
    output logic      [NUM_CHANNELS-1:0]                 in_flight
);

  localparam int unsigned SLOT_PHASE_W = $clog2(SLOT_CYCLES);
  localparam logic [SLOT_PHASE_W-1:0] PHASE_PICK = SLOT_PHASE_W'(0);
  localparam logic [SLOT_PHASE_W-1:0] PHASE_EVALUATE = SLOT_PHASE_W'(SLOT_CYCLES - 1);
  localparam int unsigned INCREMENT_W = RATE_W + 1;
  localparam int unsigned CREDIT_SUM_W = CREDIT_W + 1;
  localparam logic [T2_COUNT_W-1:0] T2_PER_SYMBOL = T2_COUNT_W'(2);
  localparam logic [T2_COUNT_W-1:0] T2_FULL = T2_COUNT_W'(T2_FIFO_DEPTH);

  logic [SLOT_PHASE_W-1:0] phase;
  logic evaluate;

  logic [NUM_CHANNELS-1:0][CREDIT_W-1:0] credit;
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] retire_onehot;

  logic [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] passed;
  logic [NUM_CHANNELS-1:0] blocked;
  logic [NUM_CHANNELS-1:0] open_request;
  logic [NUM_CHANNELS-1:0] backlogged;
  logic [NUM_CHANNELS-1:0] request;

  logic grant_valid;
  logic [CH_W-1:0] grant_index;
  logic [NUM_CHANNELS-1:0] grant_onehot;
  logic [NUM_CHANNELS-1:0] charge;

  logic pick_valid;
  logic [CH_W-1:0] pick_channel;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE_PICK;
    end else if (phase == PHASE_EVALUATE) begin
      phase <= PHASE_PICK;
    end else begin
      phase <= phase + SLOT_PHASE_W'(1);
    end
  end

  assign evaluate = (phase == PHASE_EVALUATE);

  // ==========================================================================
  // Eligibility
  // ==========================================================================
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_eligible
    assign eligible[c] = chan_ctl.active[c]
        && !chan_ctl.chan_reset[c]
        && (t2_count[c] >= T2_PER_SYMBOL)
        && out_credit[c]
        && !in_flight[c]
        && (credit[c] >= CREDIT_ONE);

    assign retire_onehot[c] = retire.valid && (retire.channel == CH_W'(c));
  end

  // ==========================================================================
  // Backlog priority
  // ==========================================================================
  // A full T/2 FIFO means the channel's samples are waiting on the engine, so
  // such a channel goes ahead of the others. Plain round robin lets a fast
  // channel fall behind when slower channels become eligible in step, because
  // each of them then takes its turn between two picks of the fast one.
  // Bit d of passed[c] is set once d has been charged while c stayed eligible,
  // and d then waits behind c, so no channel is passed twice by another.
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_passed
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed[c] <= '0;
      end else if (!eligible[c] || charge[c]) begin
        passed[c] <= '0;
      end else begin
        passed[c] <= passed[c] | charge;
      end
    end

    assign backlogged[c] = (t2_count[c] == T2_FULL);
  end

  always_comb begin
    blocked = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (eligible[c]) begin
        blocked = blocked | passed[c];
      end
    end
  end

  assign open_request = eligible & ~blocked;
  assign request = (|(open_request & backlogged)) ? (open_request & backlogged) : open_request;

  // ==========================================================================
  // Round-robin choice
  // ==========================================================================
  sal_rr_arbiter #(
      .N(NUM_CHANNELS)
  ) u_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (request),
      .advance     (evaluate && grant_valid),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  assign charge = evaluate ? grant_onehot : '0;

  // ==========================================================================
  // Pick and in-flight flags
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid   <= 1'b0;
      pick_channel <= '0;
      in_flight    <= '0;
    end else begin
      pick_valid   <= evaluate && grant_valid;
      pick_channel <= grant_index;
      in_flight    <= (in_flight & ~retire_onehot) | charge;
    end
  end

  always_comb begin
    pick         = '0;
    pick.valid   = pick_valid;
    pick.channel = pick_channel;
  end

  // ==========================================================================
  // Rate credits
  // ==========================================================================
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_credit
    logic [ INCREMENT_W-1:0] increment;
    logic [CREDIT_SUM_W-1:0] grown;
    logic [    CREDIT_W-1:0] capped;

    // The margin of 5/32 serves the front end at its step limit
    assign increment = INCREMENT_W'(cfg.chan[c].rate) + INCREMENT_W'(cfg.chan[c].rate >> 3) +
        INCREMENT_W'(cfg.chan[c].rate >> 5);
    assign grown = CREDIT_SUM_W'(credit[c]) + CREDIT_SUM_W'(increment);
    assign capped = (grown > CREDIT_SUM_W'(CREDIT_BURST)) ? CREDIT_BURST : grown[CREDIT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        credit[c] <= '0;
      end else if (!chan_ctl.active[c] || chan_ctl.chan_reset[c]) begin
        credit[c] <= '0;
      end else if (charge[c]) begin
        credit[c] <= capped - CREDIT_ONE;
      end else begin
        credit[c] <= capped;
      end
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The helpers are needed by both the simulation assertions and the formal
  // properties, and read_slang defines SYNTHESIS in formal runs as well.
`ifdef FORMAL
  `define SAL_SCHEDULER_CHECKS
`elsif SYNTHESIS
`else
  `define SAL_SCHEDULER_CHECKS
`endif

`ifdef SAL_SCHEDULER_CHECKS
  localparam int unsigned WAIT_W = $clog2(ISSUE_WAIT_MAX + 1) + 1;
  localparam logic [WAIT_W-1:0] WAIT_LIMIT = WAIT_W'(ISSUE_WAIT_MAX - PREFETCH_CYCLES - SLOT_CYCLES);
  localparam int unsigned SPACING_W = $clog2(SLOT_CYCLES + 1);
  localparam logic [SPACING_W-1:0] SPACING_MIN = SPACING_W'(SLOT_CYCLES);

  logic [NUM_CHANNELS-1:0][WAIT_W-1:0] wait_count;
  logic [NUM_CHANNELS-1:0] wait_ok;
  logic [NUM_CHANNELS-1:0] outstanding;
  logic [NUM_CHANNELS-1:0] pick_onehot;
  logic [SPACING_W-1:0] since_pick;

  assign pick_onehot = pick.valid ? (NUM_CHANNELS'(1) << pick.channel) : '0;

  // Cycles of continuous eligibility without a pick, saturating
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_count[c] <= '0;
      end else if (!eligible[c] || charge[c]) begin
        wait_count[c] <= '0;
      end else if (wait_count[c] != '1) begin
        wait_count[c] <= wait_count[c] + WAIT_W'(1);
      end
    end

    assign wait_ok[c] = !eligible[c] || (wait_count[c] <= WAIT_LIMIT);
  end

  // Symbols between the pick output and retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= (outstanding & ~retire_onehot) | pick_onehot;
    end
  end

  // Cycles since the last pick, saturating at one slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pick <= SPACING_MIN;
    end else if (pick.valid) begin
      since_pick <= SPACING_W'(1);
    end else if (since_pick < SPACING_MIN) begin
      since_pick <= since_pick + SPACING_W'(1);
    end
  end
`endif

`ifndef SYNTHESIS
  phase_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) phase <= PHASE_EVALUATE);

  pick_in_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> phase == PHASE_PICK);

  one_pick_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> since_pick >= SPACING_MIN);

  pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> !outstanding[pick.channel]);

  eligible_is_granted :
  assert property (@(posedge clk) disable iff (!rst_n) |eligible |-> grant_valid);

  pick_was_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) evaluate && grant_valid |-> eligible[grant_index]);

  in_flight_tracks_picks :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight == (outstanding | pick_onehot));

  retire_was_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) retire.valid |-> in_flight[retire.channel]);

  issue_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &wait_ok);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_credit_check
    credit_within_burst :
    assert property (@(posedge clk) disable iff (!rst_n) credit[c] <= CREDIT_BURST);
  end
`endif

`ifdef FORMAL
  pick_in_phase_zero_f :
  assert property (@(posedge clk) !rst_n || !pick.valid || phase == PHASE_PICK);

  one_pick_per_slot_f :
  assert property (@(posedge clk) !rst_n || !pick.valid || since_pick >= SPACING_MIN);

  pick_not_in_flight_f :
  assert property (@(posedge clk) !rst_n || !pick.valid || !outstanding[pick.channel]);

  in_flight_tracks_picks_f :
  assert property (@(posedge clk) !rst_n || in_flight == (outstanding | pick_onehot));

  issue_wait_bound_f :
  assert property (@(posedge clk) !rst_n || &wait_ok);
`endif

`ifdef SAL_SCHEDULER_CHECKS
  `undef SAL_SCHEDULER_CHECKS
`endif

endmodule
