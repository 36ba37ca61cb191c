// ============================================================================
// sal_tb_harness.sv: block, ports, clock and reset of the testbenches
// ============================================================================

module sal_tb_harness #(
    parameter realtime CLOCK_HALF = 1.5ns,
    parameter realtime RESET_SKEW = 0.5ns,
    parameter int unsigned APB_WAIT_LIMIT = 64
);

  timeunit 1ns; timeprecision 1ps;

  import sal_pkg::*;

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
  logic            credit_clear;
  logic            credit_restart;

  logic            irq;

  sal_apb_if #(.WAIT_LIMIT(APB_WAIT_LIMIT)) apb (.clk(clk));

  // Low unless a bench resets its sink
  initial credit_clear = 1'b0;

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
      .credit_clear  (credit_clear),
      .credit_restart(credit_restart),
      .psel          (apb.psel),
      .penable       (apb.penable),
      .pwrite        (apb.pwrite),
      .paddr         (apb.paddr),
      .pwdata        (apb.pwdata),
      .pstrb         (apb.pstrb),
      .pprot         (apb.pprot),
      .prdata        (apb.prdata),
      .pready        (apb.pready),
      .pslverr       (apb.pslverr),
      .irq           (irq)
  );

  // Handshake outputs as the block holds them in reset
  function automatic bit ports_idle();
    return s_axis_tready === 1'b0 && m_axis_tvalid === 1'b0 && credit_ready === 1'b0
        && apb.pready === 1'b0 && credit_restart === 1'b1;
  endfunction

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  string           label = "bench";
  longint unsigned cycle_limit = '1;

  // Names the run in failure messages and arms the watchdog
  function automatic void start(input string name, input longint unsigned max_cycles);
    label = name;
    apb.label = name;
    cycle_limit = max_cycles;
  endfunction

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = !clk;
  end

  initial begin : watchdog
    longint unsigned edges;
    edges = 0;
    forever begin
      @(posedge clk);
      edges++;
      if (edges > cycle_limit) begin
        $fatal(1, "FAIL: %s: watchdog expired after %0d cycles", label, cycle_limit);
      end
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================
  // The reset is asserted away from a clock edge, RESET_SKEW after the call,
  // and released with the edge that ends the given number of cycles.
  task automatic assert_reset();
    #(RESET_SKEW);
    rst_n = 1'b0;
  endtask

  task automatic release_reset(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

endmodule
