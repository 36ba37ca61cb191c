// ============================================================================
// tb_sal_netlist_smoke.sv: netlist traffic test against model symbols
// ============================================================================

`timescale 1ns / 1ps

module tb_sal_netlist_smoke;

  localparam realtime SETTLE = 0.75ns;
  localparam int unsigned NUM_CHANNELS = 16;
  localparam int unsigned READY_TIMEOUT = 16;
  localparam int unsigned SINK_CREDITS = 8;
  localparam longint unsigned SYMBOL_TIMEOUT = 4000;
  localparam int unsigned IDLE_CYCLES = 200;
  localparam longint unsigned PROGRESS_CYCLES = 500;

  localparam logic [11:0] REG_ENABLE = 12'h004;
  localparam logic [11:0] REG_ADMIT_ERR = 12'h02C;
  localparam logic [11:0] REG_PART_ERR = 12'h030;
  localparam logic [11:0] REG_CHAN_BASE = 12'h100;
  localparam logic [11:0] REG_CHAN_STRIDE = 12'h040;
  localparam logic [11:0] REG_CFG0 = 12'h00;
  localparam logic [11:0] REG_CFG1 = 12'h04;
  localparam logic [11:0] REG_CFG2 = 12'h08;
  localparam logic [11:0] REG_ACTIVE0 = 12'h0C;
  localparam logic [11:0] REG_PART = 12'h18;
  localparam logic [11:0] REG_FRONT = 12'h1C;
  localparam logic [11:0] REG_CNT_OVERFLOW = 12'h20;
  localparam logic [11:0] REG_CNT_DISCARD = 12'h24;
  localparam logic [11:0] REG_CNT_DROP = 12'h28;

  // ==========================================================================
  // Block and ports
  // ==========================================================================
  `include "sal_netlist_ports.svh"

  // Netlist or RTL
  sal_demod dut (.*);

  // ==========================================================================
  // Cycle count
  // ==========================================================================
  longint unsigned cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
    end
  end

  // ==========================================================================
  // Errors
  // ==========================================================================
  int unsigned errors;

  task automatic error(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endtask

  // ==========================================================================
  // Vectors
  // ==========================================================================
  string              vector_dir;
  int unsigned        beat_gap;
  bit                 active        [NUM_CHANNELS];
  logic        [31:0] reg_cfg0      [NUM_CHANNELS];
  logic        [31:0] reg_cfg1      [NUM_CHANNELS];
  logic        [31:0] reg_cfg2      [NUM_CHANNELS];
  logic        [31:0] reg_part      [NUM_CHANNELS];
  logic        [31:0] reg_front     [NUM_CHANNELS];
  int unsigned        expected_count[NUM_CHANNELS];
  int                 expect_file   [NUM_CHANNELS];
  int                 sample_file;

  // Returns the handle rather than writing an output argument, because
  // Icarus drops a task's output to an array element.
  function automatic int open_or_fail(input string path);
    int handle;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $fatal(1, "FAIL: cannot read %s", path);
    end
    return handle;
  endfunction

  task automatic load_setup();
    int                 handle;
    int                 fields;
    int unsigned        channel;
    int unsigned        count;
    logic        [31:0] words   [5];

    for (int c = 0; c < NUM_CHANNELS; c++) begin
      active[c] = 1'b0;
      expected_count[c] = 0;
      expect_file[c] = 0;
    end
    handle = open_or_fail({vector_dir, "/setup.txt"});
    fields = $fscanf(handle, "gap %d\n", beat_gap);
    if (fields != 1 || beat_gap == 0) begin
      $fatal(1, "FAIL: setup.txt has no gap line");
    end
    forever begin
      fields = $fscanf(
          handle,
          "channel %d %h %h %h %h %h %d\n",
          channel,
          words[0],
          words[1],
          words[2],
          words[3],
          words[4],
          count
      );
      if (fields < 0) begin
        break;
      end
      if (fields != 7 || channel >= NUM_CHANNELS) begin
        $fatal(1, "FAIL: unreadable channel line in setup.txt (%0d fields)", fields);
      end
      active[channel] = 1'b1;
      reg_cfg0[channel] = words[0];
      reg_cfg1[channel] = words[1];
      reg_cfg2[channel] = words[2];
      reg_part[channel] = words[3];
      reg_front[channel] = words[4];
      expected_count[channel] = count;
      expect_file[channel] = open_or_fail($sformatf("%s/expect_ch%02d.txt", vector_dir, channel));
    end
    $fclose(handle);
    sample_file = open_or_fail({vector_dir, "/samples.txt"});
  endtask

  // ==========================================================================
  // APB
  // ==========================================================================
  // Inputs change at falling edges. The outputs are sampled SETTLE later, so
  // what is seen is what the next rising edge takes.
  task automatic apb_access(input logic write, input logic [11:0] address, input logic [31:0] data,
                            output logic [31:0] read_data, output logic read_error);
    int unsigned waits;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      #(SETTLE);
      if (pready === 1'b1) begin
        break;
      end
      waits++;
      if (waits > APB_TIMEOUT) begin
        error($sformatf("APB access to 0x%03h never completed", address));
        break;
      end
      @(negedge clk);
    end
    read_data  = prdata;
    read_error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] address, input logic [31:0] data);
    logic [31:0] unused_data;
    logic        read_error;
    apb_access(1'b1, address, data, unused_data, read_error);
    if (read_error !== 1'b0) begin
      error($sformatf("write of 0x%08h to 0x%03h returned pslverr %b", data, address, read_error));
    end
  endtask

  task automatic apb_expect(input logic [11:0] address, input logic [31:0] want, input string name);
    logic [31:0] got;
    logic        read_error;
    apb_access(1'b0, address, '0, got, read_error);
    if (got !== want || read_error !== 1'b0) begin
      error($sformatf(
            "%s reads 0x%08h with pslverr %b, expected 0x%08h", name, got, read_error, want));
    end
  endtask

  function automatic logic [11:0] chan_reg(input logic [3:0] channel, input logic [11:0] offset);
    return REG_CHAN_BASE + 12'(channel) * REG_CHAN_STRIDE + offset;
  endfunction

  // ==========================================================================
  // Sample source
  // ==========================================================================
  // One beat every beat_gap cycles, held until accepted
  bit          source_on;
  bit          source_done;
  int unsigned samples_sent;

  initial begin
    int unsigned        wait_cycles;
    int                 fields;
    logic        [ 3:0] dest;
    logic        [31:0] data;
    bit                 sample_taken;

    source_on = 1'b0;
    source_done = 1'b0;
    samples_sent = 0;
    wait_cycles = 0;
    sample_taken = 1'b0;
    wait (source_on);
    forever begin
      @(negedge clk);
      if (sample_taken) begin
        s_axis_tvalid = 1'b0;
        samples_sent++;
      end
      if (wait_cycles != 0) begin
        wait_cycles--;
      end
      if (s_axis_tvalid === 1'b0 && wait_cycles == 0 && !source_done) begin
        fields = $fscanf(sample_file, "%h %h\n", dest, data);
        if (fields == 2) begin
          s_axis_tdest  = dest;
          s_axis_tdata  = data;
          s_axis_tvalid = 1'b1;
          wait_cycles   = beat_gap;
        end else begin
          source_done = 1'b1;
        end
      end

      #(SETTLE);
      sample_taken = s_axis_tvalid && s_axis_tready === 1'b1;
    end
  end

  // ==========================================================================
  // Sink and credits
  // ==========================================================================
  // The sink takes every beat and returns its credit at once, so a channel
  // never runs short of places.
  int unsigned     credits_owed    [NUM_CHANNELS];
  int unsigned     received        [NUM_CHANNELS];
  bit              sink_on;
  longint unsigned last_beat_cycle;

  function automatic int next_owed(input int unsigned after);
    for (int unsigned k = 1; k <= NUM_CHANNELS; k++) begin
      if (credits_owed[(after+k)%NUM_CHANNELS] != 0) begin
        return int'((after + k) % NUM_CHANNELS);
      end
    end
    return -1;
  endfunction

  task automatic check_beat();
    int unsigned        channel;
    int                 fields;
    logic               want_user;
    logic        [31:0] want_data;

    channel = 32'(m_axis_tdest);
    last_beat_cycle = cycle;
    if ($isunknown(m_axis_tdest)) begin
      error($sformatf("beat with unknown tdest %b", m_axis_tdest));
      return;
    end
    if ($isunknown(m_axis_tuser) || $isunknown(m_axis_tdata)) begin
      error($sformatf(
            "channel %0d beat with unknown bits: tuser %b tdata %b",
            channel,
            m_axis_tuser,
            m_axis_tdata
            ));
    end
    credits_owed[channel]++;
    if (!active[channel]) begin
      error($sformatf("beat for channel %0d, which is not enabled", channel));
      return;
    end
    if (received[channel] >= expected_count[channel]) begin
      error($sformatf(
            "channel %0d symbol %0d beyond the %0d expected",
            channel,
            received[channel],
            expected_count[channel]
            ));
      received[channel]++;
      return;
    end
    fields = $fscanf(expect_file[channel], "%h %h\n", want_user, want_data);
    if (fields != 2) begin
      error($sformatf("expected symbols of channel %0d end early", channel));
    end else if (m_axis_tuser !== want_user || m_axis_tdata !== want_data) begin
      error($sformatf(
            "channel %0d symbol %0d: tuser %b tdata %08h, model tuser %b tdata %08h",
            channel,
            received[channel],
            m_axis_tuser,
            m_axis_tdata,
            want_user,
            want_data
            ));
    end
    received[channel]++;
  endtask

  initial begin
    int unsigned last_credit;
    int          owed;
    bit          credit_taken;

    sink_on = 1'b0;
    credit_taken = 1'b0;
    last_beat_cycle = 0;
    last_credit = NUM_CHANNELS - 1;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      credits_owed[c] = 0;
      received[c] = 0;
    end
    wait (sink_on);

    // Free places after the restart
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        credits_owed[c] = SINK_CREDITS;
      end
    end
    forever begin
      @(negedge clk);
      if (credit_taken) begin
        credits_owed[credit_dest]--;
      end
      owed = next_owed(last_credit);
      if (owed >= 0) begin
        credit_valid = 1'b1;
        credit_dest  = 4'(owed);
        last_credit  = unsigned'(owed);
      end else begin
        credit_valid = 1'b0;
      end

      #(SETTLE);
      credit_taken = credit_valid && credit_ready === 1'b1;
      if (m_axis_tvalid === 1'b1) begin
        check_beat();
      end else if (m_axis_tvalid !== 1'b0) begin
        error($sformatf("m_axis_tvalid is %b", m_axis_tvalid));
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  function automatic int unsigned total_received();
    int unsigned total;
    total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      total += received[c];
    end
    return total;
  endfunction

  function automatic bit channels_done();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c] && received[c] < expected_count[c]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  initial begin
    logic [15:0] enabled;
    int unsigned symbols;
    int unsigned expected_total;
    longint unsigned start_cycle;
    longint unsigned traffic_cycle;
    longint unsigned next_report;

    errors = 0;
    if (!$value$plusargs("vectors=%s", vector_dir)) begin
      vector_dir = ".";
    end
    load_setup();

    rst_n = 1'b1;
    drive_idle();

    // Reset and restart. A falling edge applies the asynchronous reset
    // whatever the initial state.
    #(CLOCK_HALF / 2) rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned k = 0; k <= READY_TIMEOUT; k++) begin
      @(negedge clk);
      if (s_axis_tready === 1'b1 && credit_restart === 1'b0) begin
        break;
      end
      if (k == READY_TIMEOUT) begin
        $fatal(1, "FAIL: s_axis_tready %b credit_restart %b after reset", s_axis_tready,
               credit_restart);
      end
    end
    sink_on = 1'b1;
    start_cycle = cycle;

    // Configuration
    apb_expect(REG_ID, ID_VALUE, "ID");
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        apb_write(chan_reg(4'(c), REG_CFG0), reg_cfg0[c]);
        apb_write(chan_reg(4'(c), REG_CFG1), reg_cfg1[c]);
        apb_write(chan_reg(4'(c), REG_CFG2), reg_cfg2[c]);
        apb_write(chan_reg(4'(c), REG_PART), reg_part[c]);
        apb_write(chan_reg(4'(c), REG_FRONT), reg_front[c]);
      end
    end
    enabled = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        enabled[c] = 1'b1;
        apb_write(REG_ENABLE, 32'(enabled));
        apb_expect(chan_reg(4'(c), REG_ACTIVE0), reg_cfg0[c], $sformatf("ACTIVE0 of channel %0d", c
                   ));
      end
    end
    apb_expect(REG_ENABLE, 32'(enabled), "ENABLE");
    apb_expect(REG_ADMIT_ERR, 32'h0, "ADMIT_ERR");
    apb_expect(REG_PART_ERR, 32'h0, "PART_ERR");
    $display("configured %0d cycles after reset, channels 0x%04h, beat gap %0d",
             cycle - start_cycle, enabled, beat_gap);
    $fflush();

    // Traffic
    traffic_cycle = cycle;
    next_report = cycle + PROGRESS_CYCLES;
    source_on = 1'b1;
    last_beat_cycle = cycle;
    while (!(source_done && channels_done())) begin
      @(negedge clk);
      if (cycle >= next_report) begin
        $display("progress cycle %0d samples %0d symbols %0d", cycle, samples_sent,
                 total_received());
        next_report += PROGRESS_CYCLES;
        $fflush();
      end
      if (cycle - last_beat_cycle > SYMBOL_TIMEOUT) begin
        error($sformatf("no symbol for %0d cycles", SYMBOL_TIMEOUT));
        break;
      end
    end
    repeat (IDLE_CYCLES) @(negedge clk);

    // Counters and totals
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        apb_expect(chan_reg(4'(c), REG_CNT_OVERFLOW), 32'h0, $sformatf(
                   "CNT_OVERFLOW of channel %0d", c));
        apb_expect(chan_reg(4'(c), REG_CNT_DISCARD), 32'h0, $sformatf(
                   "CNT_DISCARD of channel %0d", c));
        apb_expect(chan_reg(4'(c), REG_CNT_DROP), 32'h0, $sformatf("CNT_DROP of channel %0d", c));
      end
    end
    symbols = 0;
    expected_total = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (active[c]) begin
        symbols += received[c];
        expected_total += expected_count[c];
        if (received[c] != expected_count[c]) begin
          error($sformatf(
                "channel %0d sent %0d symbols, model %0d", c, received[c], expected_count[c]));
        end
        $display("MEASURE symbols_ch%02d %0d", c, received[c]);
      end
    end
    $display("MEASURE samples %0d", samples_sent);
    $display("MEASURE symbols %0d of %0d", symbols, expected_total);
    $display("MEASURE cycles %0d", cycle);
    $display("MEASURE traffic_cycles %0d", cycle - traffic_cycle);
    if (irq !== 1'b0) begin
      error($sformatf("irq is %b with every interrupt masked", irq));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
