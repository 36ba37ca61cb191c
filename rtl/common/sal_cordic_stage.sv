// ============================================================================
// sal_cordic_stage.sv: one combinational CORDIC micro-rotation
// ============================================================================

module sal_cordic_stage #(
    parameter int unsigned XY_WIDTH = 18,
    parameter int unsigned Z_WIDTH = 16,
    parameter int unsigned SHIFT = 0,
    parameter logic [Z_WIDTH-1:0] ATAN = '0,
    parameter bit VECTORING = 0
) (
    input  logic signed [XY_WIDTH-1:0] x_in,
    input  logic signed [XY_WIDTH-1:0] y_in,
    input  logic signed [ Z_WIDTH-1:0] z_in,
    output logic signed [XY_WIDTH-1:0] x_out,
    output logic signed [XY_WIDTH-1:0] y_out,
    output logic signed [ Z_WIDTH-1:0] z_out
);

  logic                       rotate_positive;
  logic signed [XY_WIDTH-1:0] x_shifted;
  logic signed [XY_WIDTH-1:0] y_shifted;

  // Direction
  if (VECTORING) begin : g_vectoring
    assign rotate_positive = y_in[XY_WIDTH-1];
  end else begin : g_rotation
    assign rotate_positive = !z_in[Z_WIDTH-1];
  end

  // Micro-rotation
  assign x_shifted = x_in >>> SHIFT;
  assign y_shifted = y_in >>> SHIFT;

  always_comb begin
    if (rotate_positive) begin
      x_out = x_in - y_shifted;
      y_out = y_in + x_shifted;
      z_out = z_in - $signed(ATAN);
    end else begin
      x_out = x_in + y_shifted;
      y_out = y_in - x_shifted;
      z_out = z_in + $signed(ATAN);
    end
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (SHIFT >= XY_WIDTH) begin : g_shift_check
    $error("sal_cordic_stage: SHIFT %0d must be below XY_WIDTH %0d", SHIFT, XY_WIDTH);
  end

endmodule
