// ============================================================================
// sal_phase_loop.sv: gain-one or proportional-integral carrier loop
// ============================================================================

module sal_phase_loop
  import sal_pkg::*;
#(
    parameter int unsigned KP_W = 4,
    parameter int unsigned KI_W = 5
) (
    input  logic                      clk,
    // Cycle 0
    input  logic signed [ANGLE_W-1:0] eps,
    input  logic                      pi_mode,
    input  logic                      increment,
    input  logic        [   KP_W-1:0] loop_kp,
    input  logic        [   KI_W-1:0] loop_ki,
    input  logic        [PHASE_W-1:0] theta,
    input  logic        [PHASE_W-1:0] integ,
    // Cycle 2, registered
    output logic        [PHASE_W-1:0] theta_next,
    output logic        [PHASE_W-1:0] integ_next
);

  localparam int unsigned ANGLE_SHIFT = PHASE_W - ANGLE_W;

  typedef logic signed [PHASE_W-1:0] phase_t;

  // ==========================================================================
  // Cycle 0: detector output as a 24-bit angle and its shifted copies
  // ==========================================================================
  phase_t detector_phase;
  phase_t detector_phase_q;
  phase_t proportional_q;
  phase_t integral_q;
  phase_t theta_q;
  phase_t integ_q;
  phase_t theta_integ_q;
  logic   pi_mode_q;
  logic   increment_q;

  assign detector_phase = PHASE_W'(eps) <<< ANGLE_SHIFT;

  always_ff @(posedge clk) begin
    detector_phase_q <= detector_phase;
    proportional_q   <= detector_phase >>> loop_kp;
    integral_q       <= detector_phase >>> loop_ki;
    theta_q          <= theta;
    integ_q          <= integ;
    theta_integ_q    <= theta + integ;
    pi_mode_q        <= pi_mode;
    increment_q      <= increment;
  end

  // ==========================================================================
  // Cycle 1: phase and integrator update, modulo a full circle
  // ==========================================================================
  // The gain-one form adds the integrator as a fixed increment when asked
  always_ff @(posedge clk) begin
    if (pi_mode_q) begin
      theta_next <= theta_integ_q + proportional_q + integral_q;
      integ_next <= integ_q + integral_q;
    end else begin
      theta_next <= (increment_q ? theta_integ_q : theta_q) + detector_phase_q;
      integ_next <= integ_q;
    end
  end

endmodule
