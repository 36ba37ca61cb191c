// ============================================================================
// tb_sal_netlist_x.sv: netlist reset from X, control outputs known
// ============================================================================

`timescale 1ns / 1ps

module tb_sal_netlist_x;

  localparam int unsigned CHECK_CYCLES = 256;
  localparam int unsigned APB_START = 64;

  // ==========================================================================
  // Block and ports
  // ==========================================================================
  `include "sal_netlist_ports.svh"

  // Netlist or RTL
  sal_demod dut (.*);

  localparam string CONTROL_NAMES =
      "s_axis_tready m_axis_tvalid credit_ready credit_restart pready pslverr irq";

  wire [6:0] control = {
    s_axis_tready, m_axis_tvalid, credit_ready, credit_restart, pready, pslverr, irq
  };

  // ==========================================================================
  // Checks
  // ==========================================================================
  int unsigned errors;
  int unsigned unknown_cycles;
  int first_known_in_reset;

  function automatic void error(input string message);
    errors++;
    if (errors <= REPORT_LIMIT) begin
      $display("ERROR at %0t: %s", $realtime, message);
    end
  endfunction

  function automatic void check_known(input int unsigned cycle);
    if ($isunknown(control)) begin
      unknown_cycles++;
      error($sformatf("cycle %0d after reset: %s %b", cycle, CONTROL_NAMES, control));
    end
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Every input is driven from time zero and changes only at falling edges,
  // where the outputs of the cycle are sampled first.
  typedef enum {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_RELEASE,
    APB_DONE
  } apb_state_t;

  apb_state_t         apb_state;
  int unsigned        apb_waits;
  logic        [31:0] read_data;
  logic               read_error;

  initial begin
    errors = 0;
    unknown_cycles = 0;
    first_known_in_reset = -1;
    apb_state = APB_IDLE;
    apb_waits = 0;

    rst_n = 1'b0;
    drive_idle();

    for (int unsigned cycle = 0; cycle < RESET_CYCLES; cycle++) begin
      @(negedge clk);
      if (first_known_in_reset < 0 && !$isunknown(control)) begin
        first_known_in_reset = int'(cycle);
      end
    end
    rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_known(cycle);

      // One read of ID
      case (apb_state)
        APB_IDLE: begin
          if (cycle == APB_START) begin
            psel = 1'b1;
            paddr = REG_ID;
            apb_state = APB_SETUP;
          end
        end
        APB_SETUP: begin
          penable   = 1'b1;
          apb_state = APB_ACCESS;
        end
        APB_ACCESS: begin
          apb_waits++;
          if (pready === 1'b1) begin
            read_data  = prdata;
            read_error = pslverr;
            apb_state  = APB_RELEASE;
          end else if (apb_waits > APB_TIMEOUT) begin
            error("APB read of ID never completed");
            apb_state = APB_DONE;
          end
        end
        APB_RELEASE: begin
          psel = 1'b0;
          penable = 1'b0;
          apb_state = APB_DONE;
        end
        default: ;
      endcase
    end

    // Idle values of the interface after reset
    if (apb_state != APB_DONE) begin
      error("APB read of ID not finished");
    end else if (read_data !== ID_VALUE || read_error !== 1'b0) begin
      error($sformatf(
            "ID reads 0x%08h with pslverr %b, expected 0x%08h", read_data, read_error, ID_VALUE));
    end
    if (s_axis_tready !== 1'b1) begin
      error($sformatf("s_axis_tready is %b after reset, expected 1", s_axis_tready));
    end
    if (credit_restart !== 1'b0) begin
      error($sformatf("credit_restart is %b after reset, expected 0", credit_restart));
    end
    if (m_axis_tvalid !== 1'b0) begin
      error($sformatf("m_axis_tvalid is %b with no channel enabled", m_axis_tvalid));
    end

    $display("MEASURE first_known_reset_cycle %0d", first_known_in_reset);
    $display("MEASURE checked_cycles %0d", CHECK_CYCLES);
    $display("MEASURE unknown_cycles %0d", unknown_cycles);
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
