// ============================================================================
// sal_detector.sv: arcsine phase detector by vectoring CORDIC
// ============================================================================

module sal_detector
  import sal_pkg::*;
(
    input  logic                      clk,
    // Cycle 0
    input  cplx_t                     zd,
    input  cplx_t                     decision,
    // Cycle 8: angle of zd * conj(decision), registered, and its fold
    output angle_t                    phi,
    output logic signed [ANGLE_W-1:0] eps
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned PRODUCT_W = 2 * Z_W;
  localparam int unsigned SUM_W = PRODUCT_W + 2;
  localparam int unsigned PAIRS = (CORDIC_STAGES - 2) / 2;
  localparam int unsigned LAST_PAIR = PAIRS - 1;

  localparam logic signed [SUM_W-1:0] CEIL_BIAS = SUM_W'((1 << VECTOR_SHIFT) - 1);
  localparam logic signed [ANGLE_W-1:0] HALF_TURN = {1'b1, {(ANGLE_W - 1) {1'b0}}};
  localparam logic signed [ANGLE_W:0] QUARTER_TURN = (ANGLE_W + 1)'(1) <<< (ANGLE_W - 2);
  localparam logic signed [ANGLE_W:0] FULL_HALF_TURN = (ANGLE_W + 1)'(1) <<< (ANGLE_W - 1);

  typedef logic signed [VECTOR_XY_W-1:0] xy_t;
  typedef logic signed [ANGLE_W-1:0] z_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  if (CORDIC_STAGES % 2 != 0) begin : g_stage_check
    $error("sal_detector: CORDIC_STAGES %0d must be even", CORDIC_STAGES);
  end

  // ==========================================================================
  // Cycle 0: products of zd and the decision
  // ==========================================================================
  product_t ii_q;
  product_t qq_q;
  product_t qi_q;
  product_t iq_q;

  always_ff @(posedge clk) begin
    ii_q <= zd.i * decision.i;
    qq_q <= zd.q * decision.q;
    qi_q <= zd.q * decision.i;
    iq_q <= zd.i * decision.q;
  end

  // ==========================================================================
  // Cycle 1: scaling, half-turn and first micro-rotation
  // ==========================================================================
  // The negated vector is formed from the products as a ceiling shift, so the
  // half-turn costs no add after the sum.
  logic signed [SUM_W-1:0] u_i;
  logic signed [SUM_W-1:0] u_q;
  logic signed [SUM_W-1:0] u_i_negated;
  logic signed [SUM_W-1:0] u_q_negated;
  xy_t                     x_start;
  xy_t                     y_start;
  z_t                      z_start;
  logic                    half_turn;

  assign u_i         = SUM_W'(ii_q) + SUM_W'(qq_q);
  assign u_q         = SUM_W'(qi_q) - SUM_W'(iq_q);
  assign u_i_negated = CEIL_BIAS - SUM_W'(ii_q) - SUM_W'(qq_q);
  assign u_q_negated = CEIL_BIAS - SUM_W'(qi_q) + SUM_W'(iq_q);
  assign half_turn   = u_i[SUM_W-1];

  always_comb begin
    if (half_turn) begin
      x_start = u_i_negated[VECTOR_SHIFT+:VECTOR_XY_W];
      y_start = u_q_negated[VECTOR_SHIFT+:VECTOR_XY_W];
      z_start = HALF_TURN;
    end else begin
      x_start = u_i[VECTOR_SHIFT+:VECTOR_XY_W];
      y_start = u_q[VECTOR_SHIFT+:VECTOR_XY_W];
      z_start = '0;
    end
  end

  xy_t x_first;
  xy_t y_first;
  z_t  z_first;

  sal_cordic_stage #(
      .XY_WIDTH (VECTOR_XY_W),
      .Z_WIDTH  (ANGLE_W),
      .SHIFT    (0),
      .ATAN     (CORDIC_ATAN[0]),
      .VECTORING(1)
  ) u_stage0 (
      .x_in (x_start),
      .y_in (y_start),
      .z_in (z_start),
      .x_out(x_first),
      .y_out(y_first),
      .z_out(z_first)
  );

  // The product sums carry headroom above the 20-bit vector
  logic scaled_unused;
  assign scaled_unused = ^{u_i[SUM_W-1:VECTOR_SHIFT+VECTOR_XY_W], u_i[VECTOR_SHIFT-1:0],
                           u_q[SUM_W-1:VECTOR_SHIFT+VECTOR_XY_W], u_q[VECTOR_SHIFT-1:0],
                           u_i_negated[SUM_W-1:VECTOR_SHIFT+VECTOR_XY_W],
                           u_i_negated[VECTOR_SHIFT-1:0],
                           u_q_negated[SUM_W-1:VECTOR_SHIFT+VECTOR_XY_W],
                           u_q_negated[VECTOR_SHIFT-1:0]};

  // ==========================================================================
  // Cycles 2 to 7: micro-rotations 1 to 13, two per stage
  // ==========================================================================
  xy_t [PAIRS-1:0] x_q;
  xy_t [PAIRS-1:0] y_q;
  z_t  [PAIRS-1:0] z_q;

  always_ff @(posedge clk) begin
    x_q[0] <= x_first;
    y_q[0] <= y_first;
    z_q[0] <= z_first;
  end

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    localparam int unsigned FIRST = 2 * pair + 1;
    localparam int unsigned SECOND = 2 * pair + 2;

    xy_t x_mid;
    xy_t y_mid;
    z_t  z_mid;
    xy_t x_out;
    xy_t y_out;
    z_t  z_out;

    sal_cordic_stage #(
        .XY_WIDTH (VECTOR_XY_W),
        .Z_WIDTH  (ANGLE_W),
        .SHIFT    (FIRST),
        .ATAN     (CORDIC_ATAN[FIRST]),
        .VECTORING(1)
    ) u_first (
        .x_in (x_q[pair]),
        .y_in (y_q[pair]),
        .z_in (z_q[pair]),
        .x_out(x_mid),
        .y_out(y_mid),
        .z_out(z_mid)
    );

    sal_cordic_stage #(
        .XY_WIDTH (VECTOR_XY_W),
        .Z_WIDTH  (ANGLE_W),
        .SHIFT    (SECOND),
        .ATAN     (CORDIC_ATAN[SECOND]),
        .VECTORING(1)
    ) u_second (
        .x_in (x_mid),
        .y_in (y_mid),
        .z_in (z_mid),
        .x_out(x_out),
        .y_out(y_out),
        .z_out(z_out)
    );

    if (pair < LAST_PAIR) begin : g_rotate
      always_ff @(posedge clk) begin
        x_q[pair+1] <= x_out;
        y_q[pair+1] <= y_out;
        z_q[pair+1] <= z_out;
      end
    end else begin : g_finish
      // The last micro-rotation only turns the angle, and its direction is
      // known one add after the other two. All four angles are formed from
      // the angle after rotation 11 so that the signs only select.
      localparam logic signed [ANGLE_W-1:0] ATAN_SUM = CORDIC_ATAN[SECOND] + CORDIC_ATAN[SECOND+1];
      localparam logic signed [ANGLE_W-1:0] ATAN_DIFFERENCE =
          CORDIC_ATAN[SECOND] - CORDIC_ATAN[SECOND+1];

      z_t   angle_pp;
      z_t   angle_pn;
      z_t   angle_np;
      z_t   angle_nn;
      z_t   angle_next;
      logic vector_unused;

      assign angle_pp = z_mid - ATAN_SUM;
      assign angle_pn = z_mid - ATAN_DIFFERENCE;
      assign angle_np = z_mid + ATAN_DIFFERENCE;
      assign angle_nn = z_mid + ATAN_SUM;

      always_comb begin
        unique case ({
          y_mid[VECTOR_XY_W-1], y_out[VECTOR_XY_W-1]
        })
          2'b11:   angle_next = angle_pp;
          2'b10:   angle_next = angle_pn;
          2'b01:   angle_next = angle_np;
          default: angle_next = angle_nn;
        endcase
      end

      always_ff @(posedge clk) begin
        phi <= angle_next;
      end

      assign vector_unused = ^{x_out, z_out};
    end
  end

  // ==========================================================================
  // Fold into half a circle
  // ==========================================================================
  logic signed [ANGLE_W:0] phi_wide;
  logic signed [ANGLE_W:0] eps_wide;

  assign phi_wide = (ANGLE_W + 1)'($signed(phi));

  always_comb begin
    if (phi_wide > QUARTER_TURN) begin
      eps_wide = FULL_HALF_TURN - phi_wide;
    end else if (phi_wide < -QUARTER_TURN) begin
      eps_wide = -FULL_HALF_TURN - phi_wide;
    end else begin
      eps_wide = phi_wide;
    end
  end

  assign eps = eps_wide[ANGLE_W-1:0];

  logic eps_unused;
  assign eps_unused = eps_wide[ANGLE_W];

endmodule
