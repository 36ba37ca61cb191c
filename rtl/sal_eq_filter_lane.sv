// ============================================================================
// sal_eq_filter_lane.sv: one complex tap product of the filter
// ============================================================================

module sal_eq_filter_lane
  import sal_pkg::*;
#(
    localparam int unsigned PROD_W = TAP_W + T2_W,
    localparam int unsigned LANE_W = PROD_W + 1
) (
    input  logic                     clk,
    input  tap_t                     tap,
    input  t2_t                      sample,
    output logic signed [LANE_W-1:0] product_i,
    output logic signed [LANE_W-1:0] product_q
);

  logic signed [PROD_W-1:0] prod_ii_q;
  logic signed [PROD_W-1:0] prod_qq_q;
  logic signed [PROD_W-1:0] prod_iq_q;
  logic signed [PROD_W-1:0] prod_qi_q;

  // Products
  always_ff @(posedge clk) begin
    prod_ii_q <= PROD_W'($signed(tap.i)) * PROD_W'($signed(sample.i));
    prod_qq_q <= PROD_W'($signed(tap.q)) * PROD_W'($signed(sample.q));
    prod_iq_q <= PROD_W'($signed(tap.i)) * PROD_W'($signed(sample.q));
    prod_qi_q <= PROD_W'($signed(tap.q)) * PROD_W'($signed(sample.i));
  end

  // Complex sum, first add of the next stage
  assign product_i = LANE_W'(prod_ii_q) - LANE_W'(prod_qq_q);
  assign product_q = LANE_W'(prod_iq_q) + LANE_W'(prod_qi_q);

endmodule
