// ============================================================================
// sal_error_power.sv: shifted and clamped power of an error
// ============================================================================

module sal_error_power
  import sal_pkg::*;
#(
    parameter int unsigned POWER_W = ERR_POWER_W
) (
    input  logic                    clk,
    // Cycle 0
    input  cplx_t                   error,
    // Cycle 2: power shift of the constellation
    input  logic  [PWR_SHIFT_W-1:0] power_shift,
    // Cycle 3, registered: min((error.i^2 + error.q^2) >> power_shift, 2^POWER_W - 1)
    output logic  [    POWER_W-1:0] error_power
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned SQUARE_W = 2 * ERR_W;

  localparam logic [SQUARE_W-1:0] SQUARE_MAX = SQUARE_W'(1) << (SQUARE_W - 2);
  localparam logic [POWER_W-1:0] POWER_MAX = '1;

  if (POWER_W >= SQUARE_W) begin : g_width_check
    $error("sal_error_power: POWER_W %0d must be below %0d", POWER_W, SQUARE_W);
  end

  // ==========================================================================
  // Cycle 0: squares
  // ==========================================================================
  logic [SQUARE_W-1:0] square_i;
  logic [SQUARE_W-1:0] square_q;
  logic [SQUARE_W-1:0] square_i_q;
  logic [SQUARE_W-1:0] square_q_q;

  assign square_i = SQUARE_W'(error.i * error.i);
  assign square_q = SQUARE_W'(error.q * error.q);

  always_ff @(posedge clk) begin
    square_i_q <= square_i;
    square_q_q <= square_q;
  end

  // ==========================================================================
  // Cycle 1: sum
  // ==========================================================================
  // Each square is at most 2^30, so the sum fits the square width
  logic [SQUARE_W-1:0] power_sum_q;

  always_ff @(posedge clk) begin
    power_sum_q <= square_i_q + square_q_q;
  end

  // ==========================================================================
  // Cycle 2: shift and clamp
  // ==========================================================================
  logic [SQUARE_W-1:0] power_shifted;
  logic [ POWER_W-1:0] power_clamped;

  assign power_shifted = power_sum_q >> power_shift;
  assign power_clamped = (|power_shifted[SQUARE_W-1:POWER_W]) ? POWER_MAX : power_shifted[POWER_W-1:0];

  always_ff @(posedge clk) begin
    error_power <= power_clamped;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The registers carry no reset, so every check is on the input of a stage
  // and holds from any start-up state.
  squares_leave_sum_headroom :
  assert property (@(posedge clk) square_i <= SQUARE_MAX && square_q <= SQUARE_MAX);

  power_clamp_never_raises :
  assert property (@(posedge clk) SQUARE_W'(power_clamped) <= power_shifted);

  power_clamp_only_at_maximum :
  assert property (@(posedge clk)
                   power_clamped == POWER_MAX || SQUARE_W'(power_clamped) == power_shifted);
`endif

endmodule
