// ============================================================================
// tb_sal_ingress.sv: ingress sample order test on packed partitions
// ============================================================================

module tb_sal_ingress;

  import sal_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned PHASES = 12;
  localparam int unsigned PHASE_CYCLES = 12000;
  localparam int unsigned MODE_CYCLES = 400;
  localparam int unsigned DRAIN_CYCLES = 3000;
  localparam int unsigned SIZE_MIN = 16;
  localparam int unsigned SIZE_MAX = 120;
  localparam int unsigned WATCHDOG_CYCLES = PHASES * (PHASE_CYCLES + DRAIN_CYCLES + 100) + 1000;
  localparam int unsigned PIPE = SAMPLE_RD_LATENCY;
  localparam int unsigned DUE = SAMPLE_RD_LATENCY - 1;

  // ==========================================================================
  // Ingress
  // ==========================================================================
  logic                               clk;
  logic                               rst_n;
  sal_cfg_t                           cfg;
  chan_ctl_t                          chan_ctl;
  logic                               s_axis_tvalid;
  logic                               s_axis_tready;
  logic            [            31:0] s_axis_tdata;
  logic            [        CH_W-1:0] s_axis_tdest;
  sample_req_t                        sample_req;
  sample_rsp_t                        sample_rsp;
  logic            [NUM_CHANNELS-1:0] avail;
  logic            [NUM_CHANNELS-1:0] fill_high;
  ingress_events_t                    events;

  sal_ingress dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .chan_ctl     (chan_ctl),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tdest (s_axis_tdest),
      .sample_req   (sample_req),
      .sample_rsp   (sample_rsp),
      .avail        (avail),
      .fill_high    (fill_high),
      .events       (events)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  int unsigned cycle;
  int unsigned seed;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  function automatic void fail(input string message);
    $fatal(1, "FAIL: seed %0d cycle %0d: %s", seed, cycle, message);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // ==========================================================================
  // Model
  // ==========================================================================
  // Each sample carries its channel and a sequence number. A sample sent in
  // one cycle is dropped when its channel's overflow event shows two cycles
  // later, and is otherwise queued as the next sample its channel must pop.
  // Entry k of the pipelines below was driven k + 1 steps ago.
  logic            [            31:0] expected                 [NUM_CHANNELS] [$];
  int unsigned                        sequence_number          [NUM_CHANNELS];

  bit                                 sent_valid               [        PIPE];
  chan_t                              sent_channel             [        PIPE];
  logic            [            31:0] sent_data                [        PIPE];
  bit                                 popped_valid             [        PIPE];
  logic            [            31:0] popped_data              [        PIPE];

  int unsigned                        send_percent;
  int unsigned                        pop_percent;
  logic            [NUM_CHANNELS-1:0] send_channels;
  logic            [NUM_CHANNELS-1:0] pop_channels;

  longint unsigned                    samples_sent;
  longint unsigned                    samples_popped;
  longint unsigned                    overflows;
  longint unsigned                    stage_reads;
  longint unsigned                    stage_reads_during_write;
  longint unsigned                    first_reads;
  longint unsigned                    fill_high_cycles;
  longint unsigned                    odd_base_partitions;
  longint unsigned                    shared_words;

  function automatic chan_t random_channel(input logic [NUM_CHANNELS-1:0] allowed);
    int unsigned start;
    start = $urandom_range(NUM_CHANNELS - 1);
    for (int unsigned step = 0; step < NUM_CHANNELS; step++) begin
      if (allowed[(start+step)%NUM_CHANNELS]) begin
        return chan_t'((start + step) % NUM_CHANNELS);
      end
    end
    return chan_t'(start);
  endfunction

  function automatic logic [NUM_CHANNELS-1:0] random_channel_set();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return NUM_CHANNELS'(1) << $urandom_range(NUM_CHANNELS - 1);
      default:
      return NUM_CHANNELS'($urandom()) | (NUM_CHANNELS'(1) << $urandom_range(NUM_CHANNELS - 1));
    endcase
  endfunction

  // Partitions in random order, packed with gaps of zero or one sample so
  // that many words hold the end of one partition and the start of the next
  task automatic place_partitions();
    int unsigned order[NUM_CHANNELS];
    int unsigned size[NUM_CHANNELS];
    int unsigned address;
    int unsigned previous_end;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      order[c] = c;
      size[c]  = $urandom_range(SIZE_MAX, SIZE_MIN);
    end
    order.shuffle();
    address = $urandom_range(3);
    foreach (order[k]) begin
      cfg.stat[order[k]].part_base = SAMPLE_ADDR_W'(address);
      cfg.stat[order[k]].part_size = PART_SIZE_W'(size[order[k]]);
      if (address % 2 == 1) begin
        odd_base_partitions++;
        if (k > 0 && previous_end == address) begin
          shared_words++;
        end
      end
      previous_end = address + size[order[k]];
      address = previous_end + $urandom_range(1);
    end
    if (address > SAMPLE_RAM_DEPTH) begin
      fail($sformatf("partitions end at %0d", address));
    end
  endtask

  // ==========================================================================
  // Checks and stimulus, one step per cycle
  // ==========================================================================
  task automatic step(input bit traffic, input bit popping);
    chan_t channel;

    // Response to the pop of two cycles ago
    if (sample_rsp.valid != popped_valid[DUE]) begin
      fail($sformatf("response valid %0b, expected %0b", sample_rsp.valid, popped_valid[DUE]));
    end
    if (sample_rsp.valid && sample_rsp.sample != popped_data[DUE]) begin
      fail($sformatf("sample %h, expected %h", sample_rsp.sample, popped_data[DUE]));
    end

    // Fate of the sample sent two cycles ago
    if (events.discard != '0) begin
      fail($sformatf("discard events %h on enabled channels", events.discard));
    end
    if (sent_valid[DUE]) begin
      if (events.overflow != '0 && events.overflow != NUM_CHANNELS'(1) << sent_channel[DUE]) begin
        fail($sformatf(
             "overflow events %h for a sample of channel %0d", events.overflow, sent_channel[DUE]));
      end
      if (events.overflow[sent_channel[DUE]]) begin
        overflows++;
      end else begin
        expected[sent_channel[DUE]].push_back(sent_data[DUE]);
      end
    end else if (events.overflow != '0) begin
      fail($sformatf("overflow events %h without a sample", events.overflow));
    end

    for (int unsigned stage = PIPE - 1; stage > 0; stage--) begin
      sent_valid[stage]   = sent_valid[stage-1];
      sent_channel[stage] = sent_channel[stage-1];
      sent_data[stage]    = sent_data[stage-1];
      popped_valid[stage] = popped_valid[stage-1];
      popped_data[stage]  = popped_data[stage-1];
    end

    // Pop
    sample_req = '0;
    popped_valid[0] = 1'b0;
    if (popping && (avail & pop_channels) != '0 && chance(pop_percent)) begin
      channel = random_channel(avail & pop_channels);
      if (expected[channel].size() == 0) begin
        fail($sformatf("channel %0d shows avail with no sample queued", channel));
      end
      sample_req.valid   = 1'b1;
      sample_req.channel = channel;
      popped_valid[0]    = 1'b1;
      popped_data[0]     = expected[channel].pop_front();
      samples_popped++;
    end

    // Send
    sent_valid[0] = 1'b0;
    s_axis_tvalid = 1'b0;
    if (traffic && chance(send_percent)) begin
      if (!s_axis_tready) begin
        fail("tready low after reset");
      end
      channel = random_channel(send_channels);
      s_axis_tvalid = 1'b1;
      s_axis_tdest = channel;
      s_axis_tdata = {channel, 28'(sequence_number[channel])};
      sequence_number[channel]++;
      sent_valid[0] = 1'b1;
      sent_channel[0] = channel;
      sent_data[0] = s_axis_tdata;
      samples_sent++;
    end

    @(negedge clk);
    cycle++;
  endtask

  // Cases of the sample store, seen from inside the ingress
  always @(posedge clk) begin
    if (rst_n && dut.sample_req.valid) begin
      if (dut.read_staged) begin
        stage_reads <= stage_reads + 1;
        if (dut.write_valid && dut.write_channel == dut.sample_req.channel) begin
          stage_reads_during_write <= stage_reads_during_write + 1;
        end
      end
      if (dut.read_first_odd) begin
        first_reads <= first_reads + 1;
      end
    end
    if (rst_n && fill_high != '0) begin
      fill_high_cycles <= fill_high_cycles + 1;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cycle = 0;
    samples_sent = 0;
    samples_popped = 0;
    overflows = 0;
    stage_reads = 0;
    stage_reads_during_write = 0;
    first_reads = 0;
    fill_high_cycles = 0;
    odd_base_partitions = 0;
    shared_words = 0;
    cfg = '0;
    chan_ctl = '0;
    sample_req = '0;
    s_axis_tvalid = 1'b0;
    s_axis_tdata = '0;
    s_axis_tdest = '0;
    send_percent = 0;
    pop_percent = 0;
    send_channels = '1;
    pop_channels = '1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      sequence_number[c] = 0;
    end
    for (int unsigned stage = 0; stage < PIPE; stage++) begin
      sent_valid[stage]   = 1'b0;
      popped_valid[stage] = 1'b0;
    end
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned phase = 0; phase < PHASES; phase++) begin
      // Disable and reset every channel, then place new partitions
      chan_ctl.active = '0;
      chan_ctl.chan_reset = '1;
      step(1'b0, 1'b0);
      chan_ctl.chan_reset = '0;
      place_partitions();
      step(1'b0, 1'b0);
      chan_ctl.active = '1;
      step(1'b0, 1'b0);

      // Rates and channel sets change every few hundred cycles, from empty
      // partitions popped at once to full ones that overflow
      for (int unsigned count = 0; count < PHASE_CYCLES; count++) begin
        if (count % MODE_CYCLES == 0) begin
          case ($urandom_range(
              4
          ))
            0: begin
              send_percent = 100;
              pop_percent  = 100;
            end
            1: begin
              send_percent = 100;
              pop_percent  = 0;
            end
            2: begin
              send_percent = 20;
              pop_percent  = 100;
            end
            default: begin
              send_percent = $urandom_range(100, 30);
              pop_percent  = $urandom_range(100, 30);
            end
          endcase
          send_channels = random_channel_set();
          pop_channels  = random_channel_set();
        end
        step(1'b1, 1'b1);
      end

      // Drain
      pop_percent  = 100;
      pop_channels = '1;
      for (int unsigned count = 0; count < DRAIN_CYCLES; count++) begin
        step(1'b0, 1'b1);
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (expected[c].size() != 0 || avail[c]) begin
          fail($sformatf("channel %0d holds %0d samples after the drain", c, expected[c].size()));
        end
      end
    end

    $display("sent %0d popped %0d overflows %0d", samples_sent, samples_popped, overflows);
    $display("odd bases %0d shared words %0d", odd_base_partitions, shared_words);
    $display("cycles with a partition three quarters full %0d", fill_high_cycles);
    $display("stage reads %0d during the partner's write %0d first-sample reads %0d", stage_reads,
             stage_reads_during_write, first_reads);
    if (overflows == 0 || fill_high_cycles == 0 || stage_reads_during_write == 0 || first_reads == 0 || shared_words == 0)
    begin
      fail("stimulus missed a case");
    end
    $display("PASS");
    $finish;
  end

endmodule
