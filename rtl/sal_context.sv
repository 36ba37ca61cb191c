// ============================================================================
// sal_context.sv: context RAM, state array and slot prefetch
// ============================================================================

module sal_context
  import sal_pkg::*;
#(
    parameter type pick_t     = sal_pkg::pick_t,
    parameter type pick_ctl_t = sal_pkg::pick_ctl_t,
    parameter type pop_t      = sal_pkg::t2_pop_req_t,
    parameter type pair_t     = sal_pkg::t2_pair_t,
    parameter type slot_t     = sal_pkg::slot_t,
    parameter type row_rd_t   = sal_pkg::row_rd_t,
    parameter type row_wb_t   = sal_pkg::row_wb_t,
    parameter type retire_t   = sal_pkg::retire_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the generations and resets of the control struct are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  chan_ctl_t                    chan_ctl,
    // verilator lint_on UNUSEDSIGNAL
    input  pick_t                        pick,
    input  pick_ctl_t                    pick_ctl,
    output pop_t                         t2_pop,
    input  pair_t                        t2_pair,
    output slot_t                        slot,
    output row_rd_t                      row_rd,
    input  row_wb_t                      row_wb,
    // Only the channel, generation and state of a retire are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  retire_t                      retire,
    // verilator lint_on UNUSEDSIGNAL
    output epoch_t    [NUM_CHANNELS-1:0] search_epoch
);

  localparam int unsigned CTX_DEPTH = NUM_CHANNELS * NUM_ROWS;
  localparam int unsigned CTX_ADDR_W = $clog2(CTX_DEPTH);
  localparam int unsigned CTX_ROW_W = $bits(ctx_row_t);
  localparam int unsigned LANE_W = $clog2(ROW_TAPS);
  localparam int unsigned REF_ROW_W = TAP_IDX_W - LANE_W;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(NUM_ROWS - 1);

  // Initial channel state of the algorithm, tracking set apart
  localparam chan_state_t STATE_INIT = '{pwr_hist: '1, default: '0};

  // Row read in flight with what its initialization needs
  typedef struct packed {
    logic                 valid;
    logic [ROW_W-1:0]     row;
    init_e                init;
    logic [TAP_IDX_W-1:0] ref_tap;
  } row_stage_t;

  // Row address of a channel's row
  function automatic logic [CTX_ADDR_W-1:0] row_address(input chan_t channel,
                                                        input logic [ROW_W-1:0] row);
    return CTX_ADDR_W'(channel) * CTX_ADDR_W'(NUM_ROWS) + CTX_ADDR_W'(row);
  endfunction

  row_stage_t init_stage;
  row_stage_t ram_stage;
  row_stage_t read_stage;
  row_stage_t read_pending;

  logic [CTX_ADDR_W-1:0] rd_addr;
  logic [CTX_ADDR_W-1:0] next_addr;
  logic [CTX_ROW_W-1:0] rd_data;
  ctx_row_t ram_row;
  ctx_row_t init_row;
  ctx_row_t row_out;
  logic row_out_valid;
  logic [ROW_W-1:0] row_out_row;

  chan_state_t [NUM_CHANNELS-1:0] state_array;
  logic state_write;

  logic header_valid;
  logic header_fresh_valid;
  chan_t header_channel;
  pick_ctl_t header_ctl;
  chan_state_t header_state;
  chan_state_t header_init_state;
  pair_t header_fresh;

  logic slot_valid;
  chan_t slot_channel;
  pick_ctl_t slot_ctl;
  epoch_t slot_epoch;
  chan_state_t slot_state;
  pair_t slot_fresh;

  epoch_t [NUM_CHANNELS-1:0] epoch_q;
  logic header_init;
  epoch_t header_epoch;

  // ==========================================================================
  // T/2 pop
  // ==========================================================================
  always_comb begin
    t2_pop         = '0;
    t2_pop.valid   = pick.valid;
    t2_pop.channel = pick.channel;
  end

  // ==========================================================================
  // Row fetch sequence
  // ==========================================================================
  // Row 0 is read in the pick cycle, rows 1 and 2 in the two cycles after it
  always_comb begin
    read_stage = read_pending;
    rd_addr    = next_addr;
    if (pick.valid) begin
      read_stage.valid   = 1'b1;
      read_stage.row     = '0;
      read_stage.init    = pick_ctl.init;
      read_stage.ref_tap = pick_ctl.cfg.ref_tap;
      rd_addr            = row_address(pick.channel, '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_pending <= '0;
      next_addr <= '0;
    end else begin
      read_pending.valid <= read_stage.valid && (read_stage.row != LAST_ROW);
      read_pending.row <= read_stage.row + ROW_W'(1);
      read_pending.init <= read_stage.init;
      read_pending.ref_tap <= read_stage.ref_tap;
      if (read_stage.valid) begin
        next_addr <= rd_addr + CTX_ADDR_W'(1);
      end
    end
  end

  // ==========================================================================
  // Context RAM
  // ==========================================================================
  sal_ram_1r1w #(
      .DEPTH     (CTX_DEPTH),
      .WIDTH     (CTX_ROW_W),
      .MASK_WIDTH(1)
  ) u_context_ram (
      .clk    (clk),
      .wr_en  (row_wb.valid),
      .wr_addr(row_address(row_wb.channel, row_wb.row)),
      .wr_mask(1'b1),
      .wr_data(row_wb.data),
      .rd_en  (read_stage.valid),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // RAM output register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_stage  <= '0;
      init_stage <= '0;
    end else begin
      ram_stage  <= read_stage;
      init_stage <= ram_stage;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_stage.valid) begin
      ram_row <= ctx_row_t'(rd_data);
    end
  end

  // ==========================================================================
  // Initial row substitution
  // ==========================================================================
  always_comb begin
    init_row = ram_row;
    if (init_stage.init == INIT_FULL || init_stage.init == INIT_REACQ) begin
      init_row.taps = '0;
      if (init_stage.ref_tap[TAP_IDX_W-1:LANE_W] == REF_ROW_W'(init_stage.row)) begin
        init_row.taps[init_stage.ref_tap[LANE_W-1:0]].i = TAP_ONE;
      end
    end
    if (init_stage.init == INIT_FULL) begin
      init_row.delay = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_out_valid <= 1'b0;
      row_out_row   <= '0;
    end else begin
      row_out_valid <= init_stage.valid;
      row_out_row   <= init_stage.row;
    end
  end

  always_ff @(posedge clk) begin
    if (init_stage.valid) begin
      row_out <= init_row;
    end
  end

  always_comb begin
    row_rd       = '0;
    row_rd.valid = row_out_valid;
    row_rd.row   = row_out_row;
    row_rd.data  = row_out;
  end

  // ==========================================================================
  // State array
  // ==========================================================================
  // Entries are not reset because the first pick after an enable or a reset
  // substitutes the whole entry.
  assign state_write = retire_is_live(retire.valid, retire.channel, retire.gen, chan_ctl);

  always_ff @(posedge clk) begin
    if (state_write) begin
      state_array[retire.channel] <= retire.state;
    end
  end

  // ==========================================================================
  // Slot header
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_valid       <= 1'b0;
      header_fresh_valid <= 1'b0;
      slot_valid         <= 1'b0;
    end else begin
      header_valid       <= pick.valid;
      header_fresh_valid <= header_valid;
      slot_valid         <= header_fresh_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick.valid) begin
      header_channel <= pick.channel;
      header_ctl     <= pick_ctl;
      header_state   <= state_array[pick.channel];
    end
  end

  always_ff @(posedge clk) begin
    if (header_valid) begin
      header_fresh <= t2_pair;
    end
  end

  // A TRK channel tracks from its first symbol
  always_comb begin
    header_init_state          = STATE_INIT;
    header_init_state.tracking = header_ctl.cfg.loop_mode == LOOP_TRK;
  end

  assign header_init = header_ctl.init == INIT_FULL || header_ctl.init == INIT_REACQ;

  always_ff @(posedge clk) begin
    if (header_fresh_valid) begin
      slot_channel <= header_channel;
      slot_ctl     <= header_ctl;
      slot_epoch   <= header_epoch;
      slot_fresh   <= header_fresh;
      if (header_init) begin
        slot_state <= header_init_state;
      end else begin
        slot_state <= header_state;
      end
    end
  end

  always_comb begin
    slot         = '0;
    slot.valid   = slot_valid;
    slot.channel = slot_channel;
    slot.ctl     = slot_ctl;
    slot.epoch   = slot_epoch;
    slot.state   = slot_state;
    slot.fresh   = slot_fresh;
  end

  // ==========================================================================
  // Search epoch
  // ==========================================================================
  // The epoch steps as the initializing slot is loaded, so the slot and
  // search_epoch show the new value from the same cycle. The channel is owned
  // from its pick, so nothing else of it is in flight.
  assign header_epoch = epoch_q[header_channel] + epoch_t'(header_init);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else if (header_fresh_valid && header_init) begin
      epoch_q[header_channel] <= header_epoch;
    end
  end

  assign search_epoch = epoch_q;

  // ==========================================================================
  // Checks
  // ==========================================================================
  // The helpers are needed by both the simulation assertions and the formal
  // properties, and read_slang defines SYNTHESIS in formal runs as well.
`ifdef FORMAL
  `define SAL_CONTEXT_CHECKS
`elsif SYNTHESIS
`else
  `define SAL_CONTEXT_CHECKS
`endif

`ifdef SAL_CONTEXT_CHECKS
  localparam int unsigned ISSUED_W = $clog2(NUM_CHANNELS + 1);
  localparam int unsigned SPACING_W = $clog2(SLOT_CYCLES + 1);
  localparam logic [SPACING_W-1:0] SPACING_MIN = SPACING_W'(SLOT_CYCLES);

  logic [NUM_CHANNELS-1:0] owned;
  logic [NUM_CHANNELS-1:0] pick_onehot;
  logic [NUM_CHANNELS-1:0] retire_onehot;
  logic [SPACING_W-1:0] since_pick;

  // Slots whose rows are still to be written back, in issue order
  chan_t [NUM_CHANNELS-1:0] issued_channel;
  logic [CH_W-1:0] issued_head;
  logic [CH_W-1:0] issued_tail;
  logic [ISSUED_W-1:0] issued_count;
  logic [ROW_W-1:0] wb_row_expected;
  logic issued_push;
  logic issued_pop;
  logic wb_matches_slot;

  assign pick_onehot   = pick.valid ? (NUM_CHANNELS'(1) << pick.channel) : '0;
  assign retire_onehot = retire.valid ? (NUM_CHANNELS'(1) << retire.channel) : '0;

  // Channels owned by a symbol from its pick to its retire
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owned <= '0;
    end else begin
      owned <= (owned & ~retire_onehot) | pick_onehot;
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

  assign issued_push = slot.valid;
  assign issued_pop = row_wb.valid && (row_wb.row == LAST_ROW);
  assign wb_matches_slot = (issued_count != '0)
      && (row_wb.channel == issued_channel[issued_head])
      && (row_wb.row == wb_row_expected);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_head     <= '0;
      issued_tail     <= '0;
      issued_count    <= '0;
      wb_row_expected <= '0;
    end else begin
      if (issued_push) begin
        issued_tail <= issued_tail + CH_W'(1);
      end
      if (issued_pop) begin
        issued_head <= issued_head + CH_W'(1);
      end
      issued_count <= issued_count + ISSUED_W'(issued_push) - ISSUED_W'(issued_pop);
      if (row_wb.valid) begin
        wb_row_expected <= (row_wb.row == LAST_ROW) ? '0 : row_wb.row + ROW_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issued_push) begin
      issued_channel[issued_tail] <= slot.channel;
    end
  end

  // Each channel's epoch one cycle back, stepped for the slot of an
  // initializing pick, which is three cycles after that pick
  epoch_t [NUM_CHANNELS-1:0] epoch_expected;
  pick_t [PREFETCH_CYCLES-2:0] init_pick;
  logic epoch_matches;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pick <= '0;
    end else begin
      init_pick[0].valid <= pick.valid
          && (pick_ctl.init == INIT_FULL || pick_ctl.init == INIT_REACQ);
      init_pick[0].channel <= pick.channel;
      for (int unsigned stage = 1; stage < PREFETCH_CYCLES - 1; stage++) begin
        init_pick[stage] <= init_pick[stage-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_expected <= '0;
    end else begin
      epoch_expected <= epoch_q;
      if (init_pick[PREFETCH_CYCLES-2].valid) begin
        epoch_expected[init_pick[PREFETCH_CYCLES-2].channel] <=
            epoch_q[init_pick[PREFETCH_CYCLES-2].channel] + epoch_t'(1);
      end
    end
  end

  assign epoch_matches = epoch_q == epoch_expected;
`endif

`ifndef SYNTHESIS
  picks_one_slot_apart :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> since_pick >= SPACING_MIN);

  pick_not_owned :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> !owned[pick.channel]);

  write_back_owned :
  assert property (@(posedge clk) disable iff (!rst_n) row_wb.valid |-> owned[row_wb.channel]);

  write_back_matches_slot :
  assert property (@(posedge clk) disable iff (!rst_n) row_wb.valid |-> wb_matches_slot);

  retire_owned :
  assert property (@(posedge clk) disable iff (!rst_n) retire.valid |-> owned[retire.channel]);

  state_write_owned :
  assert property (@(posedge clk) disable iff (!rst_n) state_write |-> owned[retire.channel]);

  stale_retire_writes_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire.valid && (retire.gen != chan_ctl.gen[retire.channel]
      || chan_ctl.chan_reset[retire.channel]) |-> !state_write);

  issued_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_push |-> issued_pop || issued_count < ISSUED_W'(NUM_CHANNELS));

  slot_with_row_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |-> row_rd.valid && row_rd.row == '0);

  rows_follow_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |=> row_rd.valid && row_rd.row == ROW_W'(1) ##1 row_rd.valid
      && row_rd.row == ROW_W'(2));

  slot_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) slot.valid |=> !slot.valid);

  slot_three_cycles_after_pick :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> ##3 slot.valid);

  slot_initial_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid && slot.ctl.init != INIT_NONE |-> slot.state.age == '0 && !slot.state.locked
      && &slot.state.pwr_hist && slot.state.tracking == (slot.ctl.cfg.loop_mode == LOOP_TRK)
      && slot.state.cap_sum == '0 && slot.state.cap_word == '0 && !slot.state.seeded
      && slot.state.seed_bin == '0);

  slot_carries_epoch :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot.valid |-> slot.epoch == search_epoch[slot.channel]);

  epoch_advances_at_initializing_pick :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_matches);
`endif

`ifdef FORMAL
  write_back_owned_f :
  assert property (@(posedge clk) !rst_n || !row_wb.valid || owned[row_wb.channel]);

  write_back_matches_slot_f :
  assert property (@(posedge clk) !rst_n || !row_wb.valid || wb_matches_slot);

  state_write_owned_f :
  assert property (@(posedge clk) !rst_n || !state_write || owned[retire.channel]);

  epoch_advances_at_initializing_pick_f :
  assert property (@(posedge clk) !rst_n || epoch_matches);
`endif

`ifdef SAL_CONTEXT_CHECKS
  `undef SAL_CONTEXT_CHECKS
`endif

endmodule
