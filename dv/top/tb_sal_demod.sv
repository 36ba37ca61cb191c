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
  localparam int unsigned APB_TIMEOUT = 64;
  localparam longint unsigned DRAIN_TIMEOUT = 50000;
  localparam int unsigned IDLE_CYCLES = 3000;
  localparam longint unsigned DEFAULT_MAX_CYCLES = 1000000;

  // ==========================================================================
  // Block and ports
  // ==========================================================================
  logic            clk;
  logic            rst_n;

  logic            s_axis_tvalid;
  logic            s_axis_tready;
  logic [    31:0] s_axis_tdata;
  logic [CH_W-1:0] s_axis_tdest;

  logic            m_axis_tvalid;
  logic            m_axis_tready;
  logic [    31:0] m_axis_tdata;
  logic            m_axis_tuser;
  logic [CH_W-1:0] m_axis_tdest;

  logic            credit_valid;
  logic            credit_ready;
  logic [CH_W-1:0] credit_dest;
  logic            credit_restart;

  logic            psel;
  logic            penable;
  logic            pwrite;
  logic [    11:0] paddr;
  logic [    31:0] pwdata;
  logic [     3:0] pstrb;
  logic [     2:0] pprot;
  logic [    31:0] prdata;
  logic            pready;
  logic            pslverr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic            irq;
  /* verilator lint_on UNUSEDSIGNAL */

  sal_demod dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tready (s_axis_tready),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tdest  (s_axis_tdest),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .credit_valid  (credit_valid),
      .credit_ready  (credit_ready),
      .credit_dest   (credit_dest),
      .credit_restart(credit_restart),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq)
  );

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
  sal_stim_channel            stim        [NUM_CHANNELS];
  logic            [    15:0] enabled;

  // m_axis stability
  bit                         beat_held;
  logic            [    31:0] held_data;
  logic                       held_user;
  logic            [CH_W-1:0] held_dest;

  function automatic void fail(input string message);
    $fatal(1, "FAIL: test %s seed %0d cycle %0d: %s", test_name, seed, cycle, message);
  endfunction

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = !clk;
  end

  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      $fatal(1, "FAIL: test %s seed %0d: watchdog expired after %0d cycles", test_name, seed,
             max_cycles);
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // Signals are driven after a rising edge and sampled at the next one, so
  // any number of wait states is handled.
  task automatic apb_access(input bit write, input logic [11:0] address,
                            input logic [31:0] write_data, output logic [31:0] read_data,
                            output logic error);
    int unsigned waits;
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write_data;
    pstrb   <= 4'hF;
    pprot   <= 3'b000;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > APB_TIMEOUT) begin
        fail($sformatf("APB access to 0x%03h never completed", address));
      end
    end while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        error;
    apb_access(1'b1, address, data, unused_data, error);
    if (error !== 1'b0) begin
      fail($sformatf("APB write 0x%08h to 0x%03h returned pslverr", data, address));
    end
  endtask

  task automatic apb_read(input logic [11:0] address, output logic [31:0] data);
    logic error;
    apb_access(1'b0, address, 32'h0, data, error);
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
      if (dut.slot.valid && dut.slot.channel == chan_t'(c)) begin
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

      if (dut.pick.valid && dut.pick.channel == chan_t'(c)) begin
        picked[c]  = waiting[c];
        waiting[c] = 1'b0;
      end

      has_data = dut.t2_count[c] >= 2;
      ready = has_data && dut.out_credit[c];
      if (dut.retire.valid && dut.retire.channel == chan_t'(c)) begin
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
  // Cycle process
  // ==========================================================================
  // Runs at every rising edge on the values of the cycle that ends there, and
  // drives the inputs of the next cycle.
  task automatic on_clock();
    chan_t        channel;
    logic  [31:0] data;
    bit           valid;
    bit           idle;

    // Flops behind the reset synchronizer may reset only at the first edges
    if (!rst_n) begin
      reset_edges++;
      idle = s_axis_tready === 1'b0 && m_axis_tvalid === 1'b0 && credit_ready === 1'b0
          && pready === 1'b0 && credit_restart === 1'b1;
      if (reset_edges > RESET_SETTLE && !idle) begin
        fail("port handshakes not idle in reset");
      end
      return;
    end

    // Samples
    if (s_axis_tvalid && s_axis_tready) begin
      board.add_sample(s_axis_tdest, s_axis_tdata, cycle);
      source.accepted();
    end

    // Symbols
    if (beat_held && (m_axis_tvalid !== 1'b1 || m_axis_tdata !== held_data
                      || m_axis_tuser !== held_user || m_axis_tdest !== held_dest)) begin
      fail("m_axis beat changed before it transferred");
    end
    if (m_axis_tvalid && m_axis_tready) begin
      if (!sink.take_beat(m_axis_tdest)) begin
        fail($sformatf("beat for channel %0d without a sink credit", m_axis_tdest));
      end
      board.check_beat(m_axis_tdest, m_axis_tdata, m_axis_tuser, cycle);
    end
    beat_held = m_axis_tvalid && !m_axis_tready;
    held_data = m_axis_tdata;
    held_user = m_axis_tuser;
    held_dest = m_axis_tdest;

    // Credits
    if (credit_valid && credit_ready) begin
      sink.take_credit(credit_dest);
    end
    sink.restart(credit_restart);
    sink.consume();

    measure();

    // Next cycle
    source.tick();
    valid = source.present(channel, data);
    s_axis_tvalid <= valid;
    s_axis_tdest  <= channel;
    s_axis_tdata  <= data;
    m_axis_tready <= sink.tready();
    valid = sink.credit(channel);
    credit_valid <= valid;
    credit_dest  <= channel;
  endtask

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      if (env_ready) begin
        on_clock();
      end
    end
  end

  // ==========================================================================
  // Test sequence
  // ==========================================================================
  task automatic configure_profile();
    case (test_name)
      "smoke": begin
        case_name = "smoke";
      end
      "mix16", "solo": begin
        case_name = "mix16";
        sink.consume_percent = 25;
        sink.stall_permille = 1;
        sink.stall_min = 100;
        sink.stall_max = 400;
        sink.credit_gap_percent = 20;
      end
      default: begin
        $fatal(1, "FAIL: unknown test '%s'", test_name);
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
    s_axis_tvalid = 1'b0;
    s_axis_tdata  = '0;
    s_axis_tdest  = '0;
    m_axis_tready = 1'b0;
    credit_valid  = 1'b0;
    credit_dest   = '0;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;

    // A falling edge applies the asynchronous reset whatever the initial state
    #(CLOCK_HALF / 2) rst_n = 1'b0;
    env_ready = 1'b1;
    repeat (RESET_CYCLES + test_rng.below(8)) @(posedge clk);
    rst_n <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > READY_TIMEOUT) begin
        fail("s_axis_tready never rose after reset");
      end
    end while (s_axis_tready !== 1'b1);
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
      @(posedge clk);
    end
    waits = 0;
    while (board.outstanding() != 0) begin
      @(posedge clk);
      waits++;
      if (waits > DRAIN_TIMEOUT) begin
        fail($sformatf(
             "%0d symbols still missing after %0d cycles of drain",
             board.outstanding(),
             DRAIN_TIMEOUT
             ));
      end
    end
    repeat (IDLE_CYCLES) @(posedge clk);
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
    rst_n = 1'b1;
    slots = 0;
    slot_gap_min = '1;
    slot_gap_max = 0;
    turnaround_backlog_max = 0;
    data_wait_max = 0;
    ready_wait_max = 0;
    beat_held = 1'b0;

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

    reset_block();
    enable_channels();
    $display("test %s seed %0d stimulus %s channels 0x%04h", test_name, seed, stim_dir, enabled);
    run_traffic();
    check_counters();
    board.close_dumps();
    print_measurements();
    $display("PASS");
    $finish;
  end

endmodule
