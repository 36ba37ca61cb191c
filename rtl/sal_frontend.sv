// ============================================================================
// sal_frontend.sv: time-shared AGC and timing recovery front end
// ============================================================================

module sal_frontend
  import sal_pkg::*;
#(
    // A smaller count builds a front end for channels 0 to NUM_FE_CHANNELS - 1
    // alone, for a reduced layout. The ports keep every channel, and the
    // outputs of the others are tied to zero.
    parameter int unsigned NUM_FE_CHANNELS = sal_pkg::NUM_CHANNELS,

    parameter type req_t  = sal_pkg::sample_req_t,
    parameter type rsp_t  = sal_pkg::sample_rsp_t,
    parameter type pop_t  = sal_pkg::t2_pop_req_t,
    parameter type pair_t = sal_pkg::t2_pair_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    // The whole configuration is passed to every unit, and this one needs
    // only the AGC settings and the front-end static fields.
    // verilator lint_off UNUSEDSIGNAL
    input  sal_cfg_t                                     cfg,
    // verilator lint_on UNUSEDSIGNAL
    // A reduced front end leaves the controls of the channels it does not
    // serve unread.
    // verilator lint_off UNUSEDSIGNAL
    input  chan_ctl_t                                    chan_ctl,
    input  logic      [NUM_CHANNELS-1:0]                 avail,
    // verilator lint_on UNUSEDSIGNAL
    output req_t                                         sample_req,
    input  rsp_t                                         sample_rsp,
    output logic      [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count,
    input  pop_t                                         t2_pop,
    output pair_t                                        t2_pair
);

  localparam logic [T2_COUNT_W-1:0] FULL_COUNT = T2_COUNT_W'(T2_FIFO_DEPTH);
  localparam logic [T2_COUNT_W-1:0] PAIR_COUNT = T2_COUNT_W'(2);
  localparam int unsigned SERVED_W = $clog2(NUM_FE_CHANNELS);

  typedef logic [SERVED_W-1:0] served_t;

  if (NUM_FE_CHANNELS < 2 || NUM_FE_CHANNELS > NUM_CHANNELS) begin : g_size_check
    $error("sal_frontend: NUM_FE_CHANNELS %0d outside 2 to %0d", NUM_FE_CHANNELS, NUM_CHANNELS);
  end

  // ==========================================================================
  // Served channels
  // ==========================================================================
  logic [NUM_FE_CHANNELS-1:0]                 served_active;
  logic [NUM_FE_CHANNELS-1:0]                 served_reset;
  gen_t [NUM_FE_CHANNELS-1:0]                 served_gen;
  logic [NUM_FE_CHANNELS-1:0]                 served_avail;
  logic [NUM_FE_CHANNELS-1:0][T2_COUNT_W-1:0] served_count;

  assign served_active = chan_ctl.active[NUM_FE_CHANNELS-1:0];
  assign served_reset  = chan_ctl.chan_reset[NUM_FE_CHANNELS-1:0];
  assign served_gen    = chan_ctl.gen[NUM_FE_CHANNELS-1:0];
  assign served_avail  = avail[NUM_FE_CHANNELS-1:0];

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_count
    if (channel < NUM_FE_CHANNELS) begin : g_served
      assign t2_count[channel] = served_count[channel];
    end else begin : g_unserved
      assign t2_count[channel] = '0;
    end
  end

  // ==========================================================================
  // Pass picker
  // ==========================================================================
  logic    [NUM_FE_CHANNELS-1:0] in_flight;
  logic    [NUM_FE_CHANNELS-1:0] sample_due;
  logic    [NUM_FE_CHANNELS-1:0] fifo_room;
  logic    [NUM_FE_CHANNELS-1:0] eligible;
  logic    [NUM_FE_CHANNELS-1:0] done_last;
  logic    [NUM_FE_CHANNELS-1:0] behind_held;
  logic    [NUM_FE_CHANNELS-1:0] behind;
  logic    [NUM_FE_CHANNELS-1:0] request;
  logic                          grant_valid;
  served_t                       grant_index;
  logic    [NUM_FE_CHANNELS-1:0] grant_onehot;

  always_comb begin
    for (int unsigned channel = 0; channel < NUM_FE_CHANNELS; channel++) begin
      fifo_room[channel] = served_count[channel] < FULL_COUNT;
    end
  end

  assign eligible = served_active & ~served_reset & ~in_flight & fifo_room &
      (~sample_due | served_avail);

  // A channel that can start again as soon as its pass ends has work queued
  // behind the pass, so it goes ahead of channels that have just received a
  // sample. Plain round robin serves channels whose samples arrive in channel
  // order, one per cycle, ahead of a channel behind them, which then gets one
  // pass per arrival round, too few at 8 Msym/s.
  assign behind = eligible & (done_last | behind_held);
  assign request = (|behind) ? behind : eligible;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      behind_held <= '0;
    end else begin
      behind_held <= behind & ~(grant_valid ? grant_onehot : '0);
    end
  end

  sal_rr_arbiter #(
      .N(NUM_FE_CHANNELS)
  ) u_picker (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (request),
      .advance     (grant_valid),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
  );

  // Registered pick, the first cycle of the pass
  logic    pick_valid;
  served_t pick_channel;
  gen_t    pick_gen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid   <= 1'b0;
      pick_channel <= '0;
      pick_gen     <= '0;
    end else begin
      pick_valid   <= grant_valid;
      pick_channel <= grant_index;
      pick_gen     <= served_gen[grant_index];
    end
  end

  // ==========================================================================
  // Pass pipeline and channel state
  // ==========================================================================
  logic                               pass_done;
  served_t                            pass_channel;
  logic                               pass_push;
  t2_t                                pass_data;
  logic    [NUM_FE_CHANNELS-1:0]      done_onehot;
  logic    [NUM_FE_CHANNELS-1:0][4:0] agc_shift;
  logic    [NUM_FE_CHANNELS-1:0][4:0] tr_kp;
  logic    [NUM_FE_CHANNELS-1:0][4:0] tr_ki;

  for (genvar channel = 0; channel < NUM_FE_CHANNELS; channel++) begin : g_static
    assign agc_shift[channel] = cfg.stat[channel].agc_shift;
    assign tr_kp[channel]     = cfg.stat[channel].tr_kp;
    assign tr_ki[channel]     = cfg.stat[channel].tr_ki;
  end

  sal_fe_pass #(
      .NUM_FE_CHANNELS(NUM_FE_CHANNELS)
  ) u_pass (
      .clk           (clk),
      .rst_n         (rst_n),
      .agc_target    (cfg.glb.agc_target),
      .agc_fast_len  (cfg.glb.agc_fast_len),
      .agc_fast_shift(cfg.glb.agc_fast_shift),
      .agc_shift     (agc_shift),
      .tr_kp         (tr_kp),
      .tr_ki         (tr_ki),
      .chan_reset    (served_reset),
      .chan_gen      (served_gen),
      .start         (pick_valid),
      .start_channel (pick_channel),
      .start_gen     (pick_gen),
      .sample        (sample_rsp.sample),
      .sample_due    (sample_due),
      .done          (pass_done),
      .done_channel  (pass_channel),
      .push          (pass_push),
      .push_data     (pass_data)
  );

  // A channel in its reset cycle takes no sample, its pass being stale anyway
  always_comb begin
    sample_req = '0;
    sample_req.valid = pick_valid && sample_due[pick_channel] && !served_reset[pick_channel];
    sample_req.channel = chan_t'(pick_channel);
  end

  assign done_onehot = pass_done ? (NUM_FE_CHANNELS'(1) << pass_channel) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      done_last <= '0;
    end else begin
      in_flight <= (in_flight & ~done_onehot) | (grant_valid ? grant_onehot : '0);
      done_last <= done_onehot;
    end
  end

  // ==========================================================================
  // T/2 FIFOs
  // ==========================================================================
  t2_t     [NUM_FE_CHANNELS-1:0] fifo_older;
  t2_t     [NUM_FE_CHANNELS-1:0] fifo_newer;
  served_t                       pop_index;

  for (genvar channel = 0; channel < NUM_FE_CHANNELS; channel++) begin : g_fifo
    sal_t2_fifo u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (served_reset[channel]),
        .push     (pass_push && pass_channel == served_t'(channel)),
        .push_data(pass_data),
        .pop      (t2_pop.valid && t2_pop.channel == chan_t'(channel)),
        .count    (served_count[channel]),
        .older    (fifo_older[channel]),
        .newer    (fifo_newer[channel])
    );
  end

  // A pop never names an unserved channel, whose count stays at zero, so the
  // pair is read with the low bits of the channel alone.
  assign pop_index = t2_pop.channel[SERVED_W-1:0];

  always_ff @(posedge clk) begin
    if (t2_pop.valid) begin
      t2_pair.older <= fifo_older[pop_index];
      t2_pair.newer <= fifo_newer[pop_index];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  pick_not_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> !in_flight[grant_index]);

  pick_was_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> eligible[grant_index]);

  // With the check below and no pick in flight, every pass of a channel ends
  // exactly FE_PASS_LATENCY_MAX cycles after its pick.
  pass_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid |-> ##FE_PASS_LATENCY_MAX pass_done);

  done_was_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> in_flight[pass_channel]);

  push_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pass_push |-> served_count[pass_channel] < FULL_COUNT);

  pop_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
                   t2_pop.valid |-> t2_count[t2_pop.channel] >= PAIR_COUNT);

  request_only_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid |-> avail[sample_req.channel]);

  response_follows_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid |-> ##SAMPLE_RD_LATENCY sample_rsp.valid);

  response_was_requested :
  assert property (@(posedge clk) disable iff (!rst_n) sample_rsp.valid |-> $past(
      sample_req.valid, SAMPLE_RD_LATENCY
  ));
`endif

endmodule
