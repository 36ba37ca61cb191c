// ============================================================================
// sal_search_capture.sv: ring-weighted fourth power and capture sums
// ============================================================================

module sal_search_capture
  import sal_pkg::*;
#(
    parameter int unsigned SUM_CYCLE = 13
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    // Static: ring-weighted or plain fourth power
    input  logic                                          ring_weights,
    // Cycle 0: equalizer output
    input  cplx_t                                         z,
    // Cycle 1: constellation of the symbol
    input  qam_e                                          qam,
    // Cycle SUM_CYCLE - 1: capture position and sums from the slot header
    input  logic                                          valid,
    input  logic                                          capturing,
    input  logic           [              SEARCH_D_W-1:0] symbol,
    input  logic           [$clog2(CAPTURE_PER_WORD)-1:0] entry,
    input  capture_sum_t                                  cap_sum,
    input  capture_entry_t [        CAPTURE_PER_WORD-2:0] cap_word,
    // Cycle SUM_CYCLE + 1, registered
    output capture_sum_t                                  cap_sum_next,
    output capture_entry_t [        CAPTURE_PER_WORD-2:0] cap_word_next,
    output logic                                          word_done,
    output capture_entry_t [        CAPTURE_PER_WORD-1:0] word
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned ENTRY_INDEX_W = $clog2(CAPTURE_PER_WORD);
  localparam int unsigned WEIGHTED_CYCLE = 6;
  localparam int unsigned WEIGHTED_HOLD = SUM_CYCLE - WEIGHTED_CYCLE;

  localparam int unsigned SQUARE_W = 2 * Z_W;
  localparam int unsigned POWER2_W = SQUARE_W + 1;
  localparam int unsigned POWER2_SHIFT = 13;
  localparam int unsigned HALF_W = 18;
  localparam int unsigned HALF_PRODUCT_W = 2 * HALF_W;
  localparam int unsigned POWER4_W = HALF_PRODUCT_W + 1;
  localparam int unsigned POWER4_SHIFT = 18;
  localparam int unsigned MAGNITUDE_SHIFT = 12;
  localparam int unsigned MAGNITUDE_W = SQUARE_W - MAGNITUDE_SHIFT;
  localparam int unsigned RING_PRODUCT_W = MAGNITUDE_W + RING_K_W;
  localparam int unsigned RING_SHIFT = 20;
  localparam int unsigned RING_FULL_W = RING_PRODUCT_W + 1 - RING_SHIFT;
  localparam int unsigned WEIGHTED_W = FOURTH_W + 1;
  localparam int unsigned TOTAL_W = CAPTURE_SUM_W + 1;
  localparam int unsigned LAST_SYMBOL = SEARCH_D - 1;
  localparam int unsigned LAST_ENTRY = CAPTURE_PER_WORD - 1;

  localparam logic [RING_FULL_W-1:0] RING_MAX = RING_FULL_W'(NUM_RINGS - 1);
  localparam logic [1:0] WEIGHT_PLUS = 2'b01;
  localparam logic [1:0] WEIGHT_MINUS = 2'b11;

  if (SUM_CYCLE <= WEIGHTED_CYCLE) begin : g_sum_cycle_check
    $error("sal_search_capture: sum cycle %0d before the weighted value", SUM_CYCLE);
  end

  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [HALF_PRODUCT_W-1:0] half_product_t;
  typedef logic signed [WEIGHTED_W-1:0] weighted_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  typedef struct packed {
    weighted_t q;
    weighted_t i;
  } weighted_pair_t;

  // Rounding shift and signed clamp
  function automatic logic signed [POWER4_W-1:0] round_shift(
      input logic signed [POWER4_W-1:0] value, input int unsigned shift);
    return (value + (POWER4_W'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [POWER4_W-1:0] clamp(input logic signed [POWER4_W-1:0] value,
                                                       input int unsigned width);
    logic signed [POWER4_W-1:0] upper;
    logic signed [POWER4_W-1:0] lower;
    upper = (POWER4_W'(1) <<< (width - 1)) - 1;
    lower = -(POWER4_W'(1) <<< (width - 1));
    if (value > upper) begin
      return upper;
    end
    if (value < lower) begin
      return lower;
    end
    return value;
  endfunction

  // ==========================================================================
  // Cycle 0: squares of Z
  // ==========================================================================
  square_t square_i_q;
  square_t square_q_q;
  square_t cross_q;

  always_ff @(posedge clk) begin
    square_i_q <= z.i * z.i;
    square_q_q <= z.q * z.q;
    cross_q    <= z.i * z.q;
  end

  // ==========================================================================
  // Cycle 1: square of Z, its magnitude and the ring scale
  // ==========================================================================
  logic signed [   POWER2_W-1:0] power2_i;
  logic        [MAGNITUDE_W-1:0] magnitude;
  logic        [   RING_K_W-1:0] ring_scale;
  logic signed [   POWER2_W-1:0] power2_i_q;
  square_t                       cross_2_q;
  logic        [MAGNITUDE_W-1:0] magnitude_q;
  logic        [   RING_K_W-1:0] ring_scale_q;
  qam_e                          qam_2_q;

  assign power2_i = POWER2_W'(square_i_q) - POWER2_W'(square_q_q);
  assign magnitude = MAGNITUDE_W'((SQUARE_W'(square_i_q) + SQUARE_W'(square_q_q)) >> MAGNITUDE_SHIFT);

  // Codes above 256-QAM take the 16-QAM constants
  always_comb begin
    ring_scale = QAM_RING_K[QAM16];
    for (int unsigned code = 0; code < $size(QAM_RING_K); code++) begin
      if (qam == qam_e'(code)) begin
        ring_scale = QAM_RING_K[code];
      end
    end
  end

  always_ff @(posedge clk) begin
    power2_i_q   <= power2_i;
    cross_2_q    <= cross_q;
    magnitude_q  <= magnitude;
    ring_scale_q <= ring_scale;
    qam_2_q      <= qam;
  end

  // ==========================================================================
  // Cycle 2: square of Z rounded, and the ring product
  // ==========================================================================
  // round(2 Z.i Z.q, 13) is taken as round(Z.i Z.q, 12), which is exact
  half_t                      half_i_q;
  half_t                      half_q_q;
  logic  [RING_PRODUCT_W-1:0] ring_product_q;
  qam_e                       qam_3_q;

  always_ff @(posedge clk) begin
    half_i_q       <= HALF_W'(clamp(round_shift(POWER4_W'(power2_i_q), POWER2_SHIFT), HALF_W));
    half_q_q       <= HALF_W'(clamp(round_shift(POWER4_W'(cross_2_q), POWER2_SHIFT - 1), HALF_W));
    ring_product_q <= RING_PRODUCT_W'(magnitude_q) * RING_PRODUCT_W'(ring_scale_q);
    qam_3_q        <= qam_2_q;
  end

  // ==========================================================================
  // Cycle 3: fourth-power products and the ring index
  // ==========================================================================
  half_product_t                   half_square_i_q;
  half_product_t                   half_square_q_q;
  half_product_t                   half_cross_q;
  logic          [RING_FULL_W-1:0] ring_full;
  logic          [RING_FULL_W-1:0] ring_full_q;
  qam_e                            qam_4_q;

  assign ring_full = RING_FULL_W'(((RING_PRODUCT_W + 1)'(ring_product_q)
                                   + ((RING_PRODUCT_W + 1)'(1) << (RING_SHIFT - 2)))
                                  >> RING_SHIFT);

  always_ff @(posedge clk) begin
    half_square_i_q <= half_i_q * half_i_q;
    half_square_q_q <= half_q_q * half_q_q;
    half_cross_q    <= half_i_q * half_q_q;
    ring_full_q     <= ring_full;
    qam_4_q         <= qam_3_q;
  end

  // ==========================================================================
  // Cycle 4: fourth power and ring
  // ==========================================================================
  logic signed   [POWER4_W-1:0] power4_i;
  logic signed   [POWER4_W-1:0] power4_i_q;
  half_product_t                cross_5_q;
  logic          [  RING_W-1:0] ring_q;
  qam_e                         qam_5_q;

  assign power4_i = POWER4_W'(half_square_i_q) - POWER4_W'(half_square_q_q);

  always_ff @(posedge clk) begin
    power4_i_q <= power4_i;
    cross_5_q  <= half_cross_q;
    ring_q     <= (ring_full_q > RING_MAX) ? RING_W'(NUM_RINGS - 1) : ring_full_q[RING_W-1:0];
    qam_5_q    <= qam_4_q;
  end

  // ==========================================================================
  // Cycle 5: fourth power rounded, and the ring weight
  // ==========================================================================
  // round(2 s.i s.q, 18) is taken as round(s.i s.q, 17), which is exact. The
  // plain fourth power weighs every ring by +1, empty rings included.
  logic  [1:0] ring_sign;
  logic  [1:0] weight;
  logic  [1:0] weight_q;
  cplx_t       fourth_q;

  always_comb begin
    ring_sign = QAM_RING_SIGN[QAM16][ring_q];
    for (int unsigned code = 0; code < $size(QAM_RING_K); code++) begin
      if (qam_5_q == qam_e'(code)) begin
        ring_sign = QAM_RING_SIGN[code][ring_q];
      end
    end
  end

  assign weight = ring_weights ? ring_sign : WEIGHT_PLUS;

  always_ff @(posedge clk) begin
    fourth_q.i <= FOURTH_W'(clamp(round_shift(power4_i_q, POWER4_SHIFT), FOURTH_W));
    fourth_q.q <= FOURTH_W'(clamp(round_shift(POWER4_W'(cross_5_q), POWER4_SHIFT - 1), FOURTH_W));
    weight_q   <= weight;
  end

  // ==========================================================================
  // Cycle 6: weighted fourth power, held until the sum
  // ==========================================================================
  weighted_pair_t                   weighted;
  weighted_pair_t [WEIGHTED_HOLD:1] weighted_q;

  always_comb begin
    weighted = '0;
    if (weight_q == WEIGHT_PLUS) begin
      weighted.i = WEIGHTED_W'(fourth_q.i);
      weighted.q = WEIGHTED_W'(fourth_q.q);
    end else if (weight_q == WEIGHT_MINUS) begin
      weighted.i = -WEIGHTED_W'(fourth_q.i);
      weighted.q = -WEIGHTED_W'(fourth_q.q);
    end
  end

  always_ff @(posedge clk) begin
    weighted_q[1] <= weighted;
    for (int unsigned stage = 2; stage <= WEIGHTED_HOLD; stage++) begin
      weighted_q[stage] <= weighted_q[stage-1];
    end
  end

  // ==========================================================================
  // Cycle SUM_CYCLE: capture sum and entry
  // ==========================================================================
  logic                                  capturing_q;
  logic           [      SEARCH_D_W-1:0] symbol_q;
  logic           [   ENTRY_INDEX_W-1:0] entry_q;
  capture_sum_t                          cap_sum_q;
  capture_entry_t [CAPTURE_PER_WORD-2:0] cap_word_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capturing_q <= 1'b0;
    end else begin
      capturing_q <= valid && capturing;
    end
  end

  always_ff @(posedge clk) begin
    symbol_q   <= symbol;
    entry_q    <= entry;
    cap_sum_q  <= cap_sum;
    cap_word_q <= cap_word;
  end

  // The sum of four weighted values can reach 2^17, one more than the field
  // holds, so it is formed one bit wider. Only the sums of the first three
  // symbols are stored, and they always fit.
  total_t                                total_i;
  total_t                                total_q;
  capture_entry_t                        completed;
  logic                                  entry_complete;
  capture_sum_t                          sum_next;
  capture_entry_t [CAPTURE_PER_WORD-2:0] pending_next;
  logic                                  word_next;

  assign total_i = TOTAL_W'(cap_sum_q.i) + TOTAL_W'(weighted_q[WEIGHTED_HOLD].i);
  assign total_q = TOTAL_W'(cap_sum_q.q) + TOTAL_W'(weighted_q[WEIGHTED_HOLD].q);
  assign completed.i = CAPTURE_W'(clamp(round_shift(POWER4_W'(total_i), CAPTURE_SHIFT), CAPTURE_W));
  assign completed.q = CAPTURE_W'(clamp(round_shift(POWER4_W'(total_q), CAPTURE_SHIFT), CAPTURE_W));
  assign entry_complete = symbol_q == SEARCH_D_W'(LAST_SYMBOL);

  always_comb begin
    sum_next     = cap_sum_q;
    pending_next = cap_word_q;
    word_next    = 1'b0;
    if (capturing_q && !entry_complete) begin
      sum_next.i = total_i[CAPTURE_SUM_W-1:0];
      sum_next.q = total_q[CAPTURE_SUM_W-1:0];
    end else if (capturing_q) begin
      sum_next = '0;
      if (entry_q == ENTRY_INDEX_W'(LAST_ENTRY)) begin
        word_next = 1'b1;
      end else begin
        pending_next[entry_q] = completed;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_done <= 1'b0;
    end else begin
      word_done <= word_next;
    end
  end

  always_ff @(posedge clk) begin
    cap_sum_next  <= sum_next;
    cap_word_next <= pending_next;
    word          <= {completed, cap_word_q};
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  stored_sum_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capturing_q && !entry_complete
                   |-> total_i[TOTAL_W-1] == total_i[TOTAL_W-2]
                   && total_q[TOTAL_W-1] == total_q[TOTAL_W-2]);

  sum_restarts_after_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capturing_q && entry_complete |=> cap_sum_next == '0);

  word_only_when_capturing :
  assert property (@(posedge clk) disable iff (!rst_n) word_next |-> capturing_q);
`endif

endmodule
