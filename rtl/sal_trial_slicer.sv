// ============================================================================
// sal_trial_slicer.sv: decision-error power of the rotated-grid trial points
// ============================================================================

module sal_trial_slicer
  import sal_pkg::*;
#(
    parameter int unsigned POWER_W = ERR_POWER_W
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Cycle -2: gain-one lag, zero in PI form
    input  logic signed [ EPS_MEAN_W-1:0] lag,
    // Cycle 0
    input  qam_e                          qam,
    input  cplx_t                         zd,
    // Cycle 7
    input  logic        [PWR_SHIFT_W-1:0] power_shift,
    // Cycle 8, registered: decision-error power of Z' turned by +-18 degrees less the lag
    output logic        [    POWER_W-1:0] power_pos,
    output logic        [    POWER_W-1:0] power_neg
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_TRIALS = 2;
  localparam int unsigned TRIAL_POS = 0;
  localparam int unsigned TRIAL_NEG = 1;
  localparam int unsigned SLICER_LATENCY = 2;

  localparam int unsigned TRIAL_W = $bits(TRIAL_COS);
  localparam int unsigned TRIAL_PI_W = $bits(TRIAL_COS_PI);
  localparam int unsigned COEF_W = TRIAL_W + 1;
  localparam int unsigned LAG_PRODUCT_W = EPS_MEAN_W + TRIAL_PI_W + 1;
  localparam int unsigned PRODUCT_W = Z_W + COEF_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned ROTATE_SHIFT = TRIAL_W - 1;
  localparam int unsigned ERROR_FULL_W = Z_W + 1;

  localparam logic signed [SUM_W-1:0] ROUND_BIAS = SUM_W'(1) <<< (ROTATE_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};
  localparam logic signed [ERR_W-1:0] ERROR_MAX = {1'b0, {(ERR_W - 1) {1'b1}}};
  localparam logic signed [ERR_W-1:0] ERROR_MIN = {1'b1, {(ERR_W - 1) {1'b0}}};

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [LAG_PRODUCT_W-1:0] lag_product_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ERROR_FULL_W-1:0] error_full_t;

  typedef struct packed {
    coef_t cos_pos;
    coef_t sin_pos;
    coef_t cos_neg;
    coef_t sin_neg;
  } coef_set_t;

  // round(product, 15) as a floor shift plus the rounding bit
  function automatic coef_t round_lag(input lag_product_t product);
    return coef_t'(product >>> ROTATE_SHIFT) + coef_t'({1'b0, product[ROTATE_SHIFT-1]});
  endfunction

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
  // Cycles -2 and -1: trial coefficients turned back by the lag
  // ==========================================================================
  lag_product_t lag_sin_q;
  lag_product_t lag_cos_q;

  always_ff @(posedge clk) begin
    lag_sin_q <= lag * $signed({1'b0, TRIAL_SIN_PI});
    lag_cos_q <= lag * $signed({1'b0, TRIAL_COS_PI});
  end

  coef_t     delta_cos;
  coef_t     delta_sin;
  coef_set_t coef_q;

  assign delta_cos = round_lag(lag_sin_q);
  assign delta_sin = round_lag(lag_cos_q);

  always_ff @(posedge clk) begin
    coef_q.cos_pos <= COEF_W'(TRIAL_COS) + delta_cos;
    coef_q.sin_pos <= COEF_W'(TRIAL_SIN) - delta_sin;
    coef_q.cos_neg <= COEF_W'(TRIAL_COS) - delta_cos;
    coef_q.sin_neg <= COEF_W'(TRIAL_SIN) + delta_sin;
  end

  // ==========================================================================
  // Cycle 0: products
  // ==========================================================================
  product_t i_cos_pos_q;
  product_t q_sin_pos_q;
  product_t i_sin_pos_q;
  product_t q_cos_pos_q;
  product_t i_cos_neg_q;
  product_t q_sin_neg_q;
  product_t i_sin_neg_q;
  product_t q_cos_neg_q;
  qam_e     qam_1_q;

  always_ff @(posedge clk) begin
    i_cos_pos_q <= zd.i * coef_q.cos_pos;
    q_sin_pos_q <= zd.q * coef_q.sin_pos;
    i_sin_pos_q <= zd.i * coef_q.sin_pos;
    q_cos_pos_q <= zd.q * coef_q.cos_pos;
    i_cos_neg_q <= zd.i * coef_q.cos_neg;
    q_sin_neg_q <= zd.q * coef_q.sin_neg;
    i_sin_neg_q <= zd.i * coef_q.sin_neg;
    q_cos_neg_q <= zd.q * coef_q.cos_neg;
    qam_1_q     <= qam;
  end

  // ==========================================================================
  // Cycle 1: trial points
  // ==========================================================================
  cplx_t [NUM_TRIALS-1:0] point_q;
  qam_e                   qam_2_q;

  always_ff @(posedge clk) begin
    point_q[TRIAL_POS].i <= round_rotated(SUM_W'(i_cos_pos_q) - SUM_W'(q_sin_pos_q));
    point_q[TRIAL_POS].q <= round_rotated(SUM_W'(i_sin_pos_q) + SUM_W'(q_cos_pos_q));
    point_q[TRIAL_NEG].i <= round_rotated(SUM_W'(i_cos_neg_q) + SUM_W'(q_sin_neg_q));
    point_q[TRIAL_NEG].q <= round_rotated(SUM_W'(q_cos_neg_q) - SUM_W'(i_sin_neg_q));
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
  // A turn scales the squared magnitude of Z' by the squared magnitude of its
  // coefficient pair, within the rounding of the result, unless a component
  // of a trial point saturates. The lag is at most 2048, so each coefficient
  // stays within 2048 pi sin and cos of 18 degrees of its constant.
  localparam longint MAGNITUDE_SLACK = 64'd1 << 17;
  localparam int unsigned GAIN_SHIFT = 2 * ROTATE_SHIFT;
  localparam longint DELTA_COS_MAX = 64'd1989;
  localparam longint DELTA_SIN_MAX = 64'd6120;

  cplx_t     [2:1] zd_q;
  coef_set_t [2:1] coef_hold_q;
  longint          magnitude_in;
  longint          magnitude_pos;
  longint          magnitude_neg;
  longint          expected_pos;
  longint          expected_neg;
  logic            saturated_pos;
  logic            saturated_neg;

  always_ff @(posedge clk) begin
    zd_q        <= {zd_q[1], zd};
    coef_hold_q <= {coef_hold_q[1], coef_q};
  end

  function automatic longint magnitude(input cplx_t value);
    return longint'(value.i) * longint'(value.i) + longint'(value.q) * longint'(value.q);
  endfunction

  function automatic longint scaled(input longint value, input coef_t cosine, input coef_t sine);
    return (value * (longint'(cosine) * longint'(cosine) + longint'(sine) * longint'(sine)))
        >>> GAIN_SHIFT;
  endfunction

  function automatic logic at_limit(input cplx_t value);
    return value.i == Z_MAX || value.i == Z_MIN || value.q == Z_MAX || value.q == Z_MIN;
  endfunction

  function automatic logic near(input longint value, input longint centre, input longint bound);
    return value - centre <= bound && centre - value <= bound;
  endfunction

  assign magnitude_in  = magnitude(zd_q[2]);
  assign magnitude_pos = magnitude(point_q[TRIAL_POS]);
  assign magnitude_neg = magnitude(point_q[TRIAL_NEG]);
  assign expected_pos  = scaled(magnitude_in, coef_hold_q[2].cos_pos, coef_hold_q[2].sin_pos);
  assign expected_neg  = scaled(magnitude_in, coef_hold_q[2].cos_neg, coef_hold_q[2].sin_neg);
  assign saturated_pos = at_limit(point_q[TRIAL_POS]);
  assign saturated_neg = at_limit(point_q[TRIAL_NEG]);

  trial_pos_keeps_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n) !saturated_pos |-> near(
      magnitude_pos, expected_pos, MAGNITUDE_SLACK
  ));

  trial_neg_keeps_magnitude :
  assert property (@(posedge clk) disable iff (!rst_n) !saturated_neg |-> near(
      magnitude_neg, expected_neg, MAGNITUDE_SLACK
  ));

  coefficients_near_constants :
  assert property (@(posedge clk) disable iff (!rst_n) near(
      longint'(coef_q.cos_pos), longint'(TRIAL_COS), DELTA_COS_MAX
  ) && near(
      longint'(coef_q.cos_neg), longint'(TRIAL_COS), DELTA_COS_MAX
  ) && near(
      longint'(coef_q.sin_pos), longint'(TRIAL_SIN), DELTA_SIN_MAX
  ) && near(
      longint'(coef_q.sin_neg), longint'(TRIAL_SIN), DELTA_SIN_MAX
  ));
`endif

endmodule
