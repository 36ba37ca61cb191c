// ============================================================================
// sal_slicer.sv: QAM decision, cross corner fold and Sato beta
// ============================================================================

module sal_slicer
  import sal_pkg::*;
(
    input  logic                      clk,
    // Cycle 0
    input  qam_e                      qam,
    input  cplx_t                     zd,
    // Cycle 2, registered
    output cplx_t                     decision,
    output cplx_t                     beta,
    output logic        [LEVEL_W-1:0] level_i,
    output logic        [LEVEL_W-1:0] level_q,
    output logic signed [ SOFT_W-1:0] soft_i,
    output logic signed [ SOFT_W-1:0] soft_q
);

  // --------------------------------------------------------------------------
  // Constellation tables
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_LEVELS = 2 ** LEVEL_W;
  localparam int unsigned CODE_W = $bits(qam_e);
  localparam int unsigned NUM_CODES = 2 ** CODE_W;
  localparam int unsigned MAGNITUDE_W = Z_W + 1;
  localparam int unsigned SOFT_SHIFT = Z_W - SOFT_W;

  // Largest level magnitude kept on the edge of a cross constellation
  localparam int unsigned QAM32_EDGE = 3;
  localparam int unsigned QAM128_EDGE = 7;

  localparam logic signed [Z_W:0] SOFT_BIAS = (Z_W + 1)'(1) <<< (SOFT_SHIFT - 1);
  localparam logic signed [SOFT_W-1:0] SOFT_MAX = {1'b0, {(SOFT_W - 1) {1'b1}}};
  localparam logic signed [SOFT_W-1:0] SOFT_MIN = {1'b1, {(SOFT_W - 1) {1'b0}}};

  typedef logic [MAX_LEVELS-1:0][Z_W-1:0] value_row_t;
  typedef value_row_t [NUM_CODES-1:0] value_table_t;
  typedef logic [NUM_CODES-1:0][MAX_LEVELS-1:0] mask_table_t;
  typedef logic [NUM_CODES-1:0][Z_W-1:0] beta_table_t;
  typedef logic [CODE_W-1:0] code_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // Codes above 256-QAM are sliced as 16-QAM
  function automatic int unsigned constellation(input int unsigned code);
    return (code > int'(QAM256)) ? int'(QAM16) : code;
  endfunction

  // Comparator j (1 to L - 1) sits at (2j - L) G, entry 0 is unused
  function automatic value_table_t threshold_table();
    value_table_t entries;
    entries = '0;
    for (int unsigned code = 0; code < NUM_CODES; code++) begin
      int levels;
      int grid;
      levels = int'(QAM_LEVELS[constellation(code)]);
      grid   = int'(QAM_GRID[constellation(code)]);
      for (int j = 1; j < levels; j++) begin
        entries[code][j] = Z_W'((2 * j - levels) * grid);
      end
    end
    return entries;
  endfunction

  // Level n decides (2n - L + 1) G
  function automatic value_table_t decision_table();
    value_table_t entries;
    entries = '0;
    for (int unsigned code = 0; code < NUM_CODES; code++) begin
      int levels;
      int grid;
      levels = int'(QAM_LEVELS[constellation(code)]);
      grid   = int'(QAM_GRID[constellation(code)]);
      for (int n = 0; n < levels; n++) begin
        entries[code][n] = Z_W'((2 * n - levels + 1) * grid);
      end
    end
    return entries;
  endfunction

  function automatic mask_table_t mask_table();
    mask_table_t entries;
    entries = '0;
    for (int unsigned code = 0; code < NUM_CODES; code++) begin
      for (int j = 1; j < int'(QAM_LEVELS[constellation(code)]); j++) begin
        entries[code][j] = 1'b1;
      end
    end
    return entries;
  endfunction

  function automatic beta_table_t beta_table();
    beta_table_t entries;
    for (int unsigned code = 0; code < NUM_CODES; code++) begin
      entries[code] = QAM_BETA[constellation(code)];
    end
    return entries;
  endfunction

  localparam value_table_t THRESHOLDS = threshold_table();
  localparam value_table_t DECISIONS = decision_table();
  localparam mask_table_t MASKS = mask_table();
  localparam beta_table_t BETAS = beta_table();

  // Corner levels of the cross constellations and where they fold to
  localparam int QAM32_LEVELS = int'(QAM_LEVELS[QAM32]);
  localparam int QAM128_LEVELS = int'(QAM_LEVELS[QAM128]);
  localparam level_t QAM32_LOW = level_t'((QAM32_LEVELS - 1 - QAM32_EDGE) / 2);
  localparam level_t QAM32_HIGH = level_t'((QAM32_LEVELS - 1 + QAM32_EDGE) / 2);
  localparam level_t QAM128_LOW = level_t'((QAM128_LEVELS - 1 - QAM128_EDGE) / 2);
  localparam level_t QAM128_HIGH = level_t'((QAM128_LEVELS - 1 + QAM128_EDGE) / 2);

  function automatic level_t count_levels(input logic signed [Z_W-1:0] value,
                                          input value_row_t thresholds,
                                          input logic [MAX_LEVELS-1:0] mask);
    level_t count;
    count = '0;
    for (int unsigned j = 1; j < MAX_LEVELS; j++) begin
      if (mask[j] && value >= $signed(thresholds[j])) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  function automatic logic [MAGNITUDE_W-1:0] magnitude(input logic signed [Z_W-1:0] value);
    logic signed [MAGNITUDE_W-1:0] wide;
    wide = MAGNITUDE_W'(value);
    return value[Z_W-1] ? -wide : wide;
  endfunction

  function automatic logic signed [SOFT_W-1:0] soft_value(input logic signed [Z_W-1:0] value);
    logic signed [Z_W:0] rounded;
    rounded = ((Z_W + 1)'(value) + SOFT_BIAS) >>> SOFT_SHIFT;
    if ((&rounded[Z_W:SOFT_W-1]) || !(|rounded[Z_W:SOFT_W-1])) begin
      soft_value = rounded[SOFT_W-1:0];
    end else begin
      soft_value = rounded[Z_W] ? SOFT_MIN : SOFT_MAX;
    end
  endfunction

  // ==========================================================================
  // Stage 1: comparators
  // ==========================================================================
  code_t                    code;
  code_t                    code_q;
  level_t                   count_i_q;
  level_t                   count_q_q;
  logic                     i_dominant_q;
  logic                     negative_i_q;
  logic                     negative_q_q;
  logic signed [SOFT_W-1:0] soft_i_q;
  logic signed [SOFT_W-1:0] soft_q_q;

  assign code = code_t'(qam);

  always_ff @(posedge clk) begin
    code_q       <= code;
    count_i_q    <= count_levels(zd.i, THRESHOLDS[code], MASKS[code]);
    count_q_q    <= count_levels(zd.q, THRESHOLDS[code], MASKS[code]);
    i_dominant_q <= magnitude(zd.i) >= magnitude(zd.q);
    negative_i_q <= zd.i[Z_W-1];
    negative_q_q <= zd.q[Z_W-1];
    soft_i_q     <= soft_value(zd.i);
    soft_q_q     <= soft_value(zd.q);
  end

  // ==========================================================================
  // Stage 2: corner fold, decision and beta
  // ==========================================================================
  level_t fold_low;
  level_t fold_high;
  logic   cross_shape;
  logic   outer_i;
  logic   outer_q;
  logic   corner;
  level_t level_i_next;
  level_t level_q_next;

  always_comb begin
    cross_shape = 1'b1;
    fold_low    = QAM128_LOW;
    fold_high   = QAM128_HIGH;
    unique case (code_q)
      code_t'(QAM32): begin
        fold_low  = QAM32_LOW;
        fold_high = QAM32_HIGH;
      end
      code_t'(QAM128): ;
      default: cross_shape = 1'b0;
    endcase

    outer_i = (count_i_q < fold_low) || (count_i_q > fold_high);
    outer_q = (count_q_q < fold_low) || (count_q_q > fold_high);
    corner = cross_shape && outer_i && outer_q;

    level_i_next = count_i_q;
    level_q_next = count_q_q;
    if (corner && i_dominant_q) begin
      level_q_next = (count_q_q < fold_low) ? fold_low : fold_high;
    end else if (corner) begin
      level_i_next = (count_i_q < fold_low) ? fold_low : fold_high;
    end
  end

  always_ff @(posedge clk) begin
    level_i    <= level_i_next;
    level_q    <= level_q_next;
    decision.i <= DECISIONS[code_q][level_i_next];
    decision.q <= DECISIONS[code_q][level_q_next];
    beta.i     <= negative_i_q ? -BETAS[code_q] : BETAS[code_q];
    beta.q     <= negative_q_q ? -BETAS[code_q] : BETAS[code_q];
    soft_i     <= soft_i_q;
    soft_q     <= soft_q_q;
  end

endmodule
