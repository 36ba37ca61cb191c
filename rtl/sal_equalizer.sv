// ============================================================================
// sal_equalizer.sv: equalizer engine, tap update and 48-tap filter
// ============================================================================

module sal_equalizer
  import sal_pkg::*;
#(
    // The sizes hide their sal_pkg namesakes on purpose, so that nothing inside
    // falls back to the full engine
    // verilator lint_off VARHIDDEN
    parameter  int unsigned NUM_TAPS    = sal_pkg::NUM_TAPS,
    parameter  int unsigned ROW_TAPS    = sal_pkg::ROW_TAPS,
    localparam int unsigned NUM_ROWS    = NUM_TAPS / ROW_TAPS,
    localparam int unsigned ROW_W       = $clog2(NUM_ROWS),
    localparam int unsigned SAT_COUNT_W = $clog2(2 * NUM_TAPS + 1),

    parameter type slot_t = sal_pkg::slot_t,
    parameter type row_rd_t = struct packed {
      logic             valid;
      logic [ROW_W-1:0] row;
      struct packed {
        tap_t [ROW_TAPS-1:0] taps;
        t2_t [ROW_TAPS-1:0]  delay;
      } data;
    },
    parameter type row_wb_t = struct packed {
      logic             valid;
      chan_t            channel;
      logic [ROW_W-1:0] row;
      struct packed {
        tap_t [ROW_TAPS-1:0] taps;
        t2_t [ROW_TAPS-1:0]  delay;
      } data;
    },
    parameter type rsp_t = struct packed {
      logic                   valid;
      cplx_t                  y;
      logic [SAT_COUNT_W-1:0] sat_count;
    }
) (
    // verilator lint_on VARHIDDEN
    input  logic    clk,
    input  logic    rst_n,
    // The configuration and the carrier state in the header are not used here
    // verilator lint_off UNUSEDSIGNAL
    input  slot_t   slot,
    // verilator lint_on UNUSEDSIGNAL
    input  row_rd_t row_rd,
    output row_wb_t row_wb,
    output rsp_t    filter_rsp
);

  // --------------------------------------------------------------------------
  // Sizes and stage offsets from the row read
  // --------------------------------------------------------------------------
  localparam int unsigned MU_W = $bits(slot.state.pend_mu);
  localparam int unsigned LEAK_W = $bits(slot.state.pend_leak);
  localparam int unsigned LANE_W = TAP_W + T2_W + 1;
  localparam int unsigned PAIR_W = LANE_W + 1;
  localparam int unsigned HALF_W = LANE_W + 3;
  localparam int unsigned ROW_SUM_W = LANE_W + 4;
  localparam int unsigned ACC_W = ROW_SUM_W + $clog2(NUM_ROWS);
  localparam int unsigned FILTER_SHIFT = 12;
  localparam int unsigned CLAMP_COUNT_W = $clog2(2 * ROW_TAPS + 1);
  localparam int unsigned TREE_LANES = 16;
  localparam int unsigned PAIRS = TREE_LANES / 2;
  localparam int unsigned QUADS = TREE_LANES / 4;

  localparam int unsigned INPUT_STAGE = 1;
  localparam int unsigned MU_STAGE = 3;
  localparam int unsigned WRITEBACK_STAGE = 5;
  localparam int unsigned ACC_STAGE = 9;
  localparam int unsigned ENGINE_LATENCY = (NUM_ROWS - 1) + ACC_STAGE + 1;

  localparam logic [ROW_W-1:0] FIRST_ROW = '0;
  localparam logic [ROW_W-1:0] LAST_ROW = ROW_W'(NUM_ROWS - 1);
  localparam logic signed [ACC_W-1:0] FILTER_BIAS = ACC_W'(1) <<< (FILTER_SHIFT - 1);
  localparam logic signed [Z_W-1:0] Z_MAX = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_MIN = {1'b1, {(Z_W - 1) {1'b0}}};

  typedef struct packed {
    chan_t             channel;
    cplx_t             error;
    logic [LEAK_W-1:0] leak;
    logic [MU_W-1:0]   mu;
  } header_t;

  typedef t2_t [ROW_TAPS-1:0] delay_row_t;

  typedef struct packed {
    tap_t [ROW_TAPS-1:0] taps;
    delay_row_t          delay;
  } row_t;

  function automatic logic signed [Z_W-1:0] filter_output(input logic signed [ACC_W-1:0] acc);
    logic signed [ACC_W-1:0] rounded;
    logic                    in_range;
    rounded  = (acc + FILTER_BIAS) >>> FILTER_SHIFT;
    in_range = (&rounded[ACC_W-1:Z_W-1]) || !(|rounded[ACC_W-1:Z_W-1]);
    return in_range ? rounded[Z_W-1:0] : (rounded[ACC_W-1] ? Z_MIN : Z_MAX);
  endfunction

  function automatic logic [CLAMP_COUNT_W-1:0] count_clamps(input logic [2*ROW_TAPS-1:0] clamps);
    logic [CLAMP_COUNT_W-1:0] count;
    count = '0;
    for (int unsigned bit_index = 0; bit_index < 2 * ROW_TAPS; bit_index++) begin
      count = count + CLAMP_COUNT_W'(clamps[bit_index]);
    end
    return count;
  endfunction

  // --------------------------------------------------------------------------
  // Size and latency checks
  // --------------------------------------------------------------------------
  // An engine with fewer rows than slot cycles answers that many cycles before
  // FILTER_LATENCY. The carrier does not allow for that, so such a build is
  // for layout only. Fewer lanes with every row in place keep the latency.
  if (ROW_TAPS < 2 || ROW_TAPS > TREE_LANES) begin : g_lane_check
    $error("equalizer ROW_TAPS %0d outside 2 to %0d", ROW_TAPS, TREE_LANES);
  end

  if (NUM_ROWS < 2 || NUM_ROWS > SLOT_CYCLES || NUM_ROWS * ROW_TAPS != NUM_TAPS) begin : g_row_check
    $error("equalizer NUM_TAPS %0d is not 2 to %0d rows of %0d", NUM_TAPS, SLOT_CYCLES, ROW_TAPS);
  end

  if (ENGINE_LATENCY + SLOT_CYCLES - NUM_ROWS != FILTER_LATENCY) begin : g_latency_check
    $error("equalizer latency %0d does not fit FILTER_LATENCY", ENGINE_LATENCY);
  end

  // Port types passed in must match the sizes
  if ($bits(row_rd.data) != $bits(row_t) || $bits(row_rd.row) != ROW_W) begin : g_row_rd_check
    $error("equalizer row_rd_t does not match ROW_TAPS %0d", ROW_TAPS);
  end

  if ($bits(row_wb.data) != $bits(row_t) || $bits(row_wb.row) != ROW_W) begin : g_row_wb_check
    $error("equalizer row_wb_t does not match ROW_TAPS %0d", ROW_TAPS);
  end

  if ($bits(filter_rsp.sat_count) != SAT_COUNT_W) begin : g_rsp_check
    $error("equalizer rsp_t does not match NUM_TAPS %0d", NUM_TAPS);
  end

  // --------------------------------------------------------------------------
  // Slot header
  // --------------------------------------------------------------------------
  // The header is held from S + 1 to S + 3, which covers the product stage of
  // every row because slots are at least three cycles apart. With both pending
  // flags clear the error and the leak are zeroed, which leaves the taps as
  // they are.
  header_t header_d;
  header_t header_q;
  logic    adapt;

  assign adapt = |slot.state.pend_flags;

  always_comb begin
    header_d.channel = slot.channel;
    header_d.error   = adapt ? slot.state.pend_err : '0;
    header_d.leak    = adapt ? slot.state.pend_leak : '0;
    header_d.mu      = slot.state.pend_mu;
  end

  always_ff @(posedge clk) begin
    if (slot.valid) begin
      header_q <= header_d;
    end
  end

  // --------------------------------------------------------------------------
  // Row tags
  // --------------------------------------------------------------------------
  logic  [      ACC_STAGE:INPUT_STAGE]            valid_q;
  logic  [      ACC_STAGE:INPUT_STAGE][ROW_W-1:0] row_index_q;
  chan_t [WRITEBACK_STAGE:INPUT_STAGE]            channel_q;
  logic  [       MU_STAGE:INPUT_STAGE][ MU_W-1:0] mu_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ACC_STAGE-1:INPUT_STAGE], row_rd.valid};
    end
  end

  always_ff @(posedge clk) begin
    row_index_q <= {row_index_q[ACC_STAGE-1:INPUT_STAGE], row_rd.row};
    channel_q <= {
      channel_q[WRITEBACK_STAGE-1:INPUT_STAGE], slot.valid ? header_d.channel : header_q.channel
    };
    mu_q <= {mu_q[MU_STAGE-1:INPUT_STAGE], slot.valid ? header_d.mu : header_q.mu};
  end

  // --------------------------------------------------------------------------
  // Row input
  // --------------------------------------------------------------------------
  // Row r's two newest delay samples come from the last two samples of row
  // r - 1, which is still in the input register, or the fresh pair for row 0.
  row_t       row_q;
  t2_t  [1:0] incoming;
  t2_t  [1:0] incoming_q;

  always_comb begin
    if (row_rd.row == FIRST_ROW) begin
      incoming[0] = slot.fresh.newer;
      incoming[1] = slot.fresh.older;
    end else begin
      incoming[0] = row_q.delay[ROW_TAPS-2];
      incoming[1] = row_q.delay[ROW_TAPS-1];
    end
  end

  always_ff @(posedge clk) begin
    row_q      <= row_rd.data;
    incoming_q <= incoming;
  end

  // --------------------------------------------------------------------------
  // Shifted delay row
  // --------------------------------------------------------------------------
  delay_row_t shifted;
  delay_row_t [WRITEBACK_STAGE:INPUT_STAGE+1] delay_q;

  always_comb begin
    shifted[0] = incoming_q[0];
    shifted[1] = incoming_q[1];
    for (int unsigned tap = 2; tap < ROW_TAPS; tap++) begin
      shifted[tap] = row_q.delay[tap-2];
    end
  end

  always_ff @(posedge clk) begin
    delay_q[INPUT_STAGE+1] <= shifted;
    for (int unsigned stage = INPUT_STAGE + 2; stage <= WRITEBACK_STAGE; stage++) begin
      delay_q[stage] <= delay_q[stage-1];
    end
  end

  // --------------------------------------------------------------------------
  // Update lanes
  // --------------------------------------------------------------------------
  tap_t [  ROW_TAPS-1:0] taps_next;
  logic [2*ROW_TAPS-1:0] clamps;

  for (genvar lane = 0; lane < ROW_TAPS; lane++) begin : g_update
    sal_eq_update_lane #(
        .MU_W  (MU_W),
        .LEAK_W(LEAK_W)
    ) u_lane (
        .clk     (clk),
        .tap     (row_q.taps[lane]),
        .sample  (row_q.delay[lane]),
        .error   (header_q.error),
        .leak    (header_q.leak),
        .mu      (mu_q[MU_STAGE]),
        .tap_next(taps_next[lane]),
        .clamp_i (clamps[2*lane]),
        .clamp_q (clamps[2*lane+1])
    );
  end

  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------
  always_comb begin
    row_wb            = '0;
    row_wb.valid      = valid_q[WRITEBACK_STAGE];
    row_wb.channel    = channel_q[WRITEBACK_STAGE];
    row_wb.row        = row_index_q[WRITEBACK_STAGE];
    row_wb.data.taps  = taps_next;
    row_wb.data.delay = delay_q[WRITEBACK_STAGE];
  end

  // --------------------------------------------------------------------------
  // Filter lanes
  // --------------------------------------------------------------------------
  // The adder tree keeps its sixteen inputs at every size. Lanes past ROW_TAPS
  // feed it zeros, which synthesis removes together with their adders.
  logic signed [LANE_W-1:0] product_i[TREE_LANES];
  logic signed [LANE_W-1:0] product_q[TREE_LANES];

  for (genvar lane = 0; lane < ROW_TAPS; lane++) begin : g_filter
    sal_eq_filter_lane u_lane (
        .clk      (clk),
        .tap      (taps_next[lane]),
        .sample   (delay_q[WRITEBACK_STAGE][lane]),
        .product_i(product_i[lane]),
        .product_q(product_q[lane])
    );
  end

  for (genvar lane = ROW_TAPS; lane < TREE_LANES; lane++) begin : g_spare
    assign product_i[lane] = '0;
    assign product_q[lane] = '0;
  end

  // --------------------------------------------------------------------------
  // Adder tree
  // --------------------------------------------------------------------------
  logic        [ PAIRS-1:0][PAIR_W-1:0] pair_i_q;
  logic        [ PAIRS-1:0][PAIR_W-1:0] pair_q_q;
  logic        [       1:0][HALF_W-1:0] half_i_q;
  logic        [       1:0][HALF_W-1:0] half_q_q;
  logic signed [HALF_W-1:0]             quad_i   [QUADS];
  logic signed [HALF_W-1:0]             quad_q   [QUADS];

  always_ff @(posedge clk) begin
    for (int unsigned pair = 0; pair < PAIRS; pair++) begin
      pair_i_q[pair] <= PAIR_W'(product_i[2*pair]) + PAIR_W'(product_i[2*pair+1]);
      pair_q_q[pair] <= PAIR_W'(product_q[2*pair]) + PAIR_W'(product_q[2*pair+1]);
    end
  end

  always_comb begin
    for (int unsigned quad = 0; quad < QUADS; quad++) begin
      quad_i[quad] = HALF_W'($signed(pair_i_q[2*quad])) + HALF_W'($signed(pair_i_q[2*quad+1]));
      quad_q[quad] = HALF_W'($signed(pair_q_q[2*quad])) + HALF_W'($signed(pair_q_q[2*quad+1]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned half = 0; half < 2; half++) begin
      half_i_q[half] <= quad_i[2*half] + quad_i[2*half+1];
      half_q_q[half] <= quad_q[2*half] + quad_q[2*half+1];
    end
  end

  // --------------------------------------------------------------------------
  // Saturation count per row
  // --------------------------------------------------------------------------
  logic [ACC_STAGE-1:WRITEBACK_STAGE+1][CLAMP_COUNT_W-1:0] clamp_count_q;

  always_ff @(posedge clk) begin
    clamp_count_q <= {clamp_count_q[ACC_STAGE-2:WRITEBACK_STAGE+1], count_clamps(clamps)};
  end

  // --------------------------------------------------------------------------
  // Row accumulation
  // --------------------------------------------------------------------------
  logic                          acc_valid;
  logic                          acc_first;
  logic signed [      ACC_W-1:0] acc_i_q;
  logic signed [      ACC_W-1:0] acc_q_q;
  logic        [SAT_COUNT_W-1:0] sat_count_q;
  logic signed [      ACC_W-1:0] acc_i_base;
  logic signed [      ACC_W-1:0] acc_q_base;
  logic        [SAT_COUNT_W-1:0] sat_count_base;

  assign acc_valid      = valid_q[ACC_STAGE-1];
  assign acc_first      = row_index_q[ACC_STAGE-1] == FIRST_ROW;
  assign acc_i_base     = acc_first ? '0 : acc_i_q;
  assign acc_q_base     = acc_first ? '0 : acc_q_q;
  assign sat_count_base = acc_first ? '0 : sat_count_q;

  always_ff @(posedge clk) begin
    if (acc_valid) begin
      acc_i_q     <= acc_i_base + ACC_W'($signed(half_i_q[0])) + ACC_W'($signed(half_i_q[1]));
      acc_q_q     <= acc_q_base + ACC_W'($signed(half_q_q[0])) + ACC_W'($signed(half_q_q[1]));
      sat_count_q <= sat_count_base + SAT_COUNT_W'(clamp_count_q[ACC_STAGE-1]);
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  logic                    rsp_valid_q;
  cplx_t                   rsp_y_q;
  logic  [SAT_COUNT_W-1:0] rsp_sat_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= valid_q[ACC_STAGE] && (row_index_q[ACC_STAGE] == LAST_ROW);
    end
  end

  always_ff @(posedge clk) begin
    rsp_y_q.i       <= filter_output(acc_i_q);
    rsp_y_q.q       <= filter_output(acc_q_q);
    rsp_sat_count_q <= sat_count_q;
  end

  always_comb begin
    filter_rsp           = '0;
    filter_rsp.valid     = rsp_valid_q;
    filter_rsp.y         = rsp_y_q;
    filter_rsp.sat_count = rsp_sat_count_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic [ENGINE_LATENCY:1] slot_history;
  logic [ENGINE_LATENCY:1] row_history;
  logic [ENGINE_LATENCY:1] writeback_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history <= '0;
    end else begin
      slot_history <= {slot_history[ENGINE_LATENCY-1:1], slot.valid};
    end
  end

  // Slot cycles that carry a row, counted from the slot start
  always_comb begin
    row_history       = '0;
    writeback_history = '0;
    for (int unsigned row = 1; row < NUM_ROWS; row++) begin
      row_history[row] = slot_history[row];
    end
    for (int unsigned row = 0; row < NUM_ROWS; row++) begin
      writeback_history[WRITEBACK_STAGE+row] = slot_history[WRITEBACK_STAGE+row];
    end
  end

  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row_order
    row_follows_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot.valid |-> ##row row_rd.valid && row_rd.row == ROW_W'(row));
  end

  row_only_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd.valid |-> slot.valid || (|row_history));

  slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot.valid |=> !slot.valid ##1 !slot.valid);

  filter_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> ##ENGINE_LATENCY filter_rsp.valid);

  filter_only_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   filter_rsp.valid |-> slot_history[ENGINE_LATENCY]);

  writeback_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd.valid |-> ##WRITEBACK_STAGE row_wb.valid);

  writeback_only_for_row :
  assert property (@(posedge clk) disable iff (!rst_n) row_wb.valid |-> |writeback_history);

  // Stop-and-go flags of the slot each row belongs to
  logic slot_flagged_q;
  logic row_flagged;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_flagged_q <= 1'b0;
    end else if (slot.valid) begin
      slot_flagged_q <= slot.state.pend_flags != '0;
    end
  end

  assign row_flagged = slot.valid ? slot.state.pend_flags != '0 : slot_flagged_q;

  taps_kept_without_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd.valid && !row_flagged |-> ##WRITEBACK_STAGE
                   row_wb.data.taps == $past(
      row_rd.data.taps, WRITEBACK_STAGE
  ));
`endif

endmodule
