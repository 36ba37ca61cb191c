// ============================================================================
// tb_sal_egress_restart.sv: egress credit restart against a sink model
// ============================================================================

module tb_sal_egress_restart;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned BLOCK_CLEAR = 2000;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + BLOCK_CLEAR + 2000;
  localparam int unsigned CREDIT_LIMIT = 4;
  localparam int unsigned LONG_CLEAR = 12;
  localparam int unsigned WAIT_CYCLES = 6;
  localparam int unsigned SHORT_TIMEOUT = 16;
  localparam int unsigned SINK_HOLD = 4;

  // ==========================================================================
  // Egress
  // ==========================================================================
  logic                              clk;
  logic                              rst_n;
  sal_cfg_t                          cfg;
  chan_ctl_t                         chan_ctl;
  pick_t                             pick;
  retire_t                           retire;
  logic           [NUM_CHANNELS-1:0] fill_high;
  logic           [NUM_CHANNELS-1:0] out_credit;
  logic                              m_axis_tvalid;
  logic                              m_axis_tready;
  logic           [            31:0] m_axis_tdata;
  logic                              m_axis_tuser;
  logic           [        CH_W-1:0] m_axis_tdest;
  logic                              credit_valid;
  logic                              credit_ready;
  logic           [        CH_W-1:0] credit_dest;
  logic                              credit_clear;
  logic                              credit_restart;
  egress_events_t                    events;

  sal_egress dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .chan_ctl      (chan_ctl),
      .pick          (pick),
      .retire        (retire),
      .fill_high     (fill_high),
      .out_credit    (out_credit),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .credit_valid  (credit_valid),
      .credit_ready  (credit_ready),
      .credit_dest   (credit_dest),
      .credit_clear  (credit_clear),
      .credit_restart(credit_restart),
      .events        (events)
  );

  `include "sal_unit_clock.svh"

  function automatic void fail(input string message);
    $fatal(1, "FAIL: cycle %0d: %s", cycle, message);
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
  // The model follows the sink credit rules of the interface specification,
  // section 3.3, and the block timer of its section 5, one cycle at a time.
  // The state and inputs of a cycle give the outputs of the next.
  symbol_t     queue_model           [NUM_CHANNELS] [$];
  int unsigned credits               [NUM_CHANNELS];
  bit          restart;
  bit          beat_valid;
  int unsigned beats;
  int unsigned restarts;
  int unsigned dropped_credits;
  int unsigned clear_pops;
  int unsigned waiting_restarts;
  int unsigned credits_after_restart;
  bit          restart_fell;

  // Block state
  bit          blocked_model         [NUM_CHANNELS];
  int unsigned block_timer           [NUM_CHANNELS];
  int unsigned drops_model           [NUM_CHANNELS];
  int unsigned drops_seen            [NUM_CHANNELS];

  // Sink that raises tready only for a valid beat
  bit          sink_waits;
  int unsigned sink_hold;
  int unsigned valid_run;

  // Blocked part cases
  int unsigned block_entries;
  int unsigned entries_in_restart;
  int unsigned credit_leaves;
  int unsigned idle_leaves;
  int unsigned ready_leaves;
  int unsigned held_waits;
  int unsigned blocked_resets;
  int unsigned resets_beside_blocked;
  int unsigned resets_beside_timer;
  int unsigned resets_with_beat;
  int unsigned reblocks;
  bit          ever_blocked          [NUM_CHANNELS];
  bit          freed                 [NUM_CHANNELS];
  bit          sent_after_free       [NUM_CHANNELS];
  bit          reset_while_blocked   [NUM_CHANNELS];

  // Reset part cases
  int unsigned release_clears;
  int unsigned refused_second;
  int unsigned accepted_second;

  // A channel in its reset cycle loses its queue without a transfer
  function automatic bit eligible(input chan_t channel);
    return queue_model[channel].size() != 0 && credits[channel] != 0 &&
        !chan_ctl.chan_reset[channel];
  endfunction

  function automatic bit any_eligible();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (eligible(chan_t'(c))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Symbol as tuser and tdata
  function automatic logic [32:0] beat_of(input symbol_t symbol);
    return {symbol.lock, symbol.hard_q, symbol.hard_i, symbol.soft_q, symbol.soft_i};
  endfunction

  // Checks the current cycle, steps the clock and follows the model to the
  // next cycle. Inputs change only between calls.
  task automatic tick();
    bit                 expect_send;
    bit                 expect_valid;
    bit                 expect_restart;
    bit                 accepted;
    bit                 sent_valid;
    bit                 stage_free;
    bit                 live;
    chan_t              sent;
    logic        [32:0] expected_beat;
    int unsigned        threshold;
    bit                 held           [NUM_CHANNELS];
    bit                 leave          [NUM_CHANNELS];
    bit                 expect_credit;

    // Sink waiting for tvalid
    if (sink_waits) begin
      m_axis_tready = m_axis_tvalid && valid_run >= sink_hold;
    end

    if (credit_restart !== restart) begin
      fail($sformatf("credit_restart %b, expected %b", credit_restart, restart));
    end
    if (credit_ready !== !restart) begin
      fail($sformatf("credit_ready %b with credit_restart %b", credit_ready, restart));
    end
    if (m_axis_tvalid !== beat_valid) begin
      fail($sformatf("m_axis_tvalid %b, expected %b", m_axis_tvalid, beat_valid));
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_credit = queue_model[c].size() < QUEUE_DEPTH || blocked_model[c] || fill_high[c];
      if (out_credit[c] !== expect_credit) begin
        fail($sformatf(
             "channel %0d out_credit %b with %0d queued, blocked %b",
             c,
             out_credit[c],
             queue_model[c].size(),
             blocked_model[c]
             ));
      end
      if (events.blocked[c] !== blocked_model[c]) begin
        fail($sformatf(
             "channel %0d events.blocked %b, expected %b (credits %0d, tvalid %b, tready %b)",
             c,
             events.blocked[c],
             blocked_model[c],
             credits[c],
             beat_valid,
             m_axis_tready
             ));
      end
    end

    // A blocked channel leaves with a credit while no beat waits
    stage_free = !beat_valid || m_axis_tready;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      held[c]  = queue_model[c].size() != 0;
      leave[c] = blocked_model[c] && credits[c] != 0 && stage_free && !chan_ctl.chan_reset[c];
      drops_seen[c] += int'(events.drop[c]);
    end

    expect_send = stage_free && any_eligible();
    expect_valid = expect_send || (beat_valid && !m_axis_tready);
    expect_restart = credit_clear || (restart && beat_valid && !m_axis_tready);
    accepted = credit_valid && !restart;

    // Cases reached
    restarts += (credit_clear && !restart) ? 1 : 0;
    dropped_credits += (accepted && credit_clear) ? 1 : 0;
    clear_pops += (expect_send && credit_clear) ? 1 : 0;
    waiting_restarts += (restart && !credit_clear && beat_valid && !m_axis_tready) ? 1 : 0;
    credits_after_restart += (accepted && restart_fell) ? 1 : 0;
    restart_fell = restart && !expect_restart;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      held_waits += (blocked_model[c] && credits[c] != 0 && !stage_free) ? 1 : 0;
      if (chan_ctl.chan_reset[c] && blocked_model[c]) begin
        blocked_resets++;
        resets_with_beat += beat_valid ? 1 : 0;
        for (int unsigned other = 0; other < NUM_CHANNELS; other++) begin
          if (other != c && !chan_ctl.chan_reset[other]) begin
            resets_beside_blocked += blocked_model[other] ? 1 : 0;
            resets_beside_timer += (held[other] && credits[other] == 0) ? 1 : 0;
          end
        end
      end
    end

    @(negedge clk);

    // New beat
    sent_valid = 1'b0;
    sent = '0;
    if (expect_send) begin
      if (m_axis_tvalid !== 1'b1) begin
        fail("no beat sent although a channel holds a symbol and a credit");
      end
      sent_valid = 1'b1;
      sent = m_axis_tdest;
      if (!eligible(sent)) begin
        fail($sformatf("beat of channel %0d, which holds no symbol or no credit", sent));
      end
      expected_beat = beat_of(queue_model[sent][0]);
      if ({m_axis_tuser, m_axis_tdata} !== expected_beat) begin
        fail($sformatf(
             "channel %0d beat %h, expected %h", sent, {m_axis_tuser, m_axis_tdata}, expected_beat
             ));
      end
      void'(queue_model[sent].pop_front());
      beats++;
      if (freed[sent]) begin
        sent_after_free[sent] = 1'b1;
      end
    end

    // Block timers and blocked state
    threshold = (cfg.glb.block_timeout == '0) ? 1 : int'(cfg.glb.block_timeout);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      live = retire.valid && retire.channel == chan_t'(c) && retire.gen == chan_ctl.gen[c] &&
          !chan_ctl.chan_reset[c];
      if (chan_ctl.chan_reset[c]) begin
        if (blocked_model[c]) begin
          freed[c] = 1'b1;
          reset_while_blocked[c] = 1'b1;
        end
        queue_model[c].delete();
        block_timer[c]   = 0;
        blocked_model[c] = 1'b0;
      end else if (blocked_model[c]) begin
        drops_model[c] += live ? 1 : 0;
        if (leave[c]) begin
          blocked_model[c] = 1'b0;
          freed[c] = 1'b1;
          credit_leaves++;
          idle_leaves += beat_valid ? 0 : 1;
          ready_leaves += beat_valid ? 1 : 0;
        end
      end else begin
        if (held[c] && !(sent_valid && sent == chan_t'(c))) begin
          block_timer[c]++;
        end else begin
          block_timer[c] = 0;
        end
        if (block_timer[c] >= threshold) begin
          drops_model[c] += queue_model[c].size() + (live ? 1 : 0);
          queue_model[c].delete();
          block_timer[c]   = 0;
          blocked_model[c] = 1'b1;
          block_entries++;
          entries_in_restart += restart ? 1 : 0;
          reblocks += reset_while_blocked[c] ? 1 : 0;
          ever_blocked[c] = 1'b1;
          freed[c] = 1'b0;
          sent_after_free[c] = 1'b0;
        end else if (live && queue_model[c].size() < QUEUE_DEPTH) begin
          queue_model[c].push_back(retire.symbol);
        end else if (live) begin
          drops_model[c]++;
        end
      end
      if (drops_seen[c] > drops_model[c]) begin
        fail($sformatf(
             "channel %0d events.drop counts %0d drops, expected %0d",
             c,
             drops_seen[c],
             drops_model[c]
             ));
      end
    end

    // Credits
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (credit_clear) begin
        credits[c] = 0;
      end else begin
        credits[c] = credits[c] + ((accepted && credit_dest == chan_t'(c)) ? 1 : 0) -
            ((sent_valid && sent == chan_t'(c)) ? 1 : 0);
      end
    end

    valid_run = (expect_valid && beat_valid && !m_axis_tready) ? valid_run + 1 : 0;
    beat_valid = expect_valid;
    restart = expect_restart;

    // A pick retires in the next cycle
    retire = '0;
    if (pick.valid) begin
      retire.valid   = 1'b1;
      retire.channel = pick.channel;
      retire.gen     = chan_ctl.gen[pick.channel];
      retire.symbol  = symbol_t'({$urandom(), $urandom()});
    end
    pick = '0;
  endtask

  task automatic idle(input int unsigned count);
    repeat (count) tick();
  endtask

  function automatic void start_pick(input chan_t channel);
    if (queue_model[channel].size() >= QUEUE_DEPTH) begin
      fail($sformatf("stimulus overfills channel %0d", channel));
    end
    pick.valid   = 1'b1;
    pick.channel = channel;
  endfunction

  // Queues one symbol of a channel, two cycles from pick to retire
  task automatic queue_symbol(input chan_t channel);
    start_pick(channel);
    tick();
    tick();
  endtask

  task automatic wait_blocked(input chan_t channel);
    for (int unsigned k = 0; !blocked_model[channel]; k++) begin
      if (k > 2 * SHORT_TIMEOUT + 4) begin
        fail($sformatf("stimulus never blocks channel %0d", channel));
      end
      tick();
    end
  endtask

  // Control advances the generation at the end of the reset cycle
  task automatic reset_channel(input chan_t channel);
    chan_ctl.chan_reset[channel] = 1'b1;
    tick();
    chan_ctl.chan_reset[channel] = 1'b0;
    chan_ctl.gen[channel] = chan_ctl.gen[channel] + 1'b1;
  endtask

  function automatic void clear_counts();
    beats = 0;
    restarts = 0;
    dropped_credits = 0;
    clear_pops = 0;
    waiting_restarts = 0;
    credits_after_restart = 0;
    block_entries = 0;
    entries_in_restart = 0;
    credit_leaves = 0;
    idle_leaves = 0;
    ready_leaves = 0;
    held_waits = 0;
    blocked_resets = 0;
    resets_beside_blocked = 0;
    resets_beside_timer = 0;
    resets_with_beat = 0;
    reblocks = 0;
    release_clears = 0;
    refused_second = 0;
    accepted_second = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      ever_blocked[c] = 1'b0;
      freed[c] = 1'b0;
      sent_after_free[c] = 1'b0;
      reset_while_blocked[c] = 1'b0;
    end
  endfunction

  function automatic void reset_model();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      queue_model[c].delete();
      credits[c] = 0;
      blocked_model[c] = 1'b0;
      block_timer[c] = 0;
      drops_model[c] = 0;
      drops_seen[c] = 0;
    end
    restart = 1'b1;
    beat_valid = 1'b0;
    valid_run = 0;
    restart_fell = 1'b0;
  endfunction

  // Drops reported against drops made
  function automatic void check_drops(input string part);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (drops_seen[c] != drops_model[c]) begin
        fail($sformatf(
             "%s: channel %0d events.drop counts %0d drops, expected %0d",
             part,
             c,
             drops_seen[c],
             drops_model[c]
             ));
      end
    end
  endfunction

  task automatic check_reached(input string part);
    $display("%s: beats %0d restarts %0d dropped credits %0d pops in clear %0d", part, beats,
             restarts, dropped_credits, clear_pops);
    $display("%s: waiting restart cycles %0d credits after restart %0d", part, waiting_restarts,
             credits_after_restart);
    if (restarts == 0 || dropped_credits == 0 || clear_pops == 0 || waiting_restarts < WAIT_CYCLES
        || credits_after_restart == 0) begin
      fail($sformatf("%s missed a case", part));
    end
    check_drops(part);
    clear_counts();
  endtask

  task automatic check_reset_reached(input string part);
    $display("%s: clears after release %0d second-cycle credits refused %0d accepted %0d", part,
             release_clears, refused_second, accepted_second);
    if (release_clears == 0 || refused_second == 0 || accepted_second == 0) begin
      fail($sformatf("%s missed a case", part));
    end
    check_drops(part);
    clear_counts();
  endtask

  task automatic check_blocked_reached(input string part);
    $display("%s: entries %0d in restart %0d, leaves %0d idle %0d ready %0d, waits held %0d", part,
             block_entries, entries_in_restart, credit_leaves, idle_leaves, ready_leaves,
             held_waits);
    $display(
        "%s: blocked resets %0d beside blocked %0d beside timer %0d with beat %0d reblocks %0d",
        part, blocked_resets, resets_beside_blocked, resets_beside_timer, resets_with_beat,
        reblocks);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (ever_blocked[c] && (blocked_model[c] || !sent_after_free[c])) begin
        fail($sformatf("%s: channel %0d did not leave its blocked state and send", part, c));
      end
    end
    if (entries_in_restart < 3 || credit_leaves < 4 || idle_leaves == 0 || ready_leaves == 0 ||
        held_waits < SINK_HOLD || blocked_resets < 2 || resets_beside_blocked == 0 ||
        resets_beside_timer == 0 || resets_with_beat == 0 || reblocks == 0) begin
      fail($sformatf("%s missed a case", part));
    end
    check_drops(part);
    clear_counts();
  endtask

  task automatic give_credit(input chan_t channel);
    credit_valid = 1'b1;
    credit_dest  = channel;
    tick();
    credit_valid = 1'b0;
  endtask

  // Resets the egress and offers a credit in the second cycle after the
  // release, with credit_clear high in the first when clear_first is set
  task automatic release_reset(input bit clear_first, input chan_t channel);
    pick = '0;
    retire = '0;
    credit_valid = 1'b0;
    credit_clear = 1'b0;
    chan_ctl.chan_reset = '0;
    m_axis_tready = 1'b1;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (credit_restart !== 1'b1 || credit_ready !== 1'b0 || m_axis_tvalid !== 1'b0) begin
        fail("credit_restart low, credit_ready or m_axis_tvalid high in reset");
      end
    end
    reset_model();
    rst_n = 1'b1;

    // First cycle after the release
    if (credit_restart !== 1'b1 || credit_ready !== 1'b0) begin
      fail($sformatf(
           "first cycle after the release: credit_restart %b credit_ready %b",
           credit_restart,
           credit_ready
           ));
    end
    credit_clear = clear_first;
    release_clears += clear_first ? 1 : 0;
    tick();
    credit_clear = 1'b0;

    // Second cycle, credit offered
    if (credit_restart !== clear_first || credit_ready !== !clear_first) begin
      fail($sformatf(
           "second cycle after the release: credit_restart %b credit_ready %b, expected %b %b",
           credit_restart,
           credit_ready,
           clear_first,
           !clear_first
           ));
    end
    refused_second += restart ? 1 : 0;
    accepted_second += restart ? 0 : 1;
    credit_valid = 1'b1;
    credit_dest  = channel;
    tick();
    credit_valid = 1'b0;

    // Third cycle
    if (credit_restart !== 1'b0 || credit_ready !== 1'b1) begin
      fail($sformatf(
           "third cycle after the release: credit_restart %b credit_ready %b",
           credit_restart,
           credit_ready
           ));
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned seed;
    chan_t       channel;
    bit          want_pick;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cfg = '0;
    cfg.glb.block_timeout = '1;
    sink_waits = 1'b0;
    sink_hold = 0;
    chan_ctl = '0;
    chan_ctl.active = '1;
    pick = '0;
    retire = '0;
    fill_high = '0;
    m_axis_tready = 1'b1;
    credit_valid = 1'b0;
    credit_dest = '0;
    credit_clear = 1'b0;
    clear_counts();

    // Reset restart as before
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (credit_restart !== 1'b1 || credit_ready !== 1'b0 || m_axis_tvalid !== 1'b0) begin
        fail("credit_restart low, credit_ready or m_axis_tvalid high in reset");
      end
    end
    rst_n = 1'b1;
    reset_model();
    idle(2);

    // Restart with no beat waiting
    give_credit(0);
    credit_clear = 1'b1;
    tick();
    credit_clear = 1'b0;
    idle(2);
    queue_symbol(0);
    idle(3);
    give_credit(0);
    idle(2);

    // Restart while a beat waits with tready low
    give_credit(1);
    give_credit(1);
    m_axis_tready = 1'b0;
    queue_symbol(1);
    queue_symbol(1);
    credit_clear = 1'b1;
    tick();
    credit_clear = 1'b0;
    credit_valid = 1'b1;
    credit_dest  = 1;
    idle(WAIT_CYCLES);
    m_axis_tready = 1'b1;
    idle(2);
    credit_valid = 1'b0;
    idle(2);

    // Credit returned in the first clear cycle is dropped, and one returned
    // in the first cycle after the restart falls is accepted. Two queued
    // symbols tell one credit from two.
    queue_symbol(1);
    queue_symbol(1);
    credit_valid = 1'b1;
    credit_dest  = 1;
    credit_clear = 1'b1;
    tick();
    credit_clear = 1'b0;
    idle(2);
    credit_valid = 1'b0;
    idle(4);
    give_credit(1);
    idle(2);

    // Pop in the first clear cycle presents its beat
    give_credit(2);
    pick.valid   = 1'b1;
    pick.channel = 2;
    tick();
    tick();
    credit_clear = 1'b1;
    tick();
    credit_clear = 1'b0;
    idle(3);

    // Clear held for many cycles with credits offered
    give_credit(3);
    m_axis_tready = 1'b0;
    queue_symbol(3);
    queue_symbol(4);
    credit_clear = 1'b1;
    credit_valid = 1'b1;
    credit_dest  = 4;
    idle(LONG_CLEAR);
    credit_clear  = 1'b0;
    m_axis_tready = 1'b1;
    idle(2);
    credit_valid = 1'b0;
    idle(3);

    // Back-to-back restarts, credits offered in the gaps
    queue_symbol(5);
    credit_valid = 1'b1;
    credit_dest  = 5;
    for (int unsigned gap = 0; gap < 4; gap++) begin
      credit_clear = 1'b1;
      tick();
      credit_clear = 1'b0;
      idle(gap);
    end
    credit_valid = 1'b0;
    idle(4);
    check_reached("directed");

    // Random sink
    for (int unsigned k = 0; k < RANDOM_CYCLES; k++) begin
      channel   = chan_t'($urandom_range(NUM_CHANNELS - 1));
      want_pick = $urandom_range(99) < 40;
      if (want_pick && !retire.valid && queue_model[channel].size() < QUEUE_DEPTH) begin
        pick.valid   = 1'b1;
        pick.channel = channel;
      end
      channel = chan_t'($urandom_range(NUM_CHANNELS - 1));
      credit_valid = credits[channel] < CREDIT_LIMIT && $urandom_range(99) < 30;
      credit_dest = channel;
      credit_clear = $urandom_range(99) < 4;
      m_axis_tready = $urandom_range(99) < 60;
      tick();
    end

    check_reached("random");

    // Credit in the second cycle after the release, accepted unless
    // credit_clear is high in the first. Two queued symbols tell one credit
    // from none.
    release_reset(1'b0, 6);
    queue_symbol(6);
    queue_symbol(6);
    idle(3);
    give_credit(6);
    idle(2);
    release_reset(1'b1, 7);
    queue_symbol(7);
    idle(3);
    give_credit(7);
    idle(2);
    check_reset_reached("reset");

    // Channel 0 blocks without credits
    cfg.glb.block_timeout = 16'(SHORT_TIMEOUT);
    release_reset(1'b0, 5);
    idle(2);
    queue_symbol(0);
    queue_symbol(0);
    wait_blocked(0);
    idle(2);

    // Channels 1 to 3 block during a long clear with credits offered, and
    // blocked channel 2 is reset beside blocked channels and the running
    // timer of channel 3
    credit_clear = 1'b1;
    credit_valid = 1'b1;
    credit_dest  = 1;
    for (int unsigned k = 0; k < BLOCK_CLEAR; k++) begin
      case (k)
        10, 20:  start_pick(1);
        200:     start_pick(2);
        300:     start_pick(0);
        1000:    start_pick(3);
        1100:    start_pick(2);
        default: ;
      endcase
      if (k == 1010) begin
        reset_channel(2);
      end else begin
        tick();
      end
    end
    credit_clear = 1'b0;
    credit_valid = 1'b0;
    idle(3);

    // Sink raising tready only for a valid beat. Channel 0 leaves with its
    // first credit, as no beat is valid.
    sink_waits = 1'b1;
    sink_hold  = SINK_HOLD;
    give_credit(0);
    idle(2);
    queue_symbol(0);
    idle(SINK_HOLD + 4);

    // Channel 1 holds a credit while the beat of channel 5 waits
    give_credit(5);
    queue_symbol(5);
    give_credit(1);
    idle(SINK_HOLD + 4);
    queue_symbol(1);
    idle(SINK_HOLD + 4);

    // Channels 2 and 3 leave one cycle apart
    give_credit(2);
    give_credit(3);
    idle(2);
    queue_symbol(2);
    queue_symbol(3);
    idle(2 * SINK_HOLD + 6);

    // Blocked channel 7 reset while the beat of channel 6 waits
    give_credit(6);
    queue_symbol(7);
    wait_blocked(7);
    queue_symbol(6);
    idle(1);
    reset_channel(7);
    idle(SINK_HOLD + 4);
    give_credit(7);
    queue_symbol(7);
    idle(SINK_HOLD + 4);

    sink_waits = 1'b0;
    m_axis_tready = 1'b1;
    idle(4);
    check_blocked_reached("blocked");
    $display("PASS");
    $finish;
  end

endmodule
