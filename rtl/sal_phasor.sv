// ============================================================================
// sal_phasor.sv: rotation CORDIC for the carrier phasor
// ============================================================================

module sal_phasor
  import sal_pkg::*;
(
    input  logic   clk,
    // Upper sixteen bits of theta, in cycle 0
    input  angle_t angle,
    // Cosine in .i and sine in .q, registered, valid in cycle 8
    output cplx_t  phasor
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned Z_WIDTH = CORDIC_XY_W;
  localparam int unsigned PAIRS = CORDIC_STAGES / 2;
  localparam int unsigned ROUND_SHIFT = CORDIC_XY_W - PHASOR_W;

  localparam logic signed [CORDIC_XY_W:0] ROUND_BIAS = (CORDIC_XY_W + 1)'(1) <<< (ROUND_SHIFT - 1);

  typedef logic signed [CORDIC_XY_W-1:0] xy_t;
  typedef logic signed [Z_WIDTH-1:0] z_t;

  if (CORDIC_STAGES % 2 != 0) begin : g_stage_check
    $error("sal_phasor: CORDIC_STAGES %0d must be even", CORDIC_STAGES);
  end

  // --------------------------------------------------------------------------
  // Quadrant pre-rotation
  // --------------------------------------------------------------------------
  // Taking a quarter turn off quadrant 1, or adding one to quadrant 2, leaves
  // the low bits of the angle under its own sign bit, so no add is needed.
  xy_t x_start;
  xy_t y_start;
  z_t  z_start;

  assign z_start = Z_WIDTH'($signed({angle[ANGLE_W-1], angle[ANGLE_W-3:0]}));

  always_comb begin
    unique case (angle[ANGLE_W-1-:2])
      2'b01: begin
        x_start = '0;
        y_start = CORDIC_GAIN_INIT;
      end
      2'b10: begin
        x_start = '0;
        y_start = -CORDIC_GAIN_INIT;
      end
      default: begin
        x_start = CORDIC_GAIN_INIT;
        y_start = '0;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Micro-rotations, two per stage
  // --------------------------------------------------------------------------
  xy_t [PAIRS-1:0] x_q;
  xy_t [PAIRS-1:0] y_q;
  z_t  [PAIRS-2:0] z_q;

  for (genvar pair = 0; pair < PAIRS; pair++) begin : g_pair
    localparam int unsigned FIRST = 2 * pair;
    localparam int unsigned SECOND = 2 * pair + 1;

    xy_t x_in;
    xy_t y_in;
    z_t  z_in;
    xy_t x_mid;
    xy_t y_mid;
    z_t  z_mid;
    xy_t x_out;
    xy_t y_out;
    z_t  z_out;

    if (pair == 0) begin : g_first
      assign x_in = x_start;
      assign y_in = y_start;
      assign z_in = z_start;
    end else begin : g_next
      assign x_in = x_q[pair-1];
      assign y_in = y_q[pair-1];
      assign z_in = z_q[pair-1];
    end

    sal_cordic_stage #(
        .XY_WIDTH (CORDIC_XY_W),
        .Z_WIDTH  (Z_WIDTH),
        .SHIFT    (FIRST),
        .ATAN     (Z_WIDTH'(CORDIC_ATAN[FIRST])),
        .VECTORING(0)
    ) u_first (
        .x_in (x_in),
        .y_in (y_in),
        .z_in (z_in),
        .x_out(x_mid),
        .y_out(y_mid),
        .z_out(z_mid)
    );

    sal_cordic_stage #(
        .XY_WIDTH (CORDIC_XY_W),
        .Z_WIDTH  (Z_WIDTH),
        .SHIFT    (SECOND),
        .ATAN     (Z_WIDTH'(CORDIC_ATAN[SECOND])),
        .VECTORING(0)
    ) u_second (
        .x_in (x_mid),
        .y_in (y_mid),
        .z_in (z_mid),
        .x_out(x_out),
        .y_out(y_out),
        .z_out(z_out)
    );

    always_ff @(posedge clk) begin
      x_q[pair] <= x_out;
      y_q[pair] <= y_out;
    end

    // The residual angle after the last micro-rotation is not needed
    if (pair < PAIRS - 1) begin : g_angle
      always_ff @(posedge clk) begin
        z_q[pair] <= z_out;
      end
    end else begin : g_last
      logic z_unused;
      assign z_unused = ^z_out;
    end
  end

  // --------------------------------------------------------------------------
  // Rounding to the phasor
  // --------------------------------------------------------------------------
  logic signed [CORDIC_XY_W:0] cosine_rounded;
  logic signed [CORDIC_XY_W:0] sine_rounded;

  assign cosine_rounded = ((CORDIC_XY_W + 1)'(x_q[PAIRS-1]) + ROUND_BIAS) >>> ROUND_SHIFT;
  assign sine_rounded   = ((CORDIC_XY_W + 1)'(y_q[PAIRS-1]) + ROUND_BIAS) >>> ROUND_SHIFT;

  always_ff @(posedge clk) begin
    phasor.i <= cosine_rounded[PHASOR_W-1:0];
    phasor.q <= sine_rounded[PHASOR_W-1:0];
  end

  // The upper bits dropped by the rounding are sign copies
  logic rounded_unused;
  assign rounded_unused = ^{cosine_rounded[CORDIC_XY_W:PHASOR_W],
                            sine_rounded[CORDIC_XY_W:PHASOR_W]};

endmodule
