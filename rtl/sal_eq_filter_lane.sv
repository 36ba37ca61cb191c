// ============================================================================
// sal_eq_filter_lane.sv: one complex tap product of the filter
// ============================================================================

module sal_eq_filter_lane
  import sal_pkg::*;
#(
    localparam int unsigned PRODUCT_W = TAP_W + T2_W,
    localparam int unsigned LANE_W = PRODUCT_W + 1
) (
    input  logic                     clk,
    input  tap_t                     tap,
    input  t2_t                      sample,
    output logic signed [LANE_W-1:0] product_i,
    output logic signed [LANE_W-1:0] product_q
);

  logic signed [PRODUCT_W-1:0] product_ii_q;
  logic signed [PRODUCT_W-1:0] product_qq_q;
  logic signed [PRODUCT_W-1:0] product_iq_q;
  logic signed [PRODUCT_W-1:0] product_qi_q;

  // Products
  always_ff @(posedge clk) begin
    product_ii_q <= PRODUCT_W'($signed(tap.i)) * PRODUCT_W'($signed(sample.i));
    product_qq_q <= PRODUCT_W'($signed(tap.q)) * PRODUCT_W'($signed(sample.q));
    product_iq_q <= PRODUCT_W'($signed(tap.i)) * PRODUCT_W'($signed(sample.q));
    product_qi_q <= PRODUCT_W'($signed(tap.q)) * PRODUCT_W'($signed(sample.i));
  end

  // Complex sum, first add of the next stage
  assign product_i = LANE_W'(product_ii_q) - LANE_W'(product_qq_q);
  assign product_q = LANE_W'(product_iq_q) + LANE_W'(product_qi_q);

endmodule
