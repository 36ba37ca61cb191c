// ============================================================================
// tb_sal_eq_reduced.sv: six-tap engine against the model-checked full engine
// ============================================================================

module tb_sal_eq_reduced;

  import sal_pkg::*;

  localparam int unsigned REDUCED_TAPS = 6;
  localparam int unsigned REDUCED_ROW_TAPS = 2;
  localparam int unsigned REDUCED_ROWS = REDUCED_TAPS / REDUCED_ROW_TAPS;
  localparam int unsigned REDUCED_ROW_W = $clog2(REDUCED_ROWS);
  localparam int unsigned REDUCED_SAT_COUNT_W = $clog2(2 * REDUCED_TAPS + 1);
  localparam int unsigned SLOTS = 40000;
  localparam int unsigned MAX_GAP = 6;
  localparam int unsigned DRAIN_CYCLES = 2 * FILTER_LATENCY;
  localparam int unsigned WATCHDOG_CYCLES = SLOTS * (SLOT_CYCLES + MAX_GAP) + DRAIN_CYCLES + 1000;
  localparam int unsigned MAX_ERRORS = 10;

  localparam logic signed [TAP_W-1:0] TAP_HIGH = {1'b0, {(TAP_W - 1) {1'b1}}};
  localparam logic signed [TAP_W-1:0] TAP_LOW = {1'b1, {(TAP_W - 1) {1'b0}}};
  localparam logic signed [T2_W-1:0] SAMPLE_HIGH = {1'b0, {(T2_W - 1) {1'b1}}};
  localparam logic signed [T2_W-1:0] SAMPLE_LOW = {1'b1, {(T2_W - 1) {1'b0}}};
  localparam logic signed [Z_W-1:0] Z_HIGH = {1'b0, {(Z_W - 1) {1'b1}}};
  localparam logic signed [Z_W-1:0] Z_LOW = {1'b1, {(Z_W - 1) {1'b0}}};

  // Tap styles of a slot
  typedef enum int unsigned {
    TAPS_RANDOM,
    TAPS_RAIL,
    TAPS_SMALL,
    TAPS_MIXED
  } tap_style_e;

  // The comparison is cycle for cycle only when both engines take the same
  // slot cycles, and every shared tap must sit in a full row no later than
  // its reduced row.
  if (REDUCED_ROWS != NUM_ROWS || ROW_TAPS < REDUCED_ROW_TAPS) begin : g_size_check
    $error(
        "reduced engine of %0d rows of %0d does not line up with %0d rows of %0d",
        REDUCED_ROWS,
        REDUCED_ROW_TAPS,
        NUM_ROWS,
        ROW_TAPS
    );
  end

  // ==========================================================================
  // Reduced port types
  // ==========================================================================
  typedef struct packed {
    tap_t [REDUCED_ROW_TAPS-1:0] taps;
    t2_t [REDUCED_ROW_TAPS-1:0]  delay;
  } reduced_row_t;

  typedef struct packed {
    logic                     valid;
    logic [REDUCED_ROW_W-1:0] row;
    reduced_row_t             data;
  } reduced_row_rd_t;

  typedef struct packed {
    logic                     valid;
    chan_t                    channel;
    logic [REDUCED_ROW_W-1:0] row;
    reduced_row_t             data;
  } reduced_row_wb_t;

  typedef struct packed {
    logic                           valid;
    cplx_t                          y;
    logic [REDUCED_SAT_COUNT_W-1:0] sat_count;
  } reduced_rsp_t;

  // ==========================================================================
  // Engines
  // ==========================================================================
  logic            clk;
  logic            rst_n;
  slot_t           slot;
  row_rd_t         full_row_rd;
  row_wb_t         full_row_wb;
  filter_rsp_t     full_rsp;
  reduced_row_rd_t reduced_row_rd;
  reduced_row_wb_t reduced_row_wb;
  reduced_rsp_t    reduced_rsp;

  sal_equalizer #(
      .slot_t  (slot_t),
      .row_rd_t(row_rd_t),
      .row_wb_t(row_wb_t),
      .rsp_t   (filter_rsp_t)
  ) u_full (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .row_rd    (full_row_rd),
      .row_wb    (full_row_wb),
      .filter_rsp(full_rsp)
  );

  // Port types are left at their defaults, as in the layout flow
  sal_equalizer #(
      .NUM_TAPS(REDUCED_TAPS),
      .ROW_TAPS(REDUCED_ROW_TAPS)
  ) u_reduced (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (slot),
      .row_rd    (reduced_row_rd),
      .row_wb    (reduced_row_wb),
      .filter_rsp(reduced_rsp)
  );

  // ==========================================================================
  // Clock, watchdog and reset
  // ==========================================================================
  `include "sal_unit_clock.svh"

  // ==========================================================================
  // Random stimulus
  // ==========================================================================
  tap_t        taps           [REDUCED_TAPS];
  t2_t         delay          [REDUCED_TAPS];

  // Statistics
  int unsigned errors;
  int unsigned responses;
  int unsigned writebacks;
  int unsigned saturating;
  int unsigned clipped;
  int unsigned peak_sat_count;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Rail values saturate on most updates that push outward, and small taps
  // keep the filter output off its rails
  function automatic logic signed [TAP_W-1:0] random_tap_part(input tap_style_e style);
    case (style)
      TAPS_RAIL: begin
        return chance(50) ? TAP_HIGH - TAP_W'($urandom_range(255)) :
            TAP_LOW + TAP_W'($urandom_range(255));
      end
      TAPS_SMALL: return TAP_W'(int'($urandom_range(8191)) - 4096);
      TAPS_MIXED: return random_tap_part(tap_style_e'($urandom_range(TAPS_SMALL)));
      default: return TAP_W'($urandom());
    endcase
  endfunction

  function automatic logic signed [T2_W-1:0] random_sample_part();
    case ($urandom_range(
        9
    ))
      0, 1: return chance(50) ? SAMPLE_HIGH : SAMPLE_LOW;
      2: return '0;
      default: return T2_W'($urandom());
    endcase
  endfunction

  function automatic logic signed [Z_W-1:0] random_error_part();
    return chance(10) ? (chance(50) ? Z_HIGH : Z_LOW) : Z_W'($urandom());
  endfunction

  function automatic slot_t random_slot(input bit valid);
    slot_t value;
    value = '0;
    for (int k = 0; k < $bits(slot_t) / 32 + 1; k++) begin
      value = (value << 32) | slot_t'($urandom());
    end
    value.valid = valid;
    if (valid) begin
      value.state.pend_flags = chance(15) ? 2'b00 : 2'($urandom_range(3, 1));
      value.state.pend_err.i = random_error_part();
      value.state.pend_err.q = random_error_part();
      value.state.pend_mu = chance(30) ? 5'($urandom_range(6)) : 5'($urandom());
      value.state.pend_leak = chance(50) ? 4'd0 : 4'($urandom());
      value.fresh.newer.i = random_sample_part();
      value.fresh.newer.q = random_sample_part();
      value.fresh.older.i = random_sample_part();
      value.fresh.older.q = random_sample_part();
    end
    return value;
  endfunction

  function automatic void random_context();
    tap_style_e style;
    style = tap_style_e'($urandom_range(TAPS_MIXED));
    for (int k = 0; k < REDUCED_TAPS; k++) begin
      taps[k].i  = random_tap_part(style);
      taps[k].q  = random_tap_part(style);
      delay[k].i = random_sample_part();
      delay[k].q = random_sample_part();
    end
  endfunction

  // Idle inputs carry random data with valid low
  function automatic void drive_idle();
    slot = random_slot(1'b0);
    full_row_rd.valid = 1'b0;
    full_row_rd.row = ROW_W'($urandom());
    for (int k = 0; k < ROW_TAPS; k++) begin
      full_row_rd.data.taps[k]  = tap_t'({$urandom(), $urandom()});
      full_row_rd.data.delay[k] = t2_t'($urandom());
    end
    reduced_row_rd.valid = 1'b0;
    reduced_row_rd.row   = REDUCED_ROW_W'($urandom());
    for (int k = 0; k < REDUCED_ROW_TAPS; k++) begin
      reduced_row_rd.data.taps[k]  = tap_t'({$urandom(), $urandom()});
      reduced_row_rd.data.delay[k] = t2_t'($urandom());
    end
  endfunction

  // Tap k is placed in row k / R and lane k % R, where R is the engine's lanes
  // per row. The full engine's taps and delay samples past the six shared
  // ones are held at zero.
  function automatic void drive_row(input int unsigned row);
    int unsigned tap;
    full_row_rd.valid = 1'b1;
    full_row_rd.row   = ROW_W'(row);
    full_row_rd.data  = '0;
    for (int k = 0; k < ROW_TAPS; k++) begin
      tap = ROW_TAPS * row + k;
      if (tap < REDUCED_TAPS) begin
        full_row_rd.data.taps[k]  = taps[tap];
        full_row_rd.data.delay[k] = delay[tap];
      end
    end
    reduced_row_rd.valid = 1'b1;
    reduced_row_rd.row   = REDUCED_ROW_W'(row);
    for (int k = 0; k < REDUCED_ROW_TAPS; k++) begin
      tap = REDUCED_ROW_TAPS * row + k;
      reduced_row_rd.data.taps[k] = taps[tap];
      reduced_row_rd.data.delay[k] = delay[tap];
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  // Shared taps as the full engine last wrote them back. The reduced engine
  // writes a tap back in the cycle of its own row, never before the full row
  // that holds the tap.
  tap_t written_taps [REDUCED_TAPS];
  t2_t  written_delay[REDUCED_TAPS];

  function automatic void fail_case(input string message);
    errors++;
    $display("MISMATCH cycle %0d %s", cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
  endfunction

  function automatic void compare(input string field, input logic [63:0] expected,
                                  input logic [63:0] got);
    if (expected !== got) begin
      fail_case($sformatf("%s full %0d reduced %0d", field, $signed(expected), $signed(got)));
    end
  endfunction

  task automatic check_filter();
    if ($isunknown(full_rsp.valid) || full_rsp.valid !== reduced_rsp.valid) begin
      fail_case($sformatf("filter_rsp.valid full %b reduced %b", full_rsp.valid, reduced_rsp.valid
                ));
      return;
    end
    if (!full_rsp.valid) begin
      return;
    end
    compare("filter_rsp.y.i", 64'(full_rsp.y.i), 64'(reduced_rsp.y.i));
    compare("filter_rsp.y.q", 64'(full_rsp.y.q), 64'(reduced_rsp.y.q));
    compare("filter_rsp.sat_count", 64'(full_rsp.sat_count), 64'(reduced_rsp.sat_count));
    responses++;
    if (full_rsp.sat_count != 0) begin
      saturating++;
    end
    if (full_rsp.y.i inside {Z_HIGH, Z_LOW} || full_rsp.y.q inside {Z_HIGH, Z_LOW}) begin
      clipped++;
    end
    if (int'(full_rsp.sat_count) > peak_sat_count) begin
      peak_sat_count = int'(full_rsp.sat_count);
    end
  endtask

  task automatic check_row_write();
    int unsigned tap;
    if ($isunknown(full_row_wb.valid) || full_row_wb.valid !== reduced_row_wb.valid) begin
      fail_case($sformatf("row_wb.valid full %b reduced %b", full_row_wb.valid, reduced_row_wb.valid
                ));
      return;
    end
    if (!full_row_wb.valid) begin
      return;
    end
    compare("row_wb.channel", 64'(full_row_wb.channel), 64'(reduced_row_wb.channel));
    compare("row_wb.row", 64'(full_row_wb.row), 64'(reduced_row_wb.row));
    for (int k = 0; k < ROW_TAPS; k++) begin
      tap = ROW_TAPS * int'(full_row_wb.row) + k;
      if (tap < REDUCED_TAPS) begin
        written_taps[tap]  = full_row_wb.data.taps[k];
        written_delay[tap] = full_row_wb.data.delay[k];
      end
    end
    for (int k = 0; k < REDUCED_ROW_TAPS; k++) begin
      tap = REDUCED_ROW_TAPS * int'(reduced_row_wb.row) + k;
      if (tap >= REDUCED_TAPS) begin
        fail_case($sformatf("reduced row_wb.row %0d out of range", reduced_row_wb.row));
        return;
      end
      compare($sformatf("tap[%0d].i", tap), 64'(written_taps[tap].i),
              64'(reduced_row_wb.data.taps[k].i));
      compare($sformatf("tap[%0d].q", tap), 64'(written_taps[tap].q),
              64'(reduced_row_wb.data.taps[k].q));
      compare($sformatf("delay[%0d].i", tap), 64'(written_delay[tap].i),
              64'(reduced_row_wb.data.delay[k].i));
      compare($sformatf("delay[%0d].q", tap), 64'(written_delay[tap].q),
              64'(reduced_row_wb.data.delay[k].q));
    end
    writebacks++;
  endtask

  task automatic next_cycle();
    @(negedge clk);
    check_filter();
    check_row_write();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    int unsigned seed;
    int unsigned gap;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    errors = 0;
    responses = 0;
    writebacks = 0;
    saturating = 0;
    clipped = 0;
    peak_sat_count = 0;
    drive_idle();

    apply_reset();

    // Slots back to back or with a random gap, three rows each
    for (int unsigned index = 0; index < SLOTS; index++) begin
      random_context();
      for (int unsigned row = 0; row < NUM_ROWS; row++) begin
        drive_idle();
        if (row == 0) begin
          slot = random_slot(1'b1);
        end
        drive_row(row);
        next_cycle();
      end
      gap = chance(60) ? 0 : $urandom_range(MAX_GAP, 1);
      repeat (gap) begin
        drive_idle();
        next_cycle();
      end
    end

    repeat (DRAIN_CYCLES) begin
      drive_idle();
      next_cycle();
    end

    $display("MEASURE compared_responses %0d compared_writebacks %0d", responses, writebacks);
    $display("responses with tap saturation %0d, largest sat_count %0d, clipped y %0d", saturating,
             peak_sat_count, clipped);
    if (responses != SLOTS || writebacks != SLOTS * NUM_ROWS) begin
      $fatal(1, "FAIL: %0d slots gave %0d responses and %0d write-backs", SLOTS, responses,
             writebacks);
    end
    if (saturating == 0 || saturating == responses || clipped == 0 || clipped == responses) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
