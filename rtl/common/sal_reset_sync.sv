// ============================================================================
// sal_reset_sync.sv: asynchronous-assert, synchronous-release reset
// ============================================================================

module sal_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] stage;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      stage <= '0;
    end else begin
      stage <= {stage[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = stage[STAGES-1];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  reset_follows_input :
  assert property (@(posedge clk) !rst_n_in |-> !rst_n_out);

  release_after_two_cycles :
  assert property (@(posedge clk) $rose(rst_n_out) |-> $past(rst_n_in) && $past(rst_n_in, 2));
`endif

endmodule
