// ============================================================================
// sal_trial_slicer.sv: decision-error power of the rotated-grid trial points
// ============================================================================

module sal_trial_slicer
  import sal_pkg::*;
#(
    parameter int unsigned POWER_W = ERR_POWER_W
) (
    input  logic                clk,
    input  logic                rst_n,
    // Cycle 0
    input  qam_e                qam,
    input  cplx_t               zd,
    // Cycle 7
    input  logic  [        3:0] power_shift,
    // Cycle 8, registered: decision-error power of Z' turned by +18 and -18 degrees
    output logic  [POWER_W-1:0] power_pos,
    output logic  [POWER_W-1:0] power_neg
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_TRIALS = 2;
  localparam int unsigned TRIAL_POS = 0;
  localparam int unsigned TRIAL_NEG = 1;
  localparam int unsigned SLICER_LATENCY = 2;

  localparam int unsigned TRIAL_W = $bits(TRIAL_COS);
  localparam int unsigned PRODUCT_W = Z_W + TRIAL_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROTATE_SHIFT = TRIAL_W - 1;
  localparam int unsigned ERROR_FULL_W = Z_W + 1;

  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1) <<< (ROTATE_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam logic signed [ERR_W-1:0] ERROR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERROR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERROR_FULL_W-1:0] error_full_t;

  function automatic logic signed [Z_W-1:0] round_rotated(input sum_t sum);
    sum_t rounded;
    rounded = (sum + ROUND_BIAS) >>> ROTATE_SHIFT;
    if ((&rounded[SUM_W-1:Z_W-1]) || !(|rounded[SUM_W-1:Z_W-1])) begin
      round_rotated = rounded[Z_W-1:0];
    end else begin
      round_rotated = rounded[SUM_W-1] ? Z_MIN : Z_MAX;
    end
  endfunction

  function automatic logic signed [ERR_W-1:0] saturate_error(input error_full_t value);
    if ((&value[ERROR_FULL_W-1:ERR_W-1]) || !(|value[ERROR_FULL_W-1:ERR_W-1])) begin
      saturate_error = value[ERR_W-1:0];
    end else begin
      saturate_error = value[ERROR_FULL_W-1] ? ERROR_MIN : ERROR_MAX;
    end
  endfunction

  // ==========================================================================
  // Cycle 0: constant products, shared by both trial points
  // ==========================================================================
  product_t i_cos_q;
  product_t q_sin_q;
  product_t i_sin_q;
  product_t q_cos_q;
  qam_e     qam_1_q;

  always_ff @(posedge clk) begin
    i_cos_q <= zd.i * TRIAL_COS;
    q_sin_q <= zd.q * TRIAL_SIN;
    i_sin_q <= zd.i * TRIAL_SIN;
    q_cos_q <= zd.q * TRIAL_COS;
    qam_1_q <= qam;
  end

  // ==========================================================================
  // Cycle 1: trial points
  // ==========================================================================
  cplx_t [NUM_TRIALS-1:0] point_q;
  qam_e                   qam_2_q;

  always_ff @(posedge clk) begin
    point_q[TRIAL_POS].i <= round_rotated(SUM_W'(i_cos_q) - SUM_W'(q_sin_q));
    point_q[TRIAL_POS].q <= round_rotated(SUM_W'(i_sin_q) + SUM_W'(q_cos_q));
    point_q[TRIAL_NEG].i <= round_rotated(SUM_W'(i_cos_q) + SUM_W'(q_sin_q));
    point_q[TRIAL_NEG].q <= round_rotated(SUM_W'(q_cos_q) - SUM_W'(i_sin_q));
    qam_2_q              <= qam_1_q;
  end

  // ==========================================================================
  // Cycles 2 to 7: slicing, error and power per trial point
  // ==========================================================================
  logic [NUM_TRIALS-1:0][POWER_W-1:0] power;

  for (genvar trial = 0; trial < NUM_TRIALS; trial++) begin : g_trial
    cplx_t                          decision;
    cplx_t                          beta;
    logic        [     LEVEL_W-1:0] level_i;
    logic        [     LEVEL_W-1:0] level_q;
    logic signed [      SOFT_W-1:0] soft_i;
    logic signed [      SOFT_W-1:0] soft_q;
    cplx_t       [SLICER_LATENCY:1] point_hold_q;
    error_full_t                    error_i;
    error_full_t                    error_q;
    cplx_t                          trial_error_q;

    sal_slicer u_slicer (
        .clk     (clk),
        .qam     (qam_2_q),
        .zd      (point_q[trial]),
        .decision(decision),
        .beta    (beta),
        .level_i (level_i),
        .level_q (level_q),
        .soft_i  (soft_i),
        .soft_q  (soft_q)
    );

    always_ff @(posedge clk) begin
      point_hold_q <= {point_hold_q[SLICER_LATENCY-1:1], point_q[trial]};
    end

    // Error in the derotated frame, saturated like e
    assign error_i = ERROR_FULL_W'(point_hold_q[SLICER_LATENCY].i) - ERROR_FULL_W'(decision.i);
    assign error_q = ERROR_FULL_W'(point_hold_q[SLICER_LATENCY].q) - ERROR_FULL_W'(decision.q);

    always_ff @(posedge clk) begin
      trial_error_q.i <= saturate_error(error_i);
      trial_error_q.q <= saturate_error(error_q);
    end

    sal_error_power #(
        .POWER_W(POWER_W)
    ) u_error_power (
        .clk        (clk),
        .error      (trial_error_q),
        .power_shift(power_shift),
        .error_power(power[trial])
    );

    // Only the decision of the trial slicer is used
    logic unused_slicer;
    assign unused_slicer = ^{beta, level_i, level_q, soft_i, soft_q};
  end

  assign power_pos = power[TRIAL_POS];
  assign power_neg = power[TRIAL_NEG];

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // A turn keeps the magnitude of Z' within the rounding of the constants and
  // of the result, unless a component of a trial point saturates.
  localparam longint MAGNITUDE_SLACK = 64'd1 << 17;

  cplx_t  [2:1] zd_q;
  longint       magnitude_in;
  longint       magnitude_pos;
  longint       magnitude_neg;
  logic         saturated_pos;
  logic         saturated_neg;

  always_ff @(posedge clk) begin
    zd_q <= {zd_q[1], zd};
  end

  function automatic longint magnitude(input cplx_t value);
    return longint'(value.i) * longint'(value.i) + longint'(value.q) * longint'(value.q);
  endfunction

  function automatic logic at_limit(input cplx_t value);
    return value.i == Z_MAX || value.i == Z_MIN || value.q == Z_MAX || value.q == Z_MIN;
  endfunction

  assign magnitude_in  = magnitude(zd_q[2]);
  assign magnitude_pos = magnitude(point_q[TRIAL_POS]);
  assign magnitude_neg = magnitude(point_q[TRIAL_NEG]);
  assign saturated_pos = at_limit(point_q[TRIAL_POS]);
  assign saturated_neg = at_limit(point_q[TRIAL_NEG]);

  trial_pos_keeps_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !saturated_pos |-> magnitude_pos - magnitude_in <= MAGNITUDE_SLACK
                   && magnitude_in - magnitude_pos <= MAGNITUDE_SLACK);

  trial_neg_keeps_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !saturated_neg |-> magnitude_neg - magnitude_in <= MAGNITUDE_SLACK
                   && magnitude_in - magnitude_neg <= MAGNITUDE_SLACK);
`endif

endmodule
