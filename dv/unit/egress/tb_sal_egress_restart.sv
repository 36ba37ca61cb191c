// ============================================================================
// tb_sal_egress_restart.sv: egress credit restart against a sink model
// ============================================================================

module tb_sal_egress_restart;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned WATCHDOG_CYCLES = RANDOM_CYCLES + 2000;
  localparam int unsigned CREDIT_LIMIT = 4;
  localparam int unsigned LONG_CLEAR = 12;
  localparam int unsigned WAIT_CYCLES = 6;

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
  // section 3.3, one cycle at a time. The state and inputs of a cycle give the
  // outputs of the next.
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

  function automatic bit eligible(input chan_t channel);
    return queue_model[channel].size() != 0 && credits[channel] != 0;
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
    bit           expect_send;
    bit           expect_valid;
    bit           expect_restart;
    bit           accepted;
    bit           sent_valid;
    chan_t        sent;
    logic  [32:0] expected_beat;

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
      if (out_credit[c] !== (queue_model[c].size() < QUEUE_DEPTH)) begin
        fail($sformatf(
             "channel %0d out_credit %b with %0d queued", c, out_credit[c], queue_model[c].size()));
      end
    end
    if (events.drop != '0 || events.blocked != '0) begin
      fail("symbol dropped or channel blocked");
    end

    expect_send = (!beat_valid || m_axis_tready) && any_eligible();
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

    // Queue
    if (retire.valid) begin
      queue_model[retire.channel].push_back(retire.symbol);
    end
    beat_valid = expect_valid;
    restart = expect_restart;

    // A pick retires in the next cycle
    retire = '0;
    if (pick.valid) begin
      retire.valid   = 1'b1;
      retire.channel = pick.channel;
      retire.symbol  = symbol_t'({$urandom(), $urandom()});
    end
    pick = '0;
  endtask

  task automatic idle(input int unsigned count);
    repeat (count) tick();
  endtask

  // Queues one symbol of a channel, two cycles from pick to retire
  task automatic queue_symbol(input chan_t channel);
    if (queue_model[channel].size() >= QUEUE_DEPTH) begin
      fail($sformatf("stimulus overfills channel %0d", channel));
    end
    pick.valid   = 1'b1;
    pick.channel = channel;
    tick();
    tick();
  endtask

  task automatic check_reached(input string part);
    $display("%s: beats %0d restarts %0d dropped credits %0d pops in clear %0d", part, beats,
             restarts, dropped_credits, clear_pops);
    $display("%s: waiting restart cycles %0d credits after restart %0d", part, waiting_restarts,
             credits_after_restart);
    if (restarts == 0 || dropped_credits == 0 || clear_pops == 0 || waiting_restarts < WAIT_CYCLES
        || credits_after_restart == 0) begin
      fail($sformatf("%s missed a case", part));
    end
    beats = 0;
    restarts = 0;
    dropped_credits = 0;
    clear_pops = 0;
    waiting_restarts = 0;
    credits_after_restart = 0;
  endtask

  task automatic give_credit(input chan_t channel);
    credit_valid = 1'b1;
    credit_dest  = channel;
    tick();
    credit_valid = 1'b0;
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
    chan_ctl = '0;
    chan_ctl.active = '1;
    pick = '0;
    retire = '0;
    fill_high = '0;
    m_axis_tready = 1'b1;
    credit_valid = 1'b0;
    credit_dest = '0;
    credit_clear = 1'b0;
    beats = 0;
    restarts = 0;
    dropped_credits = 0;
    clear_pops = 0;
    waiting_restarts = 0;
    credits_after_restart = 0;
    restart_fell = 1'b0;

    // Reset restart as before
    rst_n = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (credit_restart !== 1'b1 || credit_ready !== 1'b0 || m_axis_tvalid !== 1'b0) begin
        fail("credit_restart low, credit_ready or m_axis_tvalid high in reset");
      end
    end
    rst_n = 1'b1;
    restart = 1'b1;
    beat_valid = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      credits[c] = 0;
    end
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
    $display("PASS");
    $finish;
  end

endmodule
