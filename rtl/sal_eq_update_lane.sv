// ============================================================================
// sal_eq_update_lane.sv: one tap of the equalizer tap update
// ============================================================================

module sal_eq_update_lane
  import sal_pkg::*;
#(
    parameter int unsigned MU_W   = 5,
    parameter int unsigned LEAK_W = 4
) (
    input  logic               clk,
    input  tap_t               tap,
    input  t2_t                sample,
    input  cplx_t              error,
    input  logic  [LEAK_W-1:0] leak,
    input  logic  [  MU_W-1:0] mu,
    output tap_t               tap_next,
    output logic               clamp_i,
    output logic               clamp_q
);

  localparam int unsigned PRODUCT_W = ERR_W + T2_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned BIAS_W = (1 << MU_W) - 1;
  localparam int unsigned ROUND_W = ((SUM_W > BIAS_W) ? SUM_W : BIAS_W) + 1;
  localparam int unsigned KEEP_W = TAP_W + 1;
  localparam int unsigned DIFF_W = ((SUM_W > KEEP_W) ? SUM_W : KEEP_W) + 1;
  localparam int unsigned HIGH_W = DIFF_W - TAP_W + 1;
  localparam logic signed [TAP_W-1:0] TAP_MAX = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam logic signed [TAP_W-1:0] TAP_MIN = {1'b1, {(TAP_W - 1) {1'b0}}};
  localparam logic signed [TAP_W-1:0] TAP_ZERO = '0;

  // Bits above the tap width must all equal its sign bit
  function automatic logic out_of_range(input logic [HIGH_W-1:0] high);
    return !((&high) || !(|high));
  endfunction

  function automatic logic signed [TAP_W-1:0] saturate(input logic signed [DIFF_W-1:0] value);
    return out_of_range(value[DIFF_W-1:TAP_W-1]) ? (value[DIFF_W-1] ? TAP_MIN : TAP_MAX) :
        value[TAP_W-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Stage 1: error products and leaked tap
  // --------------------------------------------------------------------------
  // The zero is signed on purpose: an unsigned '0 would make the conditional
  // unsigned and turn the arithmetic shift into a logical one.
  logic signed [    TAP_W-1:0] leak_i;
  logic signed [    TAP_W-1:0] leak_q;
  logic signed [PRODUCT_W-1:0] product_ii_q;
  logic signed [PRODUCT_W-1:0] product_qq_q;
  logic signed [PRODUCT_W-1:0] product_qi_q;
  logic signed [PRODUCT_W-1:0] product_iq_q;
  logic signed [   KEEP_W-1:0] keep_i_q;
  logic signed [   KEEP_W-1:0] keep_q_q;

  assign leak_i = (leak == '0) ? TAP_ZERO : ($signed(tap.i) >>> leak);
  assign leak_q = (leak == '0) ? TAP_ZERO : ($signed(tap.q) >>> leak);

  always_ff @(posedge clk) begin
    product_ii_q <= PRODUCT_W'($signed(error.i)) * PRODUCT_W'($signed(sample.i));
    product_qq_q <= PRODUCT_W'($signed(error.q)) * PRODUCT_W'($signed(sample.q));
    product_qi_q <= PRODUCT_W'($signed(error.q)) * PRODUCT_W'($signed(sample.i));
    product_iq_q <= PRODUCT_W'($signed(error.i)) * PRODUCT_W'($signed(sample.q));
    keep_i_q     <= KEEP_W'($signed(tap.i)) - KEEP_W'(leak_i);
    keep_q_q     <= KEEP_W'($signed(tap.q)) - KEEP_W'(leak_q);
  end

  // --------------------------------------------------------------------------
  // Stage 2: product sums
  // --------------------------------------------------------------------------
  logic signed [ SUM_W-1:0] sum_i_q;
  logic signed [ SUM_W-1:0] sum_q_q;
  logic signed [KEEP_W-1:0] keep_i_sum_q;
  logic signed [KEEP_W-1:0] keep_q_sum_q;

  always_ff @(posedge clk) begin
    sum_i_q      <= SUM_W'(product_ii_q) + SUM_W'(product_qq_q);
    sum_q_q      <= SUM_W'(product_qi_q) - SUM_W'(product_iq_q);
    keep_i_sum_q <= keep_i_q;
    keep_q_sum_q <= keep_q_q;
  end

  // --------------------------------------------------------------------------
  // Stage 3: rounded step
  // --------------------------------------------------------------------------
  logic signed [ROUND_W-1:0] round_bias;
  logic signed [  SUM_W-1:0] step_i_q;
  logic signed [  SUM_W-1:0] step_q_q;
  logic signed [ KEEP_W-1:0] keep_i_step_q;
  logic signed [ KEEP_W-1:0] keep_q_step_q;

  assign round_bias = (mu == '0) ? '0 : (ROUND_W'(1) << (mu - 1'b1));

  always_ff @(posedge clk) begin
    step_i_q      <= SUM_W'((ROUND_W'(sum_i_q) + round_bias) >>> mu);
    step_q_q      <= SUM_W'((ROUND_W'(sum_q_q) + round_bias) >>> mu);
    keep_i_step_q <= keep_i_sum_q;
    keep_q_step_q <= keep_q_sum_q;
  end

  // --------------------------------------------------------------------------
  // Stage 4: new tap with saturation
  // --------------------------------------------------------------------------
  logic signed [DIFF_W-1:0] diff_i;
  logic signed [DIFF_W-1:0] diff_q;

  assign diff_i = DIFF_W'(keep_i_step_q) - DIFF_W'(step_i_q);
  assign diff_q = DIFF_W'(keep_q_step_q) - DIFF_W'(step_q_q);

  always_ff @(posedge clk) begin
    tap_next.i <= saturate(diff_i);
    tap_next.q <= saturate(diff_q);
    clamp_i    <= out_of_range(diff_i[DIFF_W-1:TAP_W-1]);
    clamp_q    <= out_of_range(diff_q[DIFF_W-1:TAP_W-1]);
  end

endmodule
