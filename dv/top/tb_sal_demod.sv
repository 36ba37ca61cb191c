// ============================================================================
// tb_sal_demod.sv: top-level testbench of the demodulator
// ============================================================================

module tb_sal_demod;

  import sal_pkg::*;
  import sal_tb_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLOCK_HALF = 1.5ns;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned RESET_SETTLE = 2;
  localparam int unsigned READY_TIMEOUT = 100;
  localparam longint unsigned DRAIN_TIMEOUT = 50000;
  localparam int unsigned IDLE_CYCLES = 3000;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 1000000;

  sal_tb_harness #(
      .CLOCK_HALF(CLOCK_HALF),
      .RESET_SKEW(CLOCK_HALF / 2)
  ) harness ();

  // ==========================================================================
  // Environment
  // ==========================================================================
  string                      test_name;
  string                      case_name;
  string                      stim_dir;
  string                      out_dir;
  int unsigned                seed;
  int                         solo;
  longint unsigned            max_cycles;
  longint unsigned            cycle;
  bit                         env_ready;
  int unsigned                reset_edges;

  sal_random                  source_rng;
  sal_random                  sink_rng;
  sal_random                  test_rng;
  sal_source                  source;
  sal_sink                    sink;
  sal_scoreboard              board;
  sal_stim_channel            stim               [NUM_CHANNELS];
  logic            [    15:0] enabled;

  // m_axis stability
  bit                         beat_held;
  logic            [    31:0] held_data;
  logic                       held_user;
  logic            [CH_W-1:0] held_dest;

  // Credit restart
  bit                         restart_check;
  bit                         restart_due;
  longint unsigned            restart_falls;
  longint unsigned            restart_fall_cycle;

  function automatic void fail(input string message);
    $fatal(1, "FAIL: test %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
  endfunction

  // ==========================================================================
  // APB master
  // ==========================================================================
  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        error;
    harness.apb.access(1'b1, address, data, unused_data, error);
    if (error !== 1'b0) begin
      fail($sformatf("APB write 0x%08h to 0x%03h returned pslverr", data, address));
    end
  endtask

  task automatic apb_write_now(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        error;
    harness.apb.access_now(1'b1, address, data, unused_data, error);
    if (error !== 1'b0) begin
      fail($sformatf("APB write 0x%08h to 0x%03h returned pslverr", data, address));
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    harness.apb.access(1'b0, address, 32'h0, data, error);
    if (error !== 1'b0) begin
      fail($sformatf("APB read of 0x%03h returned pslverr", address));
    end
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] expected,
                            input string name);
    logic [31:0] data;
    apb_read(address, data);
    if (data !== expected) begin
      fail($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, address, data, expected));
    end
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================
  // After a retire, the data wait starts at the first cycle in which the
  // channel holds two T/2 samples, and the ready wait at the first cycle in
  // which it also has an output credit. Both freeze at the channel's next pick
  // and are counted to its slot start. A turnaround is backlogged when the
  // channel stayed ready from its retire to its pick.
  bit              slot_seen              [NUM_CHANNELS];
  longint unsigned slot_cycle             [NUM_CHANNELS];
  bit              waiting                [NUM_CHANNELS];
  bit              picked                 [NUM_CHANNELS];
  bit              data_waiting           [NUM_CHANNELS];
  bit              ready_waiting          [NUM_CHANNELS];
  bit              backlogged             [NUM_CHANNELS];
  longint unsigned data_since             [NUM_CHANNELS];
  longint unsigned ready_since            [NUM_CHANNELS];
  longint unsigned slot_gap_min;
  longint unsigned slot_gap_max;
  longint unsigned turnaround_backlog_max;
  longint unsigned data_wait_max;
  longint unsigned ready_wait_max;
  longint unsigned slots;

  task automatic measure();
    bit has_data;
    bit ready;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (harness.dut.slot.valid && harness.dut.slot.channel == chan_t'(c)) begin
        slots++;
        if (slot_seen[c] && cycle - slot_cycle[c] < slot_gap_min) begin
          slot_gap_min = cycle - slot_cycle[c];
        end
        if (slot_seen[c] && cycle - slot_cycle[c] > slot_gap_max) begin
          slot_gap_max = cycle - slot_cycle[c];
        end
        if (picked[c] && backlogged[c] && cycle - slot_cycle[c] > turnaround_backlog_max) begin
          turnaround_backlog_max = cycle - slot_cycle[c];
        end
        if (picked[c] && data_waiting[c] && cycle - data_since[c] > data_wait_max) begin
          data_wait_max = cycle - data_since[c];
        end
        if (picked[c] && ready_waiting[c] && cycle - ready_since[c] > ready_wait_max) begin
          ready_wait_max = cycle - ready_since[c];
        end
        slot_seen[c] = 1'b1;
        slot_cycle[c] = cycle;
        picked[c] = 1'b0;
      end

      if (harness.dut.pick.valid && harness.dut.pick.channel == chan_t'(c)) begin
        picked[c]  = waiting[c];
        waiting[c] = 1'b0;
      end

      has_data = harness.dut.t2_count[c] >= 2;
      ready = has_data && harness.dut.out_credit[c];
      if (harness.dut.retire.valid && harness.dut.retire.channel == chan_t'(c)) begin
        waiting[c] = 1'b1;
        backlogged[c] = ready;
        data_waiting[c] = 1'b0;
        ready_waiting[c] = 1'b0;
      end
      if (waiting[c]) begin
        if (!data_waiting[c] && has_data) begin
          data_waiting[c] = 1'b1;
          data_since[c]   = cycle;
        end
        if (!ready) begin
          backlogged[c] = 1'b0;
          ready_waiting[c] = 1'b0;
        end else if (!ready_waiting[c]) begin
          ready_waiting[c] = 1'b1;
          ready_since[c]   = cycle;
        end
      end
    end
  endtask

  // ==========================================================================
  // Observation and control monitor
  // ==========================================================================
  // Picks, slots, retires and front-end pops of each channel are observed to
  // time stimulus and to measure offsets, never as expected values. The
  // monitor applies completed APB writes to the scoreboard at the cycles the
  // interface defines: a reset in the cycle after the write's completion, an
  // enable from the cycle after it.
  localparam int unsigned SLOT_OFFSETS = 36;
  localparam int unsigned PASS_OFFSETS = 16;
  localparam int unsigned PICK_OFFSETS = 3;
  localparam int unsigned COMMIT_OFFSETS = 9;
  localparam longint unsigned COMMIT_REACH = 4;
  localparam int unsigned SLOW_CHANNEL = 0;
  localparam longint unsigned DROP_LEAD = 2000;

  event                   tick;
  bit                     control_model;
  bit                     tready_low;
  longint unsigned        last_beat_cycle;
  logic            [15:0] enabled_model;
  logic            [31:0] shadow                [NUM_CHANNELS] [3];

  int                     pick_phase;
  bit                     pick_known            [NUM_CHANNELS];
  bit                     slot_known            [NUM_CHANNELS];
  bit                     pass_known            [NUM_CHANNELS];
  longint unsigned        last_pick             [NUM_CHANNELS];
  longint unsigned        pick_gap              [NUM_CHANNELS];
  longint unsigned        last_slot             [NUM_CHANNELS];
  longint unsigned        last_pass             [NUM_CHANNELS];
  longint unsigned        last_retire           [NUM_CHANNELS];
  longint unsigned        init_index            [NUM_CHANNELS];
  bit                     in_flight             [NUM_CHANNELS];
  bit                     seen_eligible         [NUM_CHANNELS];
  bit                     seen_presented        [NUM_CHANNELS];
  bit                     seen_full             [NUM_CHANNELS];
  longint unsigned        pick_count            [NUM_CHANNELS];

  logic            [15:0] reset_due;
  logic            [15:0] disable_due;
  longint unsigned        reset_cycle;
  longint unsigned        reset_count           [NUM_CHANNELS];
  longint unsigned        reset_samples         [NUM_CHANNELS];
  logic            [15:0] after_reset;
  longint unsigned        samples_after_reset;
  longint unsigned        samples_in_reset;
  longint unsigned        resets_in_flight;
  longint unsigned        resets_queue_full;
  longint unsigned        resets_beat_presented;
  longint unsigned        resets_multi;
  longint unsigned        slot_offset_hits      [SLOT_OFFSETS];
  longint unsigned        pass_offset_hits      [PASS_OFFSETS];
  longint unsigned        pick_offset_hits      [PICK_OFFSETS];
  longint unsigned        fill_high_cycles;

  bit                     commit_open           [NUM_CHANNELS];
  longint unsigned        commit_cycle          [NUM_CHANNELS];
  longint unsigned        commit_pick_before    [NUM_CHANNELS];
  longint unsigned        commit_pick_cycle     [NUM_CHANNELS];
  longint unsigned        commit_pick_index     [NUM_CHANNELS];

  longint unsigned        declare_count         [NUM_CHANNELS];
  bit                     declare_open          [NUM_CHANNELS];
  longint unsigned        declare_pick_cycle    [NUM_CHANNELS];
  longint unsigned        declare_pick_index    [NUM_CHANNELS];
  bit                     reacq_open            [NUM_CHANNELS];
  longint unsigned        reacq_cycle           [NUM_CHANNELS];
  longint unsigned        reacq_pick_cycle      [NUM_CHANNELS];
  longint unsigned        reacq_pick_index      [NUM_CHANNELS];

  task automatic observe();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (harness.dut.pick.valid && harness.dut.pick.channel == chan_t'(c)) begin
        pick_phase = int'(cycle % 3);
        if (pick_known[c]) begin
          pick_gap[c] = cycle - last_pick[c];
        end
        pick_known[c] = 1'b1;
        last_pick[c]  = cycle;
        in_flight[c]  = 1'b1;
        if (commit_open[c] && cycle > commit_cycle[c]) begin
          commit_open[c] = 1'b0;
          commit_pick_cycle[c] = cycle;
          commit_pick_index[c] = pick_count[c];
        end
        if (declare_open[c]) begin
          declare_open[c] = 1'b0;
          declare_pick_cycle[c] = cycle;
          declare_pick_index[c] = pick_count[c];
        end
        if (reacq_open[c] && cycle > reacq_cycle[c]) begin
          reacq_open[c] = 1'b0;
          reacq_pick_cycle[c] = cycle;
          reacq_pick_index[c] = pick_count[c];
        end
        pick_count[c]++;
      end
      if (harness.dut.slot.valid && harness.dut.slot.channel == chan_t'(c)) begin
        slot_known[c] = 1'b1;
        last_slot[c]  = cycle;
      end
      if (harness.dut.retire.valid && harness.dut.retire.channel == chan_t'(c)) begin
        in_flight[c]   = 1'b0;
        last_retire[c] = cycle;
        if (harness.dut.retire.declare === 1'b1) begin
          declare_count[c]++;
          declare_open[c] = 1'b1;
        end
      end
      if (harness.dut.sample_req.valid && harness.dut.sample_req.channel == chan_t'(c)) begin
        pass_known[c] = 1'b1;
        last_pass[c]  = cycle;
      end
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      seen_eligible[c] = enabled_model[c] && harness.dut.t2_count[c] >= 2
          && harness.dut.out_credit[c] && !in_flight[c];
      seen_full[c] = !in_flight[c] && harness.dut.out_credit[c] === 1'b0;
      seen_presented[c] = harness.m_axis_tvalid === 1'b1 && harness.m_axis_tready !== 1'b1
          && harness.m_axis_tdest == chan_t'(c);
    end
    if (harness.dut.fill_high[SLOW_CHANNEL]) begin
      fill_high_cycles++;
    end
  endtask

  // Scheduled forced samples, drop windows and PENDING reads
  int force_at[longint unsigned];
  longint unsigned window_first[$];
  longint unsigned window_last[$];
  longint unsigned pending_read_cycle[$];
  logic [15:0] pending_read_data[$];
  longint unsigned pending_reads;

  // Resets due in this cycle, then the write completing in it
  task automatic control_monitor(input bit sample_valid, input chan_t sample_channel);
    bit presented;
    logic [15:0] bits;
    chan_t channel;
    int offset;
    logic completing;

    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (after_reset[c] && sample_valid && sample_channel == chan_t'(c)) begin
        samples_after_reset++;
      end
    end
    after_reset = '0;

    if (reset_cycle == cycle && (reset_due | disable_due) != '0) begin
      bits = reset_due | disable_due;
      if ($countones(bits & enabled_model) > 1) begin
        resets_multi++;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (!bits[c]) begin
          continue;
        end
        channel = chan_t'(c);
        if (sample_valid && sample_channel == channel) begin
          reset_samples[c]++;
          samples_in_reset++;
        end
        if (!enabled_model[c] && !disable_due[c]) begin
          continue;
        end
        if (harness.dut.chan_ctl.chan_reset[c] !== 1'b1) begin
          fail($sformatf("chan_ctl.chan_reset of channel %0d not set in its reset cycle", c));
        end
        presented = harness.m_axis_tvalid === 1'b1 && harness.m_axis_tready !== 1'b1
            && harness.m_axis_tdest == channel;
        reset_count[c]++;
        offset = int'(cycle - last_slot[c]);
        if (slot_known[c] && offset < int'(SLOT_OFFSETS)) begin
          slot_offset_hits[offset]++;
        end
        offset = int'(cycle - last_pass[c]);
        if (pass_known[c] && offset < int'(PASS_OFFSETS)) begin
          pass_offset_hits[offset]++;
        end
        offset = int'(cycle - last_pick[c]);
        if (pick_known[c] && offset < int'(PICK_OFFSETS)) begin
          pick_offset_hits[offset]++;
        end
        resets_in_flight += in_flight[c] ? 1 : 0;
        resets_queue_full += !in_flight[c] && harness.dut.out_credit[c] === 1'b0 ? 1 : 0;
        resets_beat_presented += presented ? 1 : 0;
        if (disable_due[c]) begin
          board.disable_channel(channel, presented);
        end else begin
          board.chan_reset(channel, presented);
        end
        pick_count[c]  = 0;
        init_index[c]  = 0;
        after_reset[c] = 1'b1;
      end
      reset_due   = '0;
      disable_due = '0;
    end

    completing = harness.apb.psel && harness.apb.penable && harness.apb.pready === 1'b1;
    if (completing && !harness.apb.pwrite && harness.apb.paddr == REG_PENDING) begin
      pending_read_cycle.push_back(cycle);
      pending_read_data.push_back(harness.apb.prdata[15:0]);
    end

    if (completing && harness.apb.pwrite && harness.apb.pstrb == 4'hF
        && harness.apb.pslverr !== 1'b1) begin
      if (harness.apb.paddr == REG_CHAN_RESET) begin
        reset_due   = harness.apb.pwdata[15:0];
        reset_cycle = cycle + 1;
      end else if (harness.apb.paddr == REG_ENABLE) begin
        disable_due = enabled_model & ~harness.apb.pwdata[15:0];
        reset_cycle = cycle + 1;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          if (harness.apb.pwdata[c] && !enabled_model[c]) begin
            board.enable_channel(chan_t'(c), decode_cfg(shadow[c][0], shadow[c][1], shadow[c][2]));
            pick_count[c] = 0;
            init_index[c] = 0;
          end
        end
        enabled_model = harness.apb.pwdata[15:0];
      end else if (harness.apb.paddr == REG_REACQ) begin
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          if (harness.apb.pwdata[c]) begin
            reacq_open[c]  = 1'b1;
            reacq_cycle[c] = cycle;
          end
        end
      end else if (harness.apb.paddr == REG_COMMIT) begin
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          if (harness.apb.pwdata[c]) begin
            commit_open[c] = 1'b1;
            commit_cycle[c] = cycle;
            commit_pick_before[c] = pick_known[c] ? last_pick[c] : 0;
          end
        end
      end else if (harness.apb.paddr >= REG_CHAN_BASE
                   && harness.apb.paddr < REG_CHAN_BASE + 12'(NUM_CHANNELS) * REG_CHAN_STRIDE
                   && (harness.apb.paddr - REG_CHAN_BASE) % REG_CHAN_STRIDE < 12'h00C) begin
        offset = 32'(harness.apb.paddr - REG_CHAN_BASE);
        shadow[offset/int'(REG_CHAN_STRIDE)][(offset%int'(REG_CHAN_STRIDE))/4] = harness.apb.pwdata;
      end
    end
  endtask

  // ==========================================================================
  // Cycle process
  // ==========================================================================
  // Runs at every rising edge on the values of the cycle that ends there, and
  // drives the inputs of the next cycle.
  task automatic on_clock();
    chan_t        channel;
    logic  [31:0] data;
    bit           valid;
    bit           sample_valid;

    // Flops behind the reset synchronizer may reset only at the first edges
    if (!harness.rst_n) begin
      reset_edges++;
      if (reset_edges > RESET_SETTLE && !harness.ports_idle()) begin
        fail("port handshakes not idle in reset");
      end
      return;
    end

    // Samples
    sample_valid = harness.s_axis_tvalid && harness.s_axis_tready;
    if (sample_valid) begin
      board.add_sample(harness.s_axis_tdest, harness.s_axis_tdata, cycle);
      source.accepted();
    end

    // Symbols
    sink.start_cycle(harness.credit_clear === 1'b1, harness.m_axis_tvalid === 1'b1,
                     harness.m_axis_tdest);
    if (beat_held && (harness.m_axis_tvalid !== 1'b1 || harness.m_axis_tdata !== held_data
                      || harness.m_axis_tuser !== held_user
                      || harness.m_axis_tdest !== held_dest)) begin
      fail("m_axis beat changed before it transferred");
    end
    if (harness.m_axis_tvalid && harness.m_axis_tready) begin
      if (!sink.take_beat(harness.m_axis_tdest)) begin
        fail($sformatf("beat for channel %0d without a sink credit", harness.m_axis_tdest));
      end
      board.check_beat(harness.m_axis_tdest, harness.m_axis_tdata, harness.m_axis_tuser, cycle);
      last_beat_cycle = cycle;
    end
    beat_held = harness.m_axis_tvalid && !harness.m_axis_tready;
    held_data = harness.m_axis_tdata;
    held_user = harness.m_axis_tuser;
    held_dest = harness.m_axis_tdest;

    observe();
    if (control_model) begin
      control_monitor(sample_valid, harness.s_axis_tdest);
    end

    // Credits
    if (harness.credit_restart === 1'b1 && harness.credit_ready !== 1'b0) begin
      fail("credit_ready high while credit_restart is high");
    end
    if (restart_check && harness.credit_restart !== restart_due) begin
      fail($sformatf("credit_restart is %b, expected %b", harness.credit_restart, restart_due));
    end
    restart_due = harness.credit_clear === 1'b1 || (harness.credit_restart === 1'b1 && beat_held);
    if (sink.first_grant) begin
      if (harness.credit_valid !== 1'b1 || harness.credit_ready !== 1'b1) begin
        fail("credit presented in the first cycle after credit_restart fell was not accepted");
      end
      restart_falls++;
      restart_fall_cycle = cycle;
    end
    if (harness.credit_valid && harness.credit_ready) begin
      sink.take_credit(harness.credit_dest);
    end
    sink.restart(harness.credit_restart);
    sink.end_cycle(harness.credit_restart === 1'b1, beat_held);
    sink.consume();

    measure();

    // Next cycle
    if (force_at.exists(cycle)) begin
      source.force_next(unsigned'(force_at[cycle]));
      force_at.delete(cycle);
    end
    source.tick();
    valid = source.present(channel, data);
    harness.s_axis_tvalid <= valid;
    harness.s_axis_tdest  <= channel;
    harness.s_axis_tdata  <= data;
    harness.credit_clear  <= sink.clear_ahead;
    if (sink.clear_ahead || tready_low) begin
      harness.m_axis_tready <= 1'b0;
    end else begin
      harness.m_axis_tready <= sink.rejoining ? 1'b1 : sink.tready();
    end
    valid = sink.credit(channel);
    harness.credit_valid <= valid;
    harness.credit_dest  <= channel;
  endtask

  initial begin
    forever begin
      @(posedge harness.clk);
      cycle++;
      if (env_ready) begin
        on_clock();
      end
      ->tick;
    end
  end

  // ==========================================================================
  // Timed stimulus
  // ==========================================================================
  // The test thread wakes at the end of a cycle process, so after a tick the
  // cycle counter and the observations are those of the cycle just ended and
  // whatever the thread drives applies from the next cycle.
  task automatic wait_cycle(input longint unsigned target);
    do begin
      @(tick);
    end while (cycle < target);
  endtask

  task automatic wait_cycles(input longint unsigned count);
    @(tick);
    wait_cycle(cycle + count);
  endtask

  // Returns 1 at the tick of a pick of the channel
  task automatic wait_pick(input int unsigned channel, input longint unsigned limit,
                           output bit found);
    longint unsigned waits;
    if (channel >= NUM_CHANNELS) begin
      fail($sformatf("no channel %0d", channel));
    end
    found = 1'b0;
    waits = 0;
    while (waits < limit) begin
      @(tick);
      waits++;
      if (pick_known[channel] && last_pick[channel] == cycle) begin
        found = 1'b1;
        break;
      end
    end
  endtask

  function automatic bit traffic_left(input int unsigned percent);
    longint unsigned total;
    total = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] != null) begin
        total += 64'(stim[c].samples.size());
      end
    end
    return source.accepted_count * 100 < total * 64'(100 - percent);
  endfunction

  // A CHAN_RESET write started at the tick of cycle start has its reset cycle
  // at start + 4. The first channel gets a sample in the cycle after the
  // reset cycle, and optionally one in the reset cycle.
  task automatic reset_from(input longint unsigned start, input logic [15:0] mask,
                            input int unsigned channel, input bit sample_in_reset);
    force_at[start+4] = int'(channel);
    if (sample_in_reset) begin
      force_at[start+3] = int'(channel);
    end
    if (cycle < start) begin
      wait_cycle(start);
    end
    if (cycle != start) begin
      fail($sformatf("reset write for cycle %0d started late", start));
    end
    apb_write_now(REG_CHAN_RESET, 32'(mask));
  endtask

  task automatic drain_quiet();
    longint unsigned waits;
    while (!source.done()) begin
      @(tick);
    end
    waits = 0;
    do begin
      @(tick);
      waits++;
      if (waits > DRAIN_TIMEOUT) begin
        fail($sformatf("symbols still leaving after %0d cycles of drain", DRAIN_TIMEOUT));
      end
    end while (cycle - last_beat_cycle < 64'(IDLE_CYCLES));
    board.final_check();
  endtask

  task automatic expect_count(input int unsigned channel, input logic [11:0] offset,
                              input longint unsigned expected, input string name);
    logic [31:0] data;
    apb_read(chan_reg(channel, offset), data);
    if (64'(data) != expected) begin
      fail($sformatf("%s of channel %0d reads %0d, expected %0d", name, channel, data, expected));
    end
  endtask

  task automatic expect_counters(input int unsigned channel, input longint unsigned overflow,
                                 input longint unsigned discard, input longint unsigned drop);
    expect_count(channel, REG_CNT_OVERFLOW, overflow, "CNT_OVERFLOW");
    expect_count(channel, REG_CNT_DISCARD, discard, "CNT_DISCARD");
    expect_count(channel, REG_CNT_DROP, drop, "CNT_DROP");
  endtask

  // Commits the shadow set written as words, starting at the current tick,
  // optionally followed by shadow writes that must not reach the channel.
  // The model switches at the symbol APPLIED names, which must be the first
  // pick after the commit's completion cycle.
  task automatic commit_tracked(input int unsigned channel, input logic [31:0] words[3],
                                input bit scribble, output longint unsigned applied);
    logic [31:0] data;
    int unsigned polls;
    logic [31:0] scribbled[3];
    logic [11:0] addresses[$];
    logic [31:0] values[$];

    board.hold[channel] = 1'b1;
    pending_read_cycle.delete();
    pending_read_data.delete();
    addresses = {REG_COMMIT};
    values = {32'(1) << channel};
    if (scribble) begin
      scribbled[0] = words[0] ^ 32'h0004_5555;
      scribbled[1] = {words[1][31:20], 4'hA, 3'b000, 5'd3, 3'b000, 5'd2};
      scribbled[2] = 32'h0000_1F0F;
      for (int unsigned r = 0; r < 3; r++) begin
        addresses.push_back(chan_reg(channel, REG_CFG0 + 12'(4 * r)));
        values.push_back(scribbled[r]);
      end
    end
    harness.apb.write_burst(addresses, values);
    polls = 0;
    do begin
      apb_read(REG_PENDING, data);
      polls++;
      if (polls > 200) begin
        fail($sformatf("PENDING of channel %0d never cleared", channel));
      end
    end while (data[channel]);
    apb_read(applied_reg(channel), data);
    applied = 64'(data);
    for (int unsigned r = 0; r < 3; r++) begin
      apb_expect(chan_reg(channel, REG_ACTIVE0 + 12'(4 * r)), words[r], $sformatf(
                 "ACTIVE%0d of channel %0d", r, channel));
    end
    if (commit_open[channel]) begin
      fail($sformatf("PENDING of channel %0d cleared without a pick", channel));
    end
    if (data != 32'(commit_pick_index[channel])) begin
      fail($sformatf(
           "channel %0d commit completed in cycle %0d: APPLIED reads %0d, first pick after it is symbol %0d in cycle %0d",
           channel,
           commit_cycle[channel],
           data,
           commit_pick_index[channel],
           commit_pick_cycle[channel]
           ));
    end
    // PENDING is set from the end of the completion cycle to the end of the
    // applying pick
    foreach (pending_read_cycle[k]) begin
      if (pending_read_data[k][channel] != (pending_read_cycle[k] <= commit_pick_cycle[channel])) begin
        fail($sformatf(
             "channel %0d commit completed in cycle %0d, picked in cycle %0d: PENDING read in cycle %0d has bit %0d",
             channel,
             commit_cycle[channel],
             commit_pick_cycle[channel],
             pending_read_cycle[k],
             pending_read_data[k][channel]
             ));
      end
    end
    pending_reads += 64'(pending_read_cycle.size());
    board.schedule_cfg(chan_t'(channel), decode_cfg(words[0], words[1], words[2]), applied);
    board.release_beats(chan_t'(channel));
  endtask

  // A REACQ write started at the current tick. The model reacquires at the
  // symbol APPLIED names, which must be the first pick after the write's
  // completion cycle.
  task automatic reacq_tracked(input int unsigned channel, output longint unsigned applied);
    logic [31:0] data;
    longint unsigned waits;

    board.hold[channel] = 1'b1;
    apb_write(REG_REACQ, 32'(1) << channel);
    waits = 0;
    while (reacq_open[channel]) begin
      @(tick);
      waits++;
      if (waits > 4000) begin
        fail($sformatf("REACQ of channel %0d found no pick", channel));
      end
    end
    apb_read(applied_reg(channel), data);
    applied = 64'(data);
    if (applied != reacq_pick_index[channel]) begin
      fail($sformatf(
           "channel %0d REACQ completed in cycle %0d: APPLIED reads %0d, first pick after it is symbol %0d in cycle %0d",
           channel,
           reacq_cycle[channel],
           data,
           reacq_pick_index[channel],
           reacq_pick_cycle[channel]
           ));
    end
    if (applied < board.model[channel].symbols) begin
      fail($sformatf(
           "channel %0d REACQ at symbol %0d, model already at %0d",
           channel,
           applied,
           board.model[channel].symbols
           ));
    end
    board.model[channel].schedule_init(INIT_REACQ, applied);
    init_index[channel] = applied;
    board.release_beats(chan_t'(channel));
  endtask

  task automatic print_reset_measurements();
    string hits;
    longint unsigned total;
    total = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      total += reset_count[c];
    end
    $display("MEASURE resets %0d", total);
    $display("MEASURE resets_multi_channel %0d", resets_multi);
    $display("MEASURE resets_symbol_in_flight %0d", resets_in_flight);
    $display("MEASURE resets_queue_full %0d", resets_queue_full);
    $display("MEASURE resets_beat_presented %0d", resets_beat_presented);
    $display("MEASURE resets_back_to_back %0d", resets_twice);
    $display("MEASURE resets_under_tready_stall %0d", resets_stalled);
    $display("MEASURE samples_in_reset_cycle %0d", samples_in_reset);
    $display("MEASURE samples_first_cycle_after_reset %0d", samples_after_reset);
    hits = "";
    for (int unsigned k = 0; k < SLOT_OFFSETS; k++) begin
      hits = {hits, $sformatf(" %0d", slot_offset_hits[k])};
    end
    $display("MEASURE reset_slot_offset_hits%s", hits);
    hits = "";
    for (int unsigned k = 0; k < PASS_OFFSETS; k++) begin
      hits = {hits, $sformatf(" %0d", pass_offset_hits[k])};
    end
    $display("MEASURE reset_pass_offset_hits%s", hits);
    hits = "";
    for (int unsigned k = 0; k < PICK_OFFSETS; k++) begin
      hits = {hits, $sformatf(" %0d", pick_offset_hits[k])};
    end
    $display("MEASURE reset_pick_offset_hits%s", hits);
  endtask

  // ==========================================================================
  // Test chan_reset
  // ==========================================================================
  localparam int unsigned RESET_SET = 6;
  localparam int unsigned RESET_CHANNELS[RESET_SET] = '{0, 4, 5, 9, 10, 15};
  localparam int unsigned RESET_ROUNDS = 3;
  localparam longint unsigned WITHHOLD_LIMIT = 800;
  localparam longint unsigned WITHHOLD_PICK_LIMIT = 250;
  localparam longint unsigned PRESENT_LIMIT = 4000;
  localparam longint unsigned OPPORTUNITY_LIMIT = 400;
  localparam longint unsigned PICK_LIMIT = 4000;
  localparam longint unsigned STALL_LEAD = 100;
  localparam longint unsigned STALL_HOLD = 400;
  localparam longint unsigned BACKLOG_BUILD = 300;
  localparam longint unsigned TURNAROUND = 33;
  longint unsigned resets_twice;
  longint unsigned resets_stalled;

  // How a reset is aimed. A slot offset of 0 is reached by starting the
  // write one cycle before a likely pick, since the pick is seen too late
  // for it. With sink credits withheld, the channel is reset at a slot offset
  // once its credits are used up, or once its queue is full and nothing is in
  // flight. A backlogged channel released from withheld credits is picked
  // about once per turnaround, so a pick can be aimed at.
  typedef enum int unsigned {
    AIM_SLOT,
    AIM_WITHHELD,
    AIM_QUEUE_FULL,
    AIM_PRESENTED,
    AIM_STALLED,
    AIM_PICK
  } reset_aim_e;

  task automatic withhold_credits(input chan_t channel);
    longint unsigned waits;
    sink.stall[channel] = 0;
    sink.stall_enable[channel] = 1'b0;
    sink.withhold[channel] = 1'b1;
    waits = 0;
    do begin
      @(tick);
      waits++;
    end while (sink.granted[channel] != 0 && waits < WITHHOLD_LIMIT);
  endtask

  task automatic reset_once(input int unsigned channel, input reset_aim_e aim,
                            input int unsigned offset, input bit multi, input bit twice,
                            input bit sample_in_reset);
    logic [15:0] mask;
    chan_t other;
    longint unsigned stall_start;
    longint unsigned waits;
    longint unsigned start;
    longint unsigned reset_at;
    bit starved;
    bit found;

    mask = 16'(1) << channel;
    if (multi) begin
      other = chan_t'(RESET_CHANNELS[test_rng.below(RESET_SET)]);
      mask[other] = 1'b1;
      other = chan_t'(RESET_CHANNELS[test_rng.below(RESET_SET)]);
      mask[other] = 1'b1;
    end
    stall_start = 0;

    case (aim)
      AIM_SLOT: begin
        if (offset == 0) begin
          waits = 0;
          do begin
            @(tick);
            waits++;
          end while (!(pick_phase >= 0 && (cycle + 1) % 3 == longint'(pick_phase) &&
                       seen_eligible[channel]) && waits < OPPORTUNITY_LIMIT);
          start = cycle;
        end else begin
          wait_pick(channel, PICK_LIMIT, found);
          start = cycle + 64'(offset) - 1;
        end
      end
      AIM_WITHHELD: begin
        withhold_credits(chan_t'(channel));
        wait_pick(channel, WITHHOLD_PICK_LIMIT, found);
        start = found && offset > 0 ? cycle + 64'(offset) - 1 : cycle;
      end
      AIM_QUEUE_FULL: begin
        withhold_credits(chan_t'(channel));
        waits = 0;
        while (!seen_full[channel] && waits < WITHHOLD_LIMIT) begin
          @(tick);
          waits++;
        end
        wait_cycles(64'(test_rng.below(20)));
        start = cycle;
      end
      AIM_PRESENTED: begin
        waits = 0;
        do begin
          @(tick);
          waits++;
        end while (!seen_presented[channel] && waits < PRESENT_LIMIT);
        tready_low = 1'b1;
        harness.m_axis_tready <= 1'b0;
        start = cycle;
      end
      AIM_STALLED: begin
        // TREADY is held low well short of the block timeout, from a cycle
        // in which no channel has long been without sink credits
        waits = 0;
        do begin
          @(tick);
          waits++;
          starved = 1'b0;
          for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
            starved |= sink.no_credit_run[c] > 50;
          end
        end while (starved && waits < PRESENT_LIMIT);
        tready_low = 1'b1;
        harness.m_axis_tready <= 1'b0;
        stall_start = cycle;
        wait_cycles(STALL_LEAD + 64'(test_rng.below(150)));
        start = cycle;
        resets_stalled++;
      end
      default: begin
        sink.stall[channel] = 0;
        sink.stall_enable[channel] = 1'b0;
        sink.withhold[channel] = 1'b1;
        wait_cycles(BACKLOG_BUILD);
        sink.withhold[channel] = 1'b0;
        wait_pick(channel, WITHHOLD_LIMIT, found);
        wait_pick(channel, WITHHOLD_LIMIT, found);
        start = cycle + TURNAROUND + 64'(offset) - 4;
      end
    endcase

    reset_at = start + 4;
    reset_from(start, mask, channel, sample_in_reset);
    if (twice) begin
      reset_from(cycle + 1 + 64'(test_rng.below(8)), mask, channel, 1'b0);
      resets_twice++;
    end
    if (aim == AIM_PRESENTED) begin
      wait_cycle(reset_at + 1 + 64'(test_rng.below(4)));
      tready_low = 1'b0;
    end
    wait_cycle(reset_at + 10 + 64'(test_rng.below(50)));
    if (aim == AIM_STALLED) begin
      wait_cycle(stall_start + STALL_HOLD);
      tready_low = 1'b0;
    end
    sink.withhold[channel] = 1'b0;
    sink.stall_enable[channel] = 1'b1;
  endtask

  function automatic reset_aim_e aim_of(input int unsigned step);
    if (step % 5 == 3) begin
      return AIM_PICK;
    end else if (step % 11 == 6) begin
      return AIM_STALLED;
    end else if (step % 7 == 3) begin
      return AIM_PRESENTED;
    end else if (step % 9 == 4) begin
      return AIM_QUEUE_FULL;
    end else if (step % 5 == 1) begin
      return AIM_WITHHELD;
    end
    return AIM_SLOT;
  endfunction

  task automatic test_chan_reset();
    int unsigned offsets[$];
    int unsigned step;
    int unsigned channel;
    int unsigned extra;
    int unsigned pick_aims;
    int unsigned offset;
    reset_aim_e aim;

    resets_twice = 0;
    resets_stalled = 0;
    pick_aims = 0;
    source.start();
    wait_cycles(6000);

    step = 0;
    for (int unsigned round = 0; round < RESET_ROUNDS; round++) begin
      offsets.delete();
      for (int unsigned k = 0; k < SLOT_OFFSETS; k++) begin
        offsets.push_back(k);
      end
      offsets.shuffle();
      foreach (offsets[k]) begin
        if (!traffic_left(18)) begin
          break;
        end
        channel = RESET_CHANNELS[step%RESET_SET];
        aim = aim_of(step);
        offset = offsets[k];
        if (aim == AIM_PICK) begin
          offset = pick_aims % PICK_OFFSETS;
          pick_aims++;
        end
        reset_once(channel, aim, offset, step % 4 == 2, step % 6 == 5, step % 2 == 0);
        step++;
        wait_cycles(64'(300 + test_rng.below(400)));
      end
    end

    // Offsets not reached yet
    extra = 0;
    for (int unsigned k = 0; k < PICK_OFFSETS; k++) begin
      while (pick_offset_hits[k] == 0 && extra < 50) begin
        if (!traffic_left(12)) begin
          break;
        end
        channel = RESET_CHANNELS[step%RESET_SET];
        reset_once(channel, AIM_PICK, k, 1'b0, 1'b0, 1'b0);
        step++;
        extra++;
        wait_cycles(64'(200 + test_rng.below(200)));
      end
    end
    for (int unsigned k = 0; k < SLOT_OFFSETS; k++) begin
      while (slot_offset_hits[k] == 0 && extra < 100) begin
        if (!traffic_left(12)) begin
          break;
        end
        channel = RESET_CHANNELS[step%RESET_SET];
        reset_once(channel, AIM_SLOT, k, 1'b0, 1'b0, 1'b0);
        step++;
        extra++;
        wait_cycles(64'(200 + test_rng.below(200)));
      end
    end
    $display("MEASURE reset_operations %0d", step);
    $display("MEASURE reset_retries %0d", extra);

    drain_quiet();
    print_measurements();
    print_reset_measurements();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (reset_count[c] != 0) begin
        $display(
            "MEASURE ch%02d resets %0d discarded_symbols %0d old_beats %0d last_epoch_symbols %0d",
            c, reset_count[c], board.discarded[c], board.old_beats[c], board.epoch_received[c]);
      end
    end

    // A pass is never started in its channel's reset cycle, so offsets
    // from a front-end pop start at one.
    for (int unsigned k = 0; k < SLOT_OFFSETS; k++) begin
      if (slot_offset_hits[k] == 0) begin
        fail($sformatf("no reset landed %0d cycles after a slot start", k));
      end
    end
    for (int unsigned k = 1; k <= FE_PASS_LATENCY_MAX; k++) begin
      if (pass_offset_hits[k] == 0) begin
        fail($sformatf("no reset landed %0d cycles after a front-end pop", k));
      end
    end
    for (int unsigned k = 0; k < PICK_OFFSETS; k++) begin
      if (pick_offset_hits[k] == 0) begin
        fail($sformatf("no reset landed %0d cycles after a pick", k));
      end
    end
    if (resets_in_flight < 20 || resets_queue_full < 3 || resets_beat_presented < 3
        || resets_multi < 5 || samples_in_reset < 10 || samples_after_reset < 64'(step)
        || resets_twice < 5 || resets_stalled < 5) begin
      fail("reset cases not all reached");
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (reset_count[c] != 0 && board.epoch_received[c] < 100) begin
        fail($sformatf(
             "channel %0d sent only %0d symbols after its last reset", c, board.epoch_received[c]));
      end
    end

    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_counters(c, 0, reset_samples[c], 0);
    end
    apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
    apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
  endtask

  // ==========================================================================
  // Test isolation
  // ==========================================================================
  localparam longint unsigned RESUME_SYMBOLS = 20;
  localparam longint unsigned RESUME_LIMIT = 10000;
  localparam int unsigned ISO_CHANNEL = 5;
  localparam longint unsigned ISO_STALL = 4000;

  task automatic test_isolation();
    int unsigned channel;
    logic [31:0] data;
    logic [31:0] words[3];
    longint unsigned start;
    longint unsigned mark;
    longint unsigned drops_blocked;
    longint unsigned applied;
    longint unsigned discards;

    channel = ISO_CHANNEL;
    board.lazy[channel] = 1'b1;
    board.allow_drops[channel] = 1'b1;
    source.start();
    wait_cycles(12000);

    // Output stalled past the block timeout
    sink.withhold[channel] = 1'b1;
    start = cycle;
    window_first.push_back(start - DROP_LEAD);
    window_last.push_back(start + ISO_STALL);
    wait_cycles(ISO_STALL - 1000);
    apb_expect(REG_BLOCKED, 32'(1) << channel, "BLOCKED during the stall");
    apb_read(chan_reg(channel, REG_STATUS), data);
    if (!data[STATUS_BLOCKED]) begin
      fail($sformatf("STATUS of channel %0d reads 0x%08h, blocked bit clear", channel, data));
    end
    apb_read(REG_IRQ_STATUS, data);
    if (!data[IRQ_BLOCKED]) begin
      fail($sformatf("IRQ_STATUS reads 0x%08h, blocked bit clear", data));
    end
    wait_cycle(start + ISO_STALL);
    sink.withhold[channel] = 1'b0;
    mark = cycle;
    do begin
      apb_read(REG_BLOCKED, data);
      if (cycle - mark > 2000) begin
        fail($sformatf("channel %0d still blocked 2000 cycles after its credits returned", channel
             ));
      end
    end while (data[channel]);
    $display("MEASURE iso_unblock_cycles %0d", cycle - mark);
    mark  = board.received[channel];
    start = cycle;
    while (board.received[channel] < mark + 40) begin
      wait_cycles(100);
      if (cycle - start > RESUME_LIMIT) begin
        fail($sformatf("channel %0d sent nothing after its stall", channel));
      end
    end
    apb_read(chan_reg(channel, REG_CNT_DROP), data);
    drops_blocked = board.drops[channel];
    $display("MEASURE iso_drops_while_blocked %0d", drops_blocked);
    if (drops_blocked == 0 || 64'(data) != drops_blocked) begin
      fail($sformatf(
           "channel %0d CNT_DROP reads %0d after the stall, %0d symbols missing",
           channel,
           data,
           drops_blocked
           ));
    end
    apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_BLOCKED);

    // Reset mid-stream
    wait_cycles(64'(2000 + test_rng.below(1000)));
    reset_from(cycle + 1, 16'(1) << channel, channel, 1'b1);
    wait_cycles(3000);

    // New constellation, rate, step sizes and loop gains through a commit
    source.set_rate(channel, 5.0e6);
    words[0] = stim[channel].cfg0;
    words[0][15:0] = rate_code_of(5.0e6);
    words[0][18:16] = 3'(QAM64);
    words[1] = stim[channel].cfg1;
    words[1][4:0] = 5'd12;
    words[1][12:8] = 5'd15;
    words[1][19:16] = 4'd1;
    words[2] = {19'd0, 5'd10, 4'd0, 4'd3};
    for (int unsigned r = 0; r < 3; r++) begin
      apb_write(chan_reg(channel, REG_CFG0 + 12'(4 * r)), words[r]);
    end
    wait_cycles(1);
    commit_tracked(channel, words, 1'b1, applied);
    $display("MEASURE iso_commit_applied_symbol %0d", applied);
    wait_cycles(20000);

    // Disable, then enable with another configuration
    apb_write(REG_ENABLE, 32'(enabled) & ~(32'(1) << channel));
    apb_expect(REG_ENABLE, 32'(enabled) & ~(32'(1) << channel), "ENABLE after the disable");
    wait_cycles(2000);
    words[0] = stim[channel].cfg0;
    words[0][18:16] = 3'(QAM256);
    words[1] = stim[channel].cfg1;
    words[1][4:0] = 5'd13;
    words[2] = {19'd0, 5'd6, 4'd0, 4'd2};
    for (int unsigned r = 0; r < 3; r++) begin
      apb_write(chan_reg(channel, REG_CFG0 + 12'(4 * r)), words[r]);
    end
    source.set_rate(channel, stim[channel].symbol_rate_hz);
    apb_write(REG_ENABLE, 32'(enabled));
    apb_expect(REG_ENABLE, 32'(enabled), "ENABLE after the enable");
    apb_expect(chan_reg(channel, REG_ACTIVE0), words[0], "ACTIVE0 after the enable");
    apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");

    drain_quiet();

    if (board.drops_outside(chan_t'(channel), window_first, window_last) != 0) begin
      fail($sformatf("channel %0d dropped symbols outside its stall", channel));
    end
    discards = reset_samples[channel] + board.ignored_samples[channel];
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (c == channel) begin
        expect_counters(c, 0, discards, board.drops[c]);
      end else begin
        expect_counters(c, 0, 0, 0);
      end
    end
    apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
    apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
    print_measurements();
    $display("MEASURE iso_drops_total %0d", board.drops[channel]);
    $display("MEASURE iso_discarded_samples %0d", discards);
    $display("MEASURE iso_discarded_symbols %0d", board.discarded[channel]);
    $display("MEASURE iso_symbols_received %0d", board.received[channel]);
  endtask

  // ==========================================================================
  // Test tready_stall
  // ==========================================================================
  task automatic tready_stall(input longint unsigned length, input bit all_blocked);
    logic [31:0] data;
    longint unsigned start;
    longint unsigned mark[NUM_CHANNELS];
    bit resumed;
    bit busy;

    @(tick);
    tready_low = 1'b1;
    harness.m_axis_tready <= 1'b0;
    start = cycle;
    window_first.push_back(start > DROP_LEAD ? start - DROP_LEAD : 0);
    window_last.push_back(start + length);
    wait_cycle(start + length - 300);
    apb_read(REG_BLOCKED, data);
    $display("MEASURE stall_%0d_blocked 0x%04h", length, data[15:0]);
    if (all_blocked && data[15:0] != 16'hFFFF) begin
      fail($sformatf("BLOCKED reads 0x%08h after %0d cycles of TREADY low", data, cycle - start));
    end
    if (data[15:0] != 0) begin
      apb_read(REG_IRQ_STATUS, data);
      if (!data[IRQ_BLOCKED]) begin
        fail($sformatf("IRQ_STATUS reads 0x%08h with channels blocked", data));
      end
      apb_write(REG_IRQ_STATUS, 32'(1) << IRQ_BLOCKED);
    end
    wait_cycle(start + length);
    tready_low = 1'b0;

    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      mark[c] = board.received[c];
    end
    start = cycle;
    do begin
      wait_cycles(50);
      resumed = 1'b1;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        busy = source.remaining(c);
        if (busy && board.received[c] < mark[c] + RESUME_SYMBOLS) begin
          resumed = 1'b0;
        end
      end
      if (cycle - start > RESUME_LIMIT) begin
        fail("channels did not resume after TREADY returned");
      end
    end while (!resumed);
    $display("MEASURE stall_%0d_resume_cycles %0d", length, cycle - start);
    apb_expect(REG_BLOCKED, 32'h0, "BLOCKED after the stall");
  endtask

  task automatic test_tready_stall();
    longint unsigned total;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      board.allow_drops[c] = 1'b1;
    end
    source.start();
    wait_cycles(20000);
    tready_stall(4000, 1'b1);
    wait_cycles(25000);
    tready_stall(1500, 1'b0);
    drain_quiet();

    total = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_counters(c, 0, 0, board.drops[c]);
      total += board.drops[c];
      if (board.drops_outside(chan_t'(c), window_first, window_last) != 0) begin
        fail($sformatf("channel %0d dropped symbols outside the stalls", c));
      end
    end
    apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
    print_measurements();
    $display("MEASURE drops_total %0d", total);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      $display("MEASURE drops_ch%02d %0d", c, board.drops[c]);
    end
  endtask

  // ==========================================================================
  // Test slow_sink
  // ==========================================================================

  task automatic test_slow_sink();
    int unsigned channel;
    real sink_rate;
    logic [31:0] data;
    channel = SLOW_CHANNEL;
    sink_rate = stim[channel].symbol_rate_hz / 2.0;
    sink.consume_permille[channel] = $rtoi(sink_rate / CLOCK_HZ * 1000.0 + 0.5);
    sink.stall_enable[channel] = 1'b0;
    board.allow_drops[channel] = 1'b1;
    source.start();
    drain_quiet();

    if (board.drops[channel] == 0) begin
      fail($sformatf("slow sink of channel %0d caused no drop", channel));
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_counters(c, 0, 0, c == channel ? board.drops[c] : 0);
    end
    apb_expect(REG_BLOCKED, 32'h0, "BLOCKED");
    apb_expect(REG_OVF_FLAGS, 32'h0, "OVF_FLAGS");
    apb_read(REG_IRQ_STATUS, data);
    if (data[IRQ_BLOCKED] || data[IRQ_OVERFLOW]) begin
      fail($sformatf("IRQ_STATUS reads 0x%08h with the slow sink", data));
    end
    print_measurements();
    $display("MEASURE slow_consume_permille %0d", sink.consume_permille[channel]);
    $display("MEASURE slow_received %0d", board.received[channel]);
    $display("MEASURE slow_drops %0d", board.drops[channel]);
    $display("MEASURE slow_fill_high_cycles %0d", fill_high_cycles);
  endtask

  // ==========================================================================
  // Test commit_sweep
  // ==========================================================================
  localparam int unsigned COMMIT_CHANNEL = 7;
  localparam int unsigned COMMIT_TRIALS = 400;
  localparam longint unsigned COMMIT_HITS = 2;
  localparam int unsigned EARLY_TARGET = 14;

  task automatic test_commit_sweep();
    int unsigned channel;
    logic [31:0] words[3];
    longint unsigned hits[COMMIT_OFFSETS];
    longint unsigned applied;
    longint unsigned last_applied;
    longint unsigned predicted;
    longint unsigned start;
    longint unsigned gap;
    longint unsigned scribbled_early;
    longint unsigned scribbled_first;
    longint unsigned skipped;
    int unsigned trials;
    int target;
    int bin;
    bit found;
    bit done;
    bit more;
    string text;

    channel = COMMIT_CHANNEL;
    board.lazy[channel] = 1'b1;
    for (int unsigned k = 0; k < COMMIT_OFFSETS; k++) begin
      hits[k] = 0;
    end
    scribbled_early = 0;
    scribbled_first = 0;
    last_applied = 0;
    skipped = 0;
    trials = 0;
    more = 1'b1;
    source.start();
    wait_cycles(4000);

    do begin
      // Next set: rate, constellation, step sizes, leakage and loop gains
      words[0] = stim[channel].cfg0;
      if (test_rng.chance(50)) begin
        words[0][15:0] = RATE_W'(stim[channel].rate_code() * 9 / 10);
      end
      words[0][18:16] = 3'(test_rng.below(5));
      words[1] = stim[channel].cfg1;
      words[1][4:0] = 5'(10 + test_rng.below(7));
      words[1][12:8] = 5'(12 + test_rng.below(7));
      words[1][19:16] = 4'(test_rng.below(3));
      words[2] = {19'd0, 5'(4 + test_rng.below(9)), 4'd0, 4'(1 + test_rng.below(6))};
      for (int unsigned r = 0; r < 3; r++) begin
        apb_write(chan_reg(channel, REG_CFG0 + 12'(4 * r)), words[r]);
      end

      // Least reached offset, or every fifth trial well ahead of the pick
      target = 0;
      for (int unsigned k = 1; k < COMMIT_OFFSETS; k++) begin
        if (hits[k] < hits[target]) begin
          target = int'(k);
        end
      end
      if (trials % 5 == 4) begin
        target = int'(COMMIT_REACH) - int'(EARLY_TARGET);
      end

      wait_pick(channel, 4000, found);
      if (!found) begin
        fail($sformatf("channel %0d not picked for 4000 cycles", channel));
      end
      gap = pick_gap[channel] != 0 ? pick_gap[channel] : 84;
      if (target >= int'(COMMIT_OFFSETS) - 2) begin
        start = cycle + longint'(target) - 7;
      end else begin
        predicted = cycle + gap;
        start = predicted + longint'(target) - 7;
      end
      if (start < cycle) begin
        skipped++;
        continue;
      end
      if (start > cycle) begin
        wait_cycle(start);
      end
      commit_tracked(channel, words, 1'b1, applied);
      trials++;
      last_applied = applied;

      if (commit_pick_cycle[channel] > commit_cycle[channel] + 3) begin
        scribbled_first++;
      end
      if (commit_pick_cycle[channel] > commit_cycle[channel] + 9) begin
        scribbled_early++;
      end
      bin = -1;
      if (commit_pick_before[channel] != 0
          && commit_cycle[channel] - commit_pick_before[channel] <= COMMIT_REACH) begin
        bin = int'(commit_cycle[channel] - commit_pick_before[channel] + COMMIT_REACH);
      end else if (commit_pick_cycle[channel] - commit_cycle[channel] <= COMMIT_REACH) begin
        bin = int'(COMMIT_REACH) - int'(commit_pick_cycle[channel] - commit_cycle[channel]);
      end
      if (bin >= 0) begin
        hits[bin]++;
      end

      done = 1'b1;
      for (int unsigned k = 0; k < COMMIT_OFFSETS; k++) begin
        if (hits[k] < COMMIT_HITS) begin
          done = 1'b0;
        end
      end
      wait_cycles(64'(test_rng.below(100)));
      more = traffic_left(8);
    end while (!done && trials < COMMIT_TRIALS && more);

    drain_quiet();

    text = "";
    for (int unsigned k = 0; k < COMMIT_OFFSETS; k++) begin
      text = {text, $sformatf(" %0d", hits[k])};
    end
    for (int unsigned k = 0; k < COMMIT_OFFSETS; k++) begin
      if (hits[k] == 0) begin
        fail($sformatf("no commit completed %0d cycles from a pick", int'(k) - int'(COMMIT_REACH)));
      end
    end
    if (scribbled_early < 5) begin
      fail("too few commits with every later shadow write before their pick");
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      expect_counters(c, 0, 0, 0);
    end
    apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");
    print_measurements();
    $display("MEASURE commits %0d", trials);
    $display("MEASURE commit_skipped_predictions %0d", skipped);
    $display("MEASURE commit_offset_hits%s", text);
    $display("MEASURE commit_first_shadow_write_before_pick %0d", scribbled_first);
    $display("MEASURE commit_all_shadow_writes_before_pick %0d", scribbled_early);
    $display("MEASURE commit_symbols_ch%02d %0d", channel, board.received[channel]);
    $display("MEASURE commit_last_applied_symbol %0d", last_applied);
    $display("MEASURE commit_pending_reads %0d", pending_reads);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic configure_profile();
    case (test_name)
      "smoke": begin
        case_name = "smoke";
      end
      "mix16", "solo", "chan_reset", "tready_stall", "slow_sink", "commit_sweep", "isolation": begin
        case_name = test_name == "isolation" ? "iso16" : "mix16";
        sink.consume_percent = 25;
        sink.stall_permille = 1;
        sink.stall_min = 100;
        sink.stall_max = 400;
        sink.credit_gap_percent = 20;
      end
      default: begin
        if (!acq_profile() && !scenario_profile() && !seed_profile() && !wrap_profile()
            && !mirror_profile() && !rules_profile() && !sweep_profile()
            && !noise_return_profile() && !sink_reset_profile()) begin
          $fatal(1, "FAIL: unknown test '%s'", test_name);
        end
      end
    endcase
    if (test_name == "solo" && (solo < 0 || solo >= int'(NUM_CHANNELS))) begin
      $fatal(1, "FAIL: test solo needs +solo=N with N from 0 to %0d", NUM_CHANNELS - 1);
    end
    void'($value$plusargs("duty=%d", sink.ready_percent));
    void'($value$plusargs("consume=%d", sink.consume_percent));
    void'($value$plusargs("stall=%d", sink.stall_permille));
    void'($value$plusargs("credit_gap=%d", sink.credit_gap_percent));
  endtask

  task automatic load_stimulus();
    int unsigned loaded;
    loaded = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (solo >= 0 && c != unsigned'(solo)) begin
        continue;
      end
      stim[c] = new(c);
      if (!stim[c].load($sformatf("%s/ch%02d_samples.hex", stim_dir, c))) begin
        stim[c] = null;
        continue;
      end
      loaded++;
      source.add(stim[c], source_rng);
      board.add_channel(stim[c], global_reset());
      if (test_name != "smoke") begin
        board.open_dump(c, $sformatf("%s/out_%s_ch%02d.txt", out_dir, test_name, c));
      end
    end
    if (loaded == 0) begin
      $fatal(1, "FAIL: no stimulus in %s", stim_dir);
    end
  endtask

  task automatic reset_block();
    int unsigned waits;
    harness.s_axis_tvalid = 1'b0;
    harness.s_axis_tdata  = '0;
    harness.s_axis_tdest  = '0;
    harness.m_axis_tready = 1'b0;
    harness.credit_valid  = 1'b0;
    harness.credit_dest   = '0;
    harness.credit_clear  = 1'b0;
    harness.apb.idle();

    // A falling edge applies the asynchronous reset whatever the initial state
    harness.assert_reset();
    env_ready = 1'b1;
    harness.release_reset(RESET_CYCLES + test_rng.below(8));
    waits = 0;
    do begin
      @(posedge harness.clk);
      waits++;
      if (waits > READY_TIMEOUT) begin
        fail("s_axis_tready never rose after reset");
      end
    end while (harness.s_axis_tready !== 1'b1);
  endtask

  task automatic enable_channels();
    apb_expect(REG_ID, ID_VALUE, "ID");
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] != null) begin
        apb_write(chan_reg(c, REG_CFG0), stim[c].cfg0);
        apb_write(chan_reg(c, REG_CFG1), stim[c].cfg1);
        apb_write(chan_reg(c, REG_CFG2), stim[c].cfg2);
        apb_write(chan_reg(c, REG_PART), stim[c].part);
        apb_write(chan_reg(c, REG_FRONT), stim[c].front);
      end
    end

    // One channel per write, so each enable is admitted on its own
    enabled = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] != null) begin
        enabled[c] = 1'b1;
        apb_write(REG_ENABLE, 32'(enabled));
        apb_expect(REG_ENABLE, 32'(enabled), "ENABLE");
        apb_expect(chan_reg(c, REG_ACTIVE0), stim[c].cfg0, $sformatf("ACTIVE0 of channel %0d", c));
      end
    end
    apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");
    apb_expect(REG_PART_ERR, 32'h0, "PART_ERR");
  endtask

  task automatic run_traffic();
    longint unsigned waits;
    source.start();
    while (!source.done()) begin
      @(posedge harness.clk);
    end
    waits = 0;
    while (board.outstanding() != 0) begin
      @(posedge harness.clk);
      waits++;
      if (waits > DRAIN_TIMEOUT) begin
        fail($sformatf(
             "%0d symbols still missing after %0d cycles of drain",
             board.outstanding(),
             DRAIN_TIMEOUT
             ));
      end
    end
    repeat (IDLE_CYCLES) @(posedge harness.clk);
    board.final_check();
  endtask

  task automatic check_counters();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      apb_expect(chan_reg(c, REG_CNT_OVERFLOW), 32'h0, $sformatf("CNT_OVERFLOW of channel %0d", c));
      apb_expect(chan_reg(c, REG_CNT_DISCARD), 32'h0, $sformatf("CNT_DISCARD of channel %0d", c));
      apb_expect(chan_reg(c, REG_CNT_DROP), 32'h0, $sformatf("CNT_DROP of channel %0d", c));
    end
  endtask

  task automatic print_measurements();
    longint unsigned symbols;
    symbols = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      symbols += board.received[c];
    end
    $display("MEASURE cycles %0d", cycle);
    $display("MEASURE samples %0d", source.accepted_count);
    $display("MEASURE symbols %0d", symbols);
    $display("MEASURE slots %0d", slots);
    $display("MEASURE sink_stalls %0d", sink.stalls);
    $display("MEASURE sink_no_credit_max %0d", sink.no_credit_max);
    $display("MEASURE slot_gap_min %0d", slot_gap_min);
    $display("MEASURE slot_gap_max %0d", slot_gap_max);
    $display("MEASURE turnaround_backlogged_max %0d", turnaround_backlog_max);
    $display("MEASURE data_to_slot_max %0d", data_wait_max);
    $display("MEASURE ready_to_slot_max %0d", ready_wait_max);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (board.model[c] != null && board.received[c] != 0) begin
        $display("MEASURE backlog_max_ch%02d %0d", c, board.backlog_max[c]);
        $display("MEASURE latency_max_ch%02d %0d", c, board.latency_max[c]);
        $display("MEASURE latency_mean_ch%02d %0.1f", c,
                 real'(board.latency_sum[c]) / real'(board.received[c]));
      end
    end
  endtask

  initial begin
    cycle = 0;
    reset_edges = 0;
    env_ready = 1'b0;
    harness.rst_n = 1'b1;
    slots = 0;
    slot_gap_min = '1;
    slot_gap_max = 0;
    turnaround_backlog_max = 0;
    data_wait_max = 0;
    ready_wait_max = 0;
    beat_held = 1'b0;
    restart_check = 1'b0;
    restart_due = 1'b0;
    restart_falls = 0;
    restart_fall_cycle = 0;
    control_model = 1'b0;
    tready_low = 1'b0;
    last_beat_cycle = 0;
    enabled_model = '0;
    pick_phase = -1;
    reset_due = '0;
    disable_due = '0;
    reset_cycle = 0;
    after_reset = '0;
    samples_after_reset = 0;
    samples_in_reset = 0;
    resets_in_flight = 0;
    resets_queue_full = 0;
    resets_beat_presented = 0;
    resets_multi = 0;
    fill_high_cycles = 0;
    pending_reads = 0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      pick_known[c] = 1'b0;
      slot_known[c] = 1'b0;
      pass_known[c] = 1'b0;
      last_pick[c] = 0;
      pick_gap[c] = 0;
      last_slot[c] = 0;
      last_pass[c] = 0;
      in_flight[c] = 1'b0;
      pick_count[c] = 0;
      reset_count[c] = 0;
      reset_samples[c] = 0;
      commit_open[c] = 1'b0;
      commit_cycle[c] = 0;
      commit_pick_before[c] = 0;
      commit_pick_cycle[c] = 0;
      commit_pick_index[c] = 0;
      last_retire[c] = 0;
      init_index[c] = 0;
      reacq_open[c] = 1'b0;
      reacq_cycle[c] = 0;
      declare_count[c] = 0;
      declare_open[c] = 1'b0;
      declare_pick_cycle[c] = 0;
      declare_pick_index[c] = 0;
      reacq_pick_cycle[c] = 0;
      reacq_pick_index[c] = 0;
      for (int unsigned r = 0; r < 3; r++) begin
        shadow[c][r] = '0;
      end
    end
    for (int unsigned k = 0; k < SLOT_OFFSETS; k++) begin
      slot_offset_hits[k] = 0;
    end
    for (int unsigned k = 0; k < PASS_OFFSETS; k++) begin
      pass_offset_hits[k] = 0;
    end
    for (int unsigned k = 0; k < PICK_OFFSETS; k++) begin
      pick_offset_hits[k] = 0;
    end

    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "smoke";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("solo=%d", solo)) begin
      solo = -1;
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) begin
      max_cycles = DEFAULT_MAX_CYCLES;
    end
    if (!$value$plusargs("out=%s", out_dir)) begin
      out_dir = ".";
    end
    if (test_name != "solo") begin
      solo = -1;
    end

    harness.start($sformatf("test %s seed %0d", test_name, seed), max_cycles);
    source_rng = new(64'(seed) * 3 + 1);
    sink_rng = new(64'(seed) * 3 + 2);
    test_rng = new(64'(seed) * 3 + 3);
    source = new();
    sink = new(sink_rng);
    board = new(test_name, seed, sink);
    configure_profile();
    if (!$value$plusargs("stim=%s", stim_dir)) begin
      stim_dir = {"build/stim/", case_name};
    end
    load_stimulus();
    acq_configure();

    reset_block();
    seed_prepare();
    wrap_prepare();
    mirror_prepare();
    if (rules_is_test()) begin
      enabled = '0;
    end else begin
      enable_channels();
    end
    $display("test %s seed %0d stimulus %s channels 0x%04h", test_name, seed, stim_dir, enabled);
    if (test_name inside {"smoke", "mix16", "solo"}) begin
      run_traffic();
      check_counters();
      board.close_dumps();
      print_measurements();
    end else begin
      enabled_model = enabled;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stim[c] != null) begin
          shadow[c][0] = stim[c].cfg0;
          shadow[c][1] = stim[c].cfg1;
          shadow[c][2] = stim[c].cfg2;
        end
      end
      control_model = 1'b1;
      case (test_name)
        "chan_reset": test_chan_reset();
        "isolation": test_isolation();
        "tready_stall": test_tready_stall();
        "slow_sink": test_slow_sink();
        "commit_sweep": test_commit_sweep();
        default: begin
          bit handled;
          acq_test(handled);
          if (!handled) begin
            search_test(handled);
          end
          if (!handled) begin
            seed_test(handled);
          end
          if (!handled) begin
            wrap_test(handled);
          end
          if (!handled) begin
            mirror_test(handled);
          end
          if (!handled) begin
            scenario_test(handled);
          end
          if (!handled) begin
            rules_test(handled);
          end
          if (!handled) begin
            sweep_test(handled);
          end
          if (!handled) begin
            noise_return_test(handled);
          end
          if (!handled) begin
            sink_reset_test(handled);
          end
          if (!handled) begin
            fail("no sequence for this test");
          end
        end
      endcase
      board.close_dumps();
    end
    $display("PASS");
    $finish;
  end

  // ==========================================================================
  // Acquisition and scenario tests
  // ==========================================================================
  `include "sal_acq_tests.svh"
  `include "sal_lock_tests.svh"
  `include "sal_scenario_tests.svh"
  `include "sal_search_tests.svh"
  `include "sal_seed_tests.svh"
  `include "sal_seed_wrap_tests.svh"
  `include "sal_mirror_tests.svh"
  `include "sal_enable_tests.svh"
  `include "sal_reset_sweep_tests.svh"
  `include "sal_noise_return_tests.svh"
  `include "sal_sink_reset_tests.svh"

`ifdef SAL_COVER
  `include "sal_cover.svh"
`endif

endmodule
