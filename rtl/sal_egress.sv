// ============================================================================
// sal_egress.sv: symbol queues, sink credits and output stream
// ============================================================================

module sal_egress
  import sal_pkg::*;
#(
    parameter type retire_t = sal_pkg::retire_t,
    parameter type pick_t   = sal_pkg::pick_t,
    parameter type events_t = sal_pkg::egress_events_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  sal_cfg_t                     cfg,
    input  chan_ctl_t                    chan_ctl,
    input  pick_t                        pick,
    input  retire_t                      retire,
    input  logic      [NUM_CHANNELS-1:0] fill_high,
    output logic      [NUM_CHANNELS-1:0] out_credit,
    output logic                         m_axis_tvalid,
    input  logic                         m_axis_tready,
    output logic      [            31:0] m_axis_tdata,
    output logic                         m_axis_tuser,
    output logic      [        CH_W-1:0] m_axis_tdest,
    input  logic                         credit_valid,
    output logic                         credit_ready,
    input  logic      [        CH_W-1:0] credit_dest,
    input  logic                         credit_clear,
    output logic                         credit_restart,
    output events_t                      events
);

  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TIMER_W = $bits(cfg.glb.block_timeout);
  localparam int unsigned DROP_W = 2;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TIMER_W-1:0] timer_t;
  typedef logic [SINK_CREDIT_W-1:0] sink_credit_t;
  typedef logic [DROP_W-1:0] drop_t;

  localparam count_t QUEUE_FULL = count_t'(QUEUE_DEPTH);
  localparam sink_credit_t SINK_CREDIT_MAX = '1;

  // ==========================================================================
  // State
  // ==========================================================================
  symbol_t      [NUM_CHANNELS-1:0][QUEUE_DEPTH-1:0] queue_entry;
  count_t       [NUM_CHANNELS-1:0]                  queue_count;
  sink_credit_t [NUM_CHANNELS-1:0]                  sink_credit;
  timer_t       [NUM_CHANNELS-1:0]                  block_timer;
  logic         [NUM_CHANNELS-1:0]                  blocked;
  drop_t        [NUM_CHANNELS-1:0]                  drop_count;

  // ==========================================================================
  // Send arbitration
  // ==========================================================================
  logic         [NUM_CHANNELS-1:0]                  send_request;
  logic                                             grant_valid;
  chan_t                                            grant_index;
  logic         [NUM_CHANNELS-1:0]                  grant_onehot;
  logic                                             stage_ready;
  logic                                             send;
  logic         [NUM_CHANNELS-1:0]                  pop;
  symbol_t                                          send_symbol;

  // A channel in its reset cycle is masked, so its queue is emptied without
  // a transfer.
  always_comb begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      send_request[channel] = (queue_count[channel] != '0) && (sink_credit[channel] != '0) &&
          !chan_ctl.chan_reset[channel];
    end
  end

  sal_rr_arbiter #(
      .N(NUM_CHANNELS)
  ) u_send_arbiter (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (send_request),
      .advance     (send),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  assign stage_ready = !m_axis_tvalid || m_axis_tready;
  assign send = stage_ready && grant_valid;
  assign pop = send ? grant_onehot : '0;

  always_comb begin
    send_symbol = '0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      send_symbol = send_symbol |
          (queue_entry[channel][0] & {$bits(symbol_t) {grant_onehot[channel]}});
    end
  end

  // ==========================================================================
  // Queues, block timers and sink credits
  // ==========================================================================
  logic                            retire_live;
  logic         [NUM_CHANNELS-1:0] credit_return;
  logic         [NUM_CHANNELS-1:0] push;
  logic         [NUM_CHANNELS-1:0] write_second;
  count_t       [NUM_CHANNELS-1:0] queue_count_next;
  sink_credit_t [NUM_CHANNELS-1:0] sink_credit_next;
  timer_t       [NUM_CHANNELS-1:0] block_timer_next;
  logic         [NUM_CHANNELS-1:0] blocked_next;
  logic         [NUM_CHANNELS-1:0] out_credit_next;
  drop_t        [NUM_CHANNELS-1:0] drop_count_next;

  assign retire_live = retire_is_live(retire.valid, retire.channel, retire.gen, chan_ctl);

  always_comb begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic             in_reset;
      logic             retiring;
      logic             stalled;
      logic             enter_block;
      logic             leave_block;
      logic             room;
      logic             retire_drop;
      logic [TIMER_W:0] stall_cycles;

      in_reset = chan_ctl.chan_reset[channel];
      retiring = retire_live && (retire.channel == chan_t'(channel));
      credit_return[channel] = credit_valid && credit_ready && (credit_dest == chan_t'(channel));

      // Block timer. A sink may hold tready low until a beat is valid, so a
      // blocked channel leaves once it holds a credit and nothing waits.
      stalled = (queue_count[channel] != '0) && !pop[channel];
      stall_cycles = {1'b0, block_timer[channel]} + 1'b1;
      enter_block = !blocked[channel] && stalled && (stall_cycles >= {1'b0, cfg.glb.block_timeout});
      leave_block = blocked[channel] && (sink_credit[channel] != '0) && stage_ready;

      // Retire into the queue
      room = (queue_count[channel] != QUEUE_FULL) || pop[channel];
      push[channel] = retiring && room && !blocked[channel] && !enter_block;
      retire_drop = retiring && !push[channel];
      write_second[channel] = (queue_count[channel] - count_t'(pop[channel])) != '0;

      queue_count_next[channel] = queue_count[channel] - count_t'(pop[channel]) +
          count_t'(push[channel]);
      block_timer_next[channel] = stalled ? timer_t'(stall_cycles) : '0;
      blocked_next[channel] = blocked[channel] && !leave_block;
      drop_count_next[channel] = drop_t'(retire_drop);

      // Entering the blocked state drops the queued symbols
      if (enter_block) begin
        queue_count_next[channel] = '0;
        block_timer_next[channel] = '0;
        blocked_next[channel] = 1'b1;
        drop_count_next[channel] = drop_t'(queue_count[channel]) + drop_t'(retire_drop);
      end

      if (in_reset) begin
        queue_count_next[channel] = '0;
        block_timer_next[channel] = '0;
        blocked_next[channel] = 1'b0;
        drop_count_next[channel] = '0;
      end

      sink_credit_next[channel] = sink_credit[channel] + sink_credit_t'(credit_return[channel]) -
          sink_credit_t'(pop[channel]);
      if (credit_clear) begin
        sink_credit_next[channel] = '0;
      end

      out_credit_next[channel] = (queue_count_next[channel] != QUEUE_FULL) ||
          blocked_next[channel] || fill_high[channel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
      sink_credit <= '0;
      block_timer <= '0;
      blocked     <= '0;
      out_credit  <= '1;
      drop_count  <= '0;
    end else begin
      queue_count <= queue_count_next;
      sink_credit <= sink_credit_next;
      block_timer <= block_timer_next;
      blocked     <= blocked_next;
      out_credit  <= out_credit_next;
      drop_count  <= drop_count_next;
    end
  end

  // Entries shift towards the head on a pop
  symbol_t [NUM_CHANNELS-1:0][QUEUE_DEPTH-1:0] queue_entry_next;

  always_comb begin
    queue_entry_next = queue_entry;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (pop[channel]) begin
        queue_entry_next[channel][0] = queue_entry[channel][1];
      end
      if (push[channel] && !write_second[channel]) begin
        queue_entry_next[channel][0] = retire.symbol;
      end
      if (push[channel] && write_second[channel]) begin
        queue_entry_next[channel][1] = retire.symbol;
      end
    end
  end

  always_ff @(posedge clk) begin
    queue_entry <= queue_entry_next;
  end

  always_comb begin
    events = '0;
    events.drop = drop_count;
    events.blocked = blocked;
  end

  // ==========================================================================
  // Output stage
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
    end else begin
      m_axis_tvalid <= send || (m_axis_tvalid && !m_axis_tready);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tdata <= '0;
      m_axis_tuser <= 1'b0;
      m_axis_tdest <= '0;
    end else if (send) begin
      m_axis_tdata <= {
        send_symbol.hard_q, send_symbol.hard_i, send_symbol.soft_q, send_symbol.soft_i
      };
      m_axis_tuser <= send_symbol.lock;
      m_axis_tdest <= grant_index;
    end
  end

  // ==========================================================================
  // Credit restart
  // ==========================================================================
  // A beat waiting on m_axis holds the restart, because its place in the sink
  // must be counted as used before the sink grants its free places.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_restart <= 1'b1;
    end else begin
      credit_restart <= credit_clear || (credit_restart && m_axis_tvalid && !m_axis_tready);
    end
  end

  assign credit_ready = !credit_restart;

  // Fields used by other units. The retire record is folded whole, because
  // only its symbol, channel and generation matter here.
  logic unused_inputs;
  assign unused_inputs = ^{cfg.chan, cfg.stat, cfg.glb.agc_target, cfg.glb.lock_var,
                           cfg.glb.unlock_var, cfg.glb.lock_pwr, cfg.glb.unlock_pwr,
                           cfg.glb.plateau_shift, cfg.glb.sat_limit, cfg.glb.acq_timeout,
                           chan_ctl.active, retire};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Pick to retire tracking
  logic [NUM_CHANNELS-1:0] in_flight;
  logic [NUM_CHANNELS-1:0] full_at_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight    <= '0;
      full_at_pick <= '0;
    end else begin
      if (retire.valid) begin
        in_flight[retire.channel] <= 1'b0;
      end
      if (pick.valid) begin
        in_flight[pick.channel]    <= 1'b1;
        full_at_pick[pick.channel] <= (queue_count[pick.channel] == QUEUE_FULL);
      end
    end
  end

  pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pick.valid |-> !in_flight[pick.channel]);

  retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) retire.valid |-> in_flight[retire.channel]);

  stale_retire_queues_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && (retire.gen != chan_ctl.gen[retire.channel]
                   || chan_ctl.chan_reset[retire.channel]) |-> push == '0);

  retire_finds_place :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_live
                   |-> queue_count[retire.channel] != QUEUE_FULL || pop[retire.channel]
                   || blocked[retire.channel] || full_at_pick[retire.channel]);

  output_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ) && $stable(
      m_axis_tdest
  ));

  // Flops start from random values and take their reset value only at a clock
  // edge in reset, so these checks wait for such an edge.
  int unsigned reset_edges;
  bit          reset_seen;

  initial begin
    reset_edges = 0;
    reset_seen  = 1'b0;
  end

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    reset_seen  <= reset_seen || !rst_n;
  end

  tvalid_low_in_reset :
  assert property (@(posedge clk) reset_edges >= 2 |-> !m_axis_tvalid);

  // Restart holds no credits and sends nothing
  credit_ready_low_in_restart :
  assert property (@(posedge clk) reset_seen && credit_restart |-> !credit_ready);

  credits_zero_in_restart :
  assert property (@(posedge clk) reset_seen && credit_restart |-> sink_credit == '0);

  no_pop_in_restart :
  assert property (@(posedge clk) reset_seen && credit_restart |-> pop == '0);

  // Restart sequence
  restart_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n) credit_clear |=> credit_restart);

  restart_held_while_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_restart && m_axis_tvalid && !m_axis_tready |=> credit_restart);

  restart_falls_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   credit_restart && !credit_clear && !(m_axis_tvalid && !m_axis_tready)
                   |=> !credit_restart);

  restart_only_after_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !credit_restart && !credit_clear |=> !credit_restart);

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel_assertions
    no_push_when_full :
    assert property (@(posedge clk) disable iff (!rst_n)
                     push[channel] |-> queue_count[channel] != QUEUE_FULL || pop[channel]);

    count_within_depth :
    assert property (@(posedge clk) disable iff (!rst_n) queue_count[channel] <= QUEUE_FULL);

    sink_credit_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     pop[channel] |-> sink_credit[channel] != '0);

    sink_credit_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     credit_return[channel] && !pop[channel]
                     |-> sink_credit[channel] != SINK_CREDIT_MAX);

    blocked_leaves_with_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     blocked[channel] && sink_credit[channel] != '0 && stage_ready
                     |=> !blocked[channel]);

    blocked_queue_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
                     blocked[channel] |-> queue_count[channel] == '0);
  end
`endif

endmodule
