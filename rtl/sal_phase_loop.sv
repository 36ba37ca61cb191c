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
    input  logic                      rst_n,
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

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // The outputs against the loop equations, evaluated in 64 bits on the
  // inputs two cycles back and wrapped to the phase width. The pipeline has
  // no valid, so every cycle is checked.
  localparam int unsigned LOOP_LATENCY = 2;
  localparam longint DETECTOR_SCALE = longint'(1) << ANGLE_SHIFT;

  typedef logic [PHASE_W-1:0] wrapped_t;

  logic        [LOOP_LATENCY:1][ANGLE_W-1:0] check_eps_q;
  logic        [LOOP_LATENCY:1]              check_pi_mode_q;
  logic        [LOOP_LATENCY:1]              check_increment_q;
  logic        [LOOP_LATENCY:1][   KP_W-1:0] check_kp_q;
  logic        [LOOP_LATENCY:1][   KI_W-1:0] check_ki_q;
  logic        [LOOP_LATENCY:1][PHASE_W-1:0] check_theta_q;
  logic        [LOOP_LATENCY:1][PHASE_W-1:0] check_integ_q;
  logic signed [   ANGLE_W-1:0]              check_eps;
  longint                                    check_detector;
  longint                                    check_theta;
  longint                                    check_integ;
  wrapped_t                                  pi_integ_expected;
  wrapped_t                                  pi_theta_expected;
  wrapped_t                                  gain_one_theta_expected;

  always_ff @(posedge clk) begin
    check_eps_q       <= {check_eps_q[1], eps};
    check_pi_mode_q   <= {check_pi_mode_q[1], pi_mode};
    check_increment_q <= {check_increment_q[1], increment};
    check_kp_q        <= {check_kp_q[1], loop_kp};
    check_ki_q        <= {check_ki_q[1], loop_ki};
    check_theta_q     <= {check_theta_q[1], theta};
    check_integ_q     <= {check_integ_q[1], integ};
  end

  // E = eps * 2^8
  assign check_eps = check_eps_q[LOOP_LATENCY];
  assign check_detector = longint'(check_eps) * DETECTOR_SCALE;
  assign check_theta = longint'(check_theta_q[LOOP_LATENCY]);
  assign check_integ = longint'(check_integ_q[LOOP_LATENCY]);

  assign pi_integ_expected = wrapped_t'(check_integ + (check_detector >>> check_ki_q[LOOP_LATENCY]));
  assign pi_theta_expected = wrapped_t'(check_theta + (check_detector >>> check_kp_q[LOOP_LATENCY])
                                        + longint'(pi_integ_expected));
  assign gain_one_theta_expected = wrapped_t'(check_theta + check_detector
                                              + (check_increment_q[LOOP_LATENCY] ? check_integ : 0));

  pi_integrator_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_pi_mode_q[LOOP_LATENCY] |-> integ_next == pi_integ_expected);

  pi_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_pi_mode_q[LOOP_LATENCY] |-> theta_next == pi_theta_expected);

  gain_one_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !check_pi_mode_q[LOOP_LATENCY] |-> theta_next == gain_one_theta_expected);

  gain_one_holds_integrator :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !check_pi_mode_q[LOOP_LATENCY] |-> integ_next == check_integ_q[LOOP_LATENCY]);
`endif

endmodule
