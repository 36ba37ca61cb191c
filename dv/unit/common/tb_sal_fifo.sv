// ============================================================================
// tb_sal_fifo.sv: random FIFO test against a queue model
// ============================================================================

module tb_sal_fifo #(
    parameter int unsigned DEPTH = 5
);

  localparam int unsigned DATA_WIDTH = 16;
  localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned PHASE_CYCLES = 400;
  localparam int unsigned FLUSH_PERMILLE = 8;
  localparam int unsigned RESET_PERMILLE = 2;

  typedef logic [DATA_WIDTH-1:0] data_t;

  // Push and pop percentages of each traffic phase
  localparam int unsigned PHASES = 5;
  localparam int unsigned PHASE_WIDTH = $clog2(PHASES);
  localparam int unsigned PUSH_PERCENT[PHASES] = '{50, 90, 20, 100, 70};
  localparam int unsigned POP_PERCENT[PHASES] = '{50, 20, 90, 100, 30};

  logic                    clk;
  logic                    rst_n;
  logic                    flush;
  logic                    push;
  data_t                   push_data;
  logic                    pop;
  data_t                   pop_data;
  logic                    full;
  logic                    empty;
  logic  [COUNT_WIDTH-1:0] count;

  sal_fifo #(
      .data_t(data_t),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Model and checks
  // ==========================================================================
  data_t       model       [$];
  int unsigned pushes;
  int unsigned pops;
  int unsigned flushes;
  int unsigned resets;
  int unsigned full_cycles;
  int unsigned full_pushes;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic check_outputs(input int unsigned cycle);
    if (count !== COUNT_WIDTH'(model.size())) begin
      $fatal(1, "FAIL: cycle %0d count %0d, model %0d", cycle, count, model.size());
    end
    if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH)) begin
      $fatal(1, "FAIL: cycle %0d empty %b full %b, model size %0d", cycle, empty, full,
             model.size());
    end
    if (model.size() != 0 && pop_data !== model[0]) begin
      $fatal(1, "FAIL: cycle %0d pop_data %h, model %h", cycle, pop_data, model[0]);
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned                   seed;
    logic        [PHASE_WIDTH-1:0] phase;
    bit                            first_after_reset;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n = 1'b1;
    flush = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    first_after_reset = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      phase = PHASE_WIDTH'((cycle / PHASE_CYCLES) % PHASES);
      check_outputs(cycle);

      // Reset in mid-traffic, with requests still driven
      if ($urandom_range(999) < RESET_PERMILLE) begin
        rst_n = 1'b0;
        model.delete();
        resets++;
        repeat ($urandom_range(
            3, 1
        )) begin
          push = chance(50);
          pop = chance(50);
          flush = chance(10);
          push_data = DATA_WIDTH'($urandom());
          @(negedge clk);
          check_outputs(cycle);
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end

      // Requests for the next edge
      flush = ($urandom_range(999) < FLUSH_PERMILLE) && !first_after_reset;
      pop = !empty && chance(POP_PERCENT[phase]);
      push = (!full || pop) && (first_after_reset || chance(PUSH_PERCENT[phase]));
      push_data = DATA_WIDTH'($urandom());
      first_after_reset = 1'b0;

      if (full) begin
        full_cycles++;
        if (push) begin
          full_pushes++;
        end
      end

      if (flush) begin
        model.delete();
        flushes++;
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) begin
          model.push_back(push_data);
          pushes++;
        end
      end

      @(negedge clk);
    end

    push = 1'b0;
    pop  = 1'b0;
    check_outputs(CYCLES);

    $display("pushes %0d pops %0d flushes %0d resets %0d full cycles %0d pushes when full %0d",
             pushes, pops, flushes, resets, full_cycles, full_pushes);
    if (full_pushes == 0 || flushes == 0 || resets == 0) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    $display("PASS");
    $finish;
  end

endmodule
