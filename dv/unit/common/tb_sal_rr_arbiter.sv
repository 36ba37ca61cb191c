// ============================================================================
// tb_sal_rr_arbiter.sv: random round-robin arbiter test with fairness check
// ============================================================================

module tb_sal_rr_arbiter #(
    parameter int unsigned N = 16
);

  localparam int unsigned INDEX_WIDTH = $clog2(N);
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned PHASE_CYCLES = 500;
  localparam int unsigned RESET_PERMILLE = 2;

  logic                   clk;
  logic                   rst_n;
  logic [          N-1:0] req;
  logic                   advance;
  logic                   grant_valid;
  logic [INDEX_WIDTH-1:0] grant_index;
  logic [          N-1:0] grant_onehot;

  sal_rr_arbiter #(
      .N(N)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req),
      .advance     (advance),
      .grant_valid (grant_valid),
      .grant_index (grant_index),
      .grant_onehot(grant_onehot)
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
  // The model scans from the requester after the last accepted grant.
  int unsigned next_first;
  int unsigned waits          [N];
  int unsigned longest_wait;
  int unsigned grants;
  int unsigned resets;
  int unsigned wrapped_grants;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int expected_grant();
    for (int unsigned offset = 0; offset < N; offset++) begin
      if (req[(next_first+offset)%N]) begin
        return int'((next_first + offset) % N);
      end
    end
    return -1;
  endfunction

  task automatic check_grant(input int unsigned cycle);
    int expected;
    expected = expected_grant();
    if (expected < 0) begin
      if (grant_valid !== 1'b0 || grant_onehot !== '0) begin
        $fatal(1, "FAIL: cycle %0d grant without request", cycle);
      end
    end else if (grant_valid !== 1'b1 || grant_index !== INDEX_WIDTH'(expected)
                 || grant_onehot !== (N'(1) << expected)) begin
      $fatal(1, "FAIL: cycle %0d req %b pointer %0d grant %b/%0d/%b, model %0d", cycle, req,
             next_first, grant_valid, grant_index, grant_onehot, expected);
    end
  endtask

  // Requests held until served count the grants given to others meanwhile.
  task automatic accept_grant(input int unsigned granted);
    for (int unsigned index = 0; index < N; index++) begin
      if (index != granted && req[index]) begin
        waits[index]++;
        if (waits[index] > longest_wait) begin
          longest_wait = waits[index];
        end
        if (waits[index] > N - 1) begin
          $fatal(1, "FAIL: requester %0d passed over %0d times", index, waits[index]);
        end
      end
    end
    waits[granted] = 0;
    if (granted < next_first) begin
      wrapped_grants++;
    end
    next_first = (granted + 1) % N;
    grants++;
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned         seed;
    int unsigned         phase;
    int unsigned         density;
    bit                  held;
    bit                  first_after_reset;
    logic        [N-1:0] served;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n = 1'b1;
    req = '0;
    advance = 1'b0;
    next_first = 0;
    served = '0;
    first_after_reset = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      phase = cycle / PHASE_CYCLES;
      held = phase % 2 == 0;
      density = (phase * 37) % 101;

      // Requests: held ones stay up until accepted, free ones change at random
      for (int unsigned index = 0; index < N; index++) begin
        if (!held || !req[index] || served[index]) begin
          req[index] = chance(density);
        end
        if (!req[index]) begin
          waits[index] = 0;
        end
      end

      // Reset in mid-traffic
      if ($urandom_range(999) < RESET_PERMILLE) begin
        rst_n = 1'b0;
        resets++;
        next_first = 0;
        advance = 1'b0;
        served = '0;
        repeat ($urandom_range(
            3, 1
        )) begin
          @(negedge clk);
          req = N'($urandom());
        end
        for (int unsigned index = 0; index < N; index++) begin
          waits[index] = 0;
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end

      #1;
      check_grant(cycle);
      advance = grant_valid && (first_after_reset || chance(70));
      first_after_reset = 1'b0;
      served = advance ? grant_onehot : '0;
      if (advance) begin
        accept_grant(unsigned'(expected_grant()));
      end

      @(negedge clk);
    end

    $display("grants %0d wrapped %0d resets %0d longest wait %0d", grants, wrapped_grants, resets,
             longest_wait);
    if (longest_wait != N - 1 || wrapped_grants == 0 || resets == 0) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    $display("PASS");
    $finish;
  end

endmodule
