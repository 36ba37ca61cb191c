// ============================================================================
// fv_sal_context.sv: formal harness for context ownership
// ============================================================================

module fv_sal_context
  import sal_pkg::*;
#(
    localparam int unsigned LATENCY_W = $clog2(RETIRE_LATENCY + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input chan_ctl_t                   chan_ctl,
    input logic                        pick_request,
    input chan_t                       pick_channel,
    input pick_ctl_t                   pick_ctl,
    input t2_pair_t                    t2_pair,
    input ctx_row_t                    wb_data,
    input chan_state_t                 retire_state,
    input logic        [LATENCY_W-1:0] wb_latency_in
);

  localparam int unsigned SPACING_W = $clog2(SLOT_CYCLES + 1);
  localparam logic [SPACING_W-1:0] SPACING_MIN = SPACING_W'(SLOT_CYCLES);
  localparam int unsigned CTX_DEPTH = NUM_CHANNELS * NUM_ROWS;
  localparam int unsigned ISSUED_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned RETIRE_DELAY = PREFETCH_CYCLES + RETIRE_LATENCY;

  // A row is written back at least one cycle after it was presented, and the
  // last row by the retire cycle of its symbol.
  localparam logic [LATENCY_W-1:0] WB_LATENCY_MIN = LATENCY_W'(1);
  localparam logic [LATENCY_W-1:0] WB_LATENCY_MAX = LATENCY_W'(RETIRE_LATENCY - NUM_ROWS + 1);

  typedef struct packed {
    logic  valid;
    chan_t channel;
    gen_t  gen;
  } slot_record_t;

  pick_t                              pick;
  t2_pop_req_t                        t2_pop;
  slot_t                              slot;
  row_rd_t                            row_rd;
  row_wb_t                            row_wb;
  retire_t                            retire;

  logic         [   NUM_CHANNELS-1:0] pick_onehot;
  logic         [   NUM_CHANNELS-1:0] retire_onehot;
  logic         [   NUM_CHANNELS-1:0] busy;
  logic         [      SPACING_W-1:0] since_pick;
  pick_t        [PREFETCH_CYCLES-1:0] pick_delay;
  slot_record_t [   RETIRE_LATENCY:0] history;
  logic         [      LATENCY_W-1:0] wb_latency;
  pick_t        [   RETIRE_DELAY-1:0] flight;
  logic         [   NUM_CHANNELS-1:0] flight_onehot;
  logic                               flight_unique;
  logic                               flight_spaced;
  logic         [      SPACING_W-1:0] spacing_expected;
  logic         [       ISSUED_W-1:0] awaiting;
  logic                               queue_in_order;
  logic         [          ROW_W-1:0] row_expected;

  // Formal convention: the only initialized flop, so the first cycle is reset
  logic                               started = 1'b0;

  sal_context u_context (
      .clk     (clk),
      .rst_n   (rst_n),
      .chan_ctl(chan_ctl),
      .pick    (pick),
      .pick_ctl(pick_ctl),
      .t2_pop  (t2_pop),
      .t2_pair (t2_pair),
      .slot    (slot),
      .row_rd  (row_rd),
      .row_wb  (row_wb),
      .retire  (retire)
  );

  // ==========================================================================
  // Scheduler
  // ==========================================================================
  always_comb begin
    pick         = '0;
    pick.valid   = pick_request;
    pick.channel = pick_channel;
  end

  assign pick_onehot   = pick.valid ? (NUM_CHANNELS'(1) << pick.channel) : '0;
  assign retire_onehot = retire.valid ? (NUM_CHANNELS'(1) << retire.channel) : '0;

  // In flight from the pick until the end of the retire cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= '0;
    end else begin
      busy <= (busy & ~retire_onehot) | pick_onehot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_pick <= SPACING_MIN;
    end else if (pick.valid) begin
      since_pick <= SPACING_W'(1);
    end else if (since_pick < SPACING_MIN) begin
      since_pick <= since_pick + SPACING_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_delay <= '0;
    end else begin
      pick_delay <= {pick_delay[PREFETCH_CYCLES-2:0], pick};
    end
  end

  // ==========================================================================
  // Engine and carrier
  // ==========================================================================
  // Both replay the slot headers they were given. Row r is written back a
  // fixed wb_latency cycles after it was presented in slot cycle r, and the
  // symbol retires RETIRE_LATENCY cycles after its slot.
  always_comb begin
    history[0]         = '0;
    history[0].valid   = slot.valid;
    history[0].channel = slot.channel;
    history[0].gen     = slot.ctl.gen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history[RETIRE_LATENCY:1] <= '0;
    end else begin
      history[RETIRE_LATENCY:1] <= history[RETIRE_LATENCY-1:0];
    end
  end

  // Loaded in reset and held, so every slot sees the same latency
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_latency <= wb_latency_in;
    end
  end

  always_comb begin
    row_wb      = '0;
    row_wb.data = wb_data;
    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      if (history[wb_latency+LATENCY_W'(row)].valid) begin
        row_wb.valid   = 1'b1;
        row_wb.channel = history[wb_latency+LATENCY_W'(row)].channel;
        row_wb.row     = ROW_W'(row);
      end
    end
  end

  always_comb begin
    retire         = '0;
    retire.valid   = history[RETIRE_LATENCY].valid;
    retire.channel = history[RETIRE_LATENCY].channel;
    retire.gen     = history[RETIRE_LATENCY].gen;
    retire.state   = retire_state;
  end

  // ==========================================================================
  // Input constraints
  // ==========================================================================
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  reset_first :
  assume property (@(posedge clk) started || !rst_n);

  pick_legal :
  assume property (@(posedge clk)
      !pick.valid || (since_pick >= SPACING_MIN && !busy[pick.channel]));

  latency_in_range :
  assume property (@(posedge clk) wb_latency >= WB_LATENCY_MIN && wb_latency <= WB_LATENCY_MAX);

  // ==========================================================================
  // Harness checks
  // ==========================================================================
  slot_follows_pick :
  assert property (@(posedge clk) !rst_n || slot.valid == pick_delay[PREFETCH_CYCLES-1].valid);

  slot_channel_from_pick :
  assert property (@(posedge clk)
      !rst_n || !slot.valid || slot.channel == pick_delay[PREFETCH_CYCLES-1].channel);

  ram_write_in_owned_rows :
  assert property (@(posedge clk)
      !rst_n || !u_context.u_context_ram.wr_en
      || (u_context.u_context_ram.wr_addr < CTX_DEPTH
      && busy[u_context.u_context_ram.wr_addr / NUM_ROWS]));

  // ==========================================================================
  // Induction invariants
  // ==========================================================================
  // Every pick of the last RETIRE_DELAY cycles by age, its channel in flight
  // and unique, picks a slot apart, and the issue queue holding the slots
  // whose last row is still to be written back, oldest first.
  always_comb begin
    for (int unsigned age = 0; age < RETIRE_DELAY; age++) begin
      if (age < PREFETCH_CYCLES - 1) begin
        flight[age] = pick_delay[age];
      end else begin
        flight[age]         = '0;
        flight[age].valid   = history[age-PREFETCH_CYCLES+1].valid;
        flight[age].channel = history[age-PREFETCH_CYCLES+1].channel;
      end
    end
  end

  always_comb begin
    flight_onehot = '0;
    flight_unique = 1'b1;
    flight_spaced = 1'b1;
    for (int unsigned age = 0; age < RETIRE_DELAY; age++) begin
      if (flight[age].valid) begin
        flight_unique = flight_unique && !flight_onehot[flight[age].channel];
        flight_onehot[flight[age].channel] = 1'b1;
        for (int unsigned gap = 1; gap < SLOT_CYCLES; gap++) begin
          if (age + gap < RETIRE_DELAY && flight[age+gap].valid) begin
            flight_spaced = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    awaiting       = '0;
    queue_in_order = 1'b1;
    for (int age = RETIRE_LATENCY; age >= 1; age--) begin
      if (history[age].valid && age <= int'(wb_latency) + NUM_ROWS - 1) begin
        queue_in_order = queue_in_order && (history[age].channel
            == u_context.issued_channel[u_context.issued_head+CH_W'(awaiting)]);
        awaiting = awaiting + ISSUED_W'(1);
      end
    end
  end

  always_comb begin
    row_expected = '0;
    for (int unsigned row = 1; row < NUM_ROWS; row++) begin
      if (history[wb_latency+LATENCY_W'(row)].valid) begin
        row_expected = ROW_W'(row);
      end
    end
  end

  assign spacing_expected = pick_delay[0].valid ? SPACING_W'(1)
      : pick_delay[1].valid ? SPACING_W'(2) : SPACING_MIN;

  busy_matches_flight :
  assert property (@(posedge clk) !rst_n || busy == flight_onehot);

  flight_channels_unique :
  assert property (@(posedge clk) !rst_n || flight_unique);

  picks_spaced :
  assert property (@(posedge clk) !rst_n || (flight_spaced && since_pick == spacing_expected));

  owned_matches_busy :
  assert property (@(posedge clk) !rst_n || u_context.owned == busy);

  queue_count :
  assert property (@(posedge clk) !rst_n || u_context.issued_count == awaiting);

  queue_pointers :
  assert property (@(posedge clk)
      !rst_n || u_context.issued_tail == u_context.issued_head + CH_W'(u_context.issued_count));

  queue_order :
  assert property (@(posedge clk) !rst_n || queue_in_order);

  queue_row :
  assert property (@(posedge clk) !rst_n || u_context.wb_row_expected == row_expected);

  // ==========================================================================
  // Reachability
  // ==========================================================================
  last_row_at_retire :
  cover property (@(posedge clk)
      rst_n && wb_latency == WB_LATENCY_MAX && row_wb.valid && retire.valid);

  state_written :
  cover property (@(posedge clk) rst_n && u_context.state_write);

  all_in_flight :
  cover property (@(posedge clk) rst_n && &busy);

endmodule
