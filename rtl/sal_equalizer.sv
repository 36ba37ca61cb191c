// ============================================================================
// sal_equalizer.sv: equalizer engine, tap update and 48-tap filter
// ============================================================================

module sal_equalizer
  import sal_pkg::*;
#(
    parameter type slot_t   = sal_pkg::slot_t,
    parameter type row_rd_t = sal_pkg::row_rd_t,
    parameter type row_wb_t = sal_pkg::row_wb_t,
    parameter type rsp_t    = sal_pkg::filter_rsp_t
) (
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
  localparam int unsigned PAIRS = ROW_TAPS / 2;
  localparam int unsigned QUADS = ROW_TAPS / 4;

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

  if (ENGINE_LATENCY != FILTER_LATENCY) begin : g_latency_check
    $error("equalizer latency %0d differs from FILTER_LATENCY", ENGINE_LATENCY);
  end

  typedef struct packed {
    chan_t             channel;
    cplx_t             error;
    logic [LEAK_W-1:0] leak;
    logic [MU_W-1:0]   mu;
  } header_t;

  typedef t2_t [ROW_TAPS-1:0] delay_row_t;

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
  ctx_row_t row_q;
  t2_t [1:0] incoming;
  t2_t [1:0] incoming_q;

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
  logic signed [LANE_W-1:0] product_i[ROW_TAPS];
  logic signed [LANE_W-1:0] product_q[ROW_TAPS];

  for (genvar lane = 0; lane < ROW_TAPS; lane++) begin : g_filter
    sal_eq_filter_lane u_lane (
        .clk      (clk),
        .tap      (taps_next[lane]),
        .sample   (delay_q[WRITEBACK_STAGE][lane]),
        .product_i(product_i[lane]),
        .product_q(product_q[lane])
    );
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
  logic [FILTER_LATENCY:1] slot_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_history <= '0;
    end else begin
      slot_history <= {slot_history[FILTER_LATENCY-1:1], slot.valid};
    end
  end

  row_0_with_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> row_rd.valid && row_rd.row == ROW_W'(0));

  row_1_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |=> row_rd.valid && row_rd.row == ROW_W'(1));

  row_2_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> ##2 row_rd.valid && row_rd.row == ROW_W'(2));

  row_only_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd.valid |-> slot.valid || slot_history[1] || slot_history[2]);

  slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) slot.valid |=> !slot.valid ##1 !slot.valid);

  filter_after_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   slot.valid |-> ##FILTER_LATENCY filter_rsp.valid);

  filter_only_for_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   filter_rsp.valid |-> slot_history[FILTER_LATENCY]);

  writeback_after_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_rd.valid |-> ##WRITEBACK_STAGE row_wb.valid);

  writeback_only_for_row :
  assert property (@(posedge clk) disable iff (!rst_n)
                   row_wb.valid |-> slot_history[WRITEBACK_STAGE] || slot_history[WRITEBACK_STAGE+1]
                   || slot_history[WRITEBACK_STAGE+2]);
`endif

endmodule
