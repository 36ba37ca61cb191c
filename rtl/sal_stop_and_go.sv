// ============================================================================
// sal_stop_and_go.sv: rotated decision and beta, flags, gated error
// ============================================================================

module sal_stop_and_go
  import sal_pkg::*;
#(
    parameter int unsigned POWER_W = ERR_POWER_W
) (
    input  logic                    clk,
    // Cycle 0
    input  cplx_t                   z,
    input  cplx_t                   phasor,
    input  cplx_t                   decision,
    input  cplx_t                   beta,
    input  logic                    hold,
    // Cycle 3, registered: gated error and flags {q, i}
    output cplx_t                   gated_error,
    output logic  [            1:0] flags,
    // Cycle 5: power shift of the constellation
    input  logic  [PWR_SHIFT_W-1:0] power_shift,
    // Cycle 6, registered: min((e.i^2 + e.q^2) >> power_shift, 2^POWER_W - 1)
    output logic  [    POWER_W-1:0] error_power
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned PRODUCT_W = Z_W + PHASOR_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned ROTATE_SHIFT = $clog2(PHASOR_ONE);
  localparam int unsigned ROTATED_W = SUM_W - ROTATE_SHIFT;
  localparam int unsigned ERROR_FULL_W = ROTATED_W + 1;

  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1) <<< (ROTATE_SHIFT - 1);
  localparam logic signed [ERR_W-1:0] ERROR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERROR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ROTATED_W-1:0] rotated_t;
  typedef logic signed [ERROR_FULL_W-1:0] error_full_t;

  function automatic rotated_t round_rotated(input sum_t value);
    return ROTATED_W'((value + ROUND_BIAS) >>> ROTATE_SHIFT);
  endfunction

  function automatic logic signed [ERR_W-1:0] saturate_error(input error_full_t value);
    if ((&value[ERROR_FULL_W-1:ERR_W-1]) || !(|value[ERROR_FULL_W-1:ERR_W-1])) begin
      saturate_error = value[ERR_W-1:0];
    end else begin
      saturate_error = value[ERROR_FULL_W-1] ? ERROR_MIN : ERROR_MAX;
    end
  endfunction

  // ==========================================================================
  // Cycle 0: products
  // ==========================================================================
  // Beta has one magnitude on both axes, so its rotation needs only the
  // products of beta.i and whether the two signs agree.
  product_t decision_cos_i_q;
  product_t decision_sin_q_q;
  product_t decision_cos_q_q;
  product_t decision_sin_i_q;
  product_t beta_cos_q;
  product_t beta_sin_q;
  logic     beta_signs_equal_q;
  logic     hold_1_q;
  cplx_t    z_1_q;

  always_ff @(posedge clk) begin
    decision_cos_i_q   <= decision.i * phasor.i;
    decision_sin_q_q   <= decision.q * phasor.q;
    decision_cos_q_q   <= decision.q * phasor.i;
    decision_sin_i_q   <= decision.i * phasor.q;
    beta_cos_q         <= beta.i * phasor.i;
    beta_sin_q         <= beta.i * phasor.q;
    beta_signs_equal_q <= beta.i[Z_W-1] == beta.q[Z_W-1];
    hold_1_q           <= hold;
    z_1_q              <= z;
  end

  // ==========================================================================
  // Cycle 1: rotation into the equalizer output frame
  // ==========================================================================
  // With P = beta.i * c and Q = beta.i * s, equal signs give (P - Q, P + Q)
  // and opposite signs give (P + Q, Q - P).
  rotated_t decision_rotated_i;
  rotated_t decision_rotated_q;
  rotated_t beta_difference;
  rotated_t beta_sum;
  rotated_t beta_negated_difference;
  rotated_t decision_rotated_i_q;
  rotated_t decision_rotated_q_q;
  rotated_t beta_rotated_i_q;
  rotated_t beta_rotated_q_q;
  logic     hold_2_q;
  cplx_t    z_2_q;

  assign decision_rotated_i = round_rotated(SUM_W'(decision_cos_i_q) - SUM_W'(decision_sin_q_q));
  assign decision_rotated_q = round_rotated(SUM_W'(decision_cos_q_q) + SUM_W'(decision_sin_i_q));
  assign beta_difference = round_rotated(SUM_W'(beta_cos_q) - SUM_W'(beta_sin_q));
  assign beta_sum = round_rotated(SUM_W'(beta_cos_q) + SUM_W'(beta_sin_q));
  assign beta_negated_difference = round_rotated(SUM_W'(beta_sin_q) - SUM_W'(beta_cos_q));

  always_ff @(posedge clk) begin
    decision_rotated_i_q <= decision_rotated_i;
    decision_rotated_q_q <= decision_rotated_q;
    beta_rotated_i_q     <= beta_signs_equal_q ? beta_difference : beta_sum;
    beta_rotated_q_q     <= beta_signs_equal_q ? beta_sum : beta_negated_difference;
    hold_2_q             <= hold_1_q;
    z_2_q                <= z_1_q;
  end

  // ==========================================================================
  // Cycle 2: errors, flags and gated error
  // ==========================================================================
  error_full_t decision_error_i;
  error_full_t decision_error_q;
  error_full_t sato_error_i;
  error_full_t sato_error_q;
  logic        flag_i;
  logic        flag_q;
  cplx_t       error;
  cplx_t       error_q;

  assign decision_error_i = ERROR_FULL_W'(z_2_q.i) - ERROR_FULL_W'(decision_rotated_i_q);
  assign decision_error_q = ERROR_FULL_W'(z_2_q.q) - ERROR_FULL_W'(decision_rotated_q_q);
  assign sato_error_i = ERROR_FULL_W'(z_2_q.i) - ERROR_FULL_W'(beta_rotated_i_q);
  assign sato_error_q = ERROR_FULL_W'(z_2_q.q) - ERROR_FULL_W'(beta_rotated_q_q);

  // The equalizer hold clears both flags, and with them the gated error
  assign flag_i = !hold_2_q && (decision_error_i[ERROR_FULL_W-1] == sato_error_i[ERROR_FULL_W-1]);
  assign flag_q = !hold_2_q && (decision_error_q[ERROR_FULL_W-1] == sato_error_q[ERROR_FULL_W-1]);
  assign error.i = saturate_error(decision_error_i);
  assign error.q = saturate_error(decision_error_q);

  always_ff @(posedge clk) begin
    gated_error.i <= flag_i ? error.i : '0;
    gated_error.q <= flag_q ? error.q : '0;
    flags         <= {flag_q, flag_i};
    error_q       <= error;
  end

  // ==========================================================================
  // Cycles 3 to 5: decision error power
  // ==========================================================================
  sal_error_power #(
      .POWER_W(POWER_W)
  ) u_error_power (
      .clk        (clk),
      .error      (error_q),
      .power_shift(power_shift),
      .error_power(error_power)
  );

endmodule
