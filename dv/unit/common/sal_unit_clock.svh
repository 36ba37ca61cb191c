// ============================================================================
// sal_unit_clock.svh: unit testbench clock, watchdog and reset
// ============================================================================

// Included after the including module declares clk, rst_n and WATCHDOG_CYCLES
localparam int unsigned RESET_CYCLES = 4;

int unsigned cycle;

initial begin
  clk = 1'b0;
  forever #5 clk = !clk;
end

initial begin
  cycle = 0;
  forever begin
    @(posedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    end
  end
end

task automatic apply_reset();
  rst_n = 1'b0;
  repeat (RESET_CYCLES) @(negedge clk);
  rst_n = 1'b1;
endtask
