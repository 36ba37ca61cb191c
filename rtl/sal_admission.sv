// ============================================================================
// sal_admission.sv: rate admission and partition checks
// ============================================================================

module sal_admission
  import sal_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        enable_access,
    input  logic                                        commit_access,
    input  logic         [NUM_CHANNELS-1:0]             request_bits,
    input  logic                                        write_complete,
    input  logic         [NUM_CHANNELS-1:0]             enabled,
    input  logic         [NUM_CHANNELS-1:0]             pending,
    input  logic         [NUM_CHANNELS-1:0][RATE_W-1:0] shadow_rate,
    input  logic         [NUM_CHANNELS-1:0][RATE_W-1:0] current_rate,
    input  chan_static_t [NUM_CHANNELS-1:0]             stat,
    input  logic         [  RATE_SUM_W-1:0]             rate_cap,
    output logic         [NUM_CHANNELS-1:0]             enable_accept,
    output logic         [NUM_CHANNELS-1:0]             commit_accept,
    output logic         [NUM_CHANNELS-1:0]             admit_refused,
    output logic         [NUM_CHANNELS-1:0]             part_refused
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // The rate tree keeps at least three levels for its two register stages.
  localparam int unsigned LEVELS = $clog2(NUM_CHANNELS) > 3 ? $clog2(NUM_CHANNELS) : 3;
  localparam int unsigned LEAVES = 2 ** LEVELS;

  localparam int unsigned DELTA_W = RATE_W + 1;
  localparam int unsigned DELTA_SUM_W = DELTA_W + LEVELS;
  localparam int unsigned RELEASE_SUM_W = RATE_W + LEVELS;
  localparam int unsigned HEADROOM_W = RATE_SUM_W + 1;
  localparam int unsigned UPDATE_W = DELTA_SUM_W + 1;

  localparam int unsigned PART_END_W = PART_SIZE_W + 1;
  localparam logic [PART_SIZE_W-1:0] PART_SIZE_MIN = PART_SIZE_W'(16);
  localparam logic [PART_END_W-1:0] PART_END_MAX = PART_END_W'(SAMPLE_RAM_DEPTH);

  // --------------------------------------------------------------------------
  // Requests of the access in progress
  // --------------------------------------------------------------------------
  // The sums start in the setup phase. Every input here changes only at an
  // APB completion, except that a pick can move a pending rate into the
  // active set, which leaves current_rate unchanged. APB holds paddr and
  // pwdata from setup to completion, so the sums are valid in the completion
  // cycle.
  logic [NUM_CHANNELS-1:0] requested;
  logic [NUM_CHANNELS-1:0] released;

  always_comb begin
    requested = '0;
    released  = '0;
    if (enable_access) begin
      requested = request_bits & ~enabled;
      released  = ~request_bits & enabled;
    end else if (commit_access) begin
      requested = request_bits & enabled;
    end
  end

  // --------------------------------------------------------------------------
  // Rate changes
  // --------------------------------------------------------------------------
  // The first level is registered in the setup phase, the levels up to the
  // last but one in the first access cycle, and the last level is added in
  // the completion cycle.
  logic [LEAVES-1:0][DELTA_W-1:0] request_term;
  logic [LEAVES-1:0][ RATE_W-1:0] release_term;

  always_comb begin
    request_term = '0;
    release_term = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      logic [RATE_W-1:0] old_rate;
      old_rate = enabled[c] ? current_rate[c] : '0;
      request_term[c] = requested[c] ? DELTA_W'(signed'({1'b0, shadow_rate[c]}) -
                                                  signed'({1'b0, old_rate})) : '0;
      release_term[c] = released[c] ? current_rate[c] : '0;
    end
  end

  for (genvar level = 1; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;
    localparam int unsigned REQUEST_W = DELTA_W + level;
    localparam int unsigned RELEASE_W = RATE_W + level;

    logic [NODES-1:0][REQUEST_W-1:0] request_add;
    logic [NODES-1:0][RELEASE_W-1:0] release_add;
    logic [NODES-1:0][REQUEST_W-1:0] request_node;
    logic [NODES-1:0][RELEASE_W-1:0] release_node;

    // Node sums
    if (level == 1) begin : g_leaf
      always_comb begin
        for (int unsigned n = 0; n < NODES; n++) begin
          request_add[n] = REQUEST_W'(signed'(request_term[2*n]))
              + REQUEST_W'(signed'(request_term[2*n+1]));
          release_add[n] = RELEASE_W'(release_term[2*n]) + RELEASE_W'(release_term[2*n+1]);
        end
      end
    end else begin : g_inner
      always_comb begin
        for (int unsigned n = 0; n < NODES; n++) begin
          request_add[n] = REQUEST_W'(signed'(g_level[level-1].request_node[2*n]))
              + REQUEST_W'(signed'(g_level[level-1].request_node[2*n+1]));
          release_add[n] = RELEASE_W'(g_level[level-1].release_node[2*n])
              + RELEASE_W'(g_level[level-1].release_node[2*n+1]);
        end
      end
    end

    // Stage registers
    if (level == 1 || level == LEVELS - 1) begin : g_stage
      always_ff @(posedge clk) begin
        request_node <= request_add;
        release_node <= release_add;
      end
    end else begin : g_through
      assign request_node = request_add;
      assign release_node = release_add;
    end
  end

  // --------------------------------------------------------------------------
  // Partition geometry and overlap
  // --------------------------------------------------------------------------
  // Partitions change only at APB completions, so these flops settle well
  // before the next access completes.
  logic [NUM_CHANNELS-1:0][  PART_END_W-1:0] part_end;
  logic [NUM_CHANNELS-1:0]                   geometry_ok_q;
  logic [NUM_CHANNELS-1:0][NUM_CHANNELS-1:0] overlap_q;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      part_end[c] = PART_END_W'(stat[c].part_base) + PART_END_W'(stat[c].part_size);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_ok_q <= '0;
      overlap_q     <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_CHANNELS; a++) begin
        geometry_ok_q[a] <= stat[a].part_size >= PART_SIZE_MIN && part_end[a] <= PART_END_MAX;
        for (int unsigned b = 0; b < NUM_CHANNELS; b++) begin
          overlap_q[a][b] <= a != b
              && PART_END_W'(stat[a].part_base) < part_end[b]
              && PART_END_W'(stat[b].part_base) < part_end[a];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Admitted sum and headroom
  // --------------------------------------------------------------------------
  // The sum follows a completion by one cycle and the headroom by two. The
  // next access completes three cycles after it at the earliest.
  logic        [   RATE_SUM_W-1:0] admitted_sum_q;
  logic signed [   HEADROOM_W-1:0] headroom_q;
  logic signed [  DELTA_SUM_W-1:0] update_request_q;
  logic        [RELEASE_SUM_W-1:0] update_release_q;
  logic        [   RATE_SUM_W-1:0] admitted_next;

  assign admitted_next = RATE_SUM_W'(UPDATE_W'(signed'({1'b0, admitted_sum_q}))
      + UPDATE_W'(update_request_q) - UPDATE_W'(signed'({1'b0, update_release_q})));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted_sum_q <= '0;
      headroom_q     <= HEADROOM_W'(signed'({1'b0, RATE_CAP_RESET}));
    end else begin
      admitted_sum_q <= admitted_next;
      headroom_q     <= signed'({1'b0, rate_cap}) - signed'({1'b0, admitted_sum_q});
    end
  end

  // --------------------------------------------------------------------------
  // Outcome, completion cycle
  // --------------------------------------------------------------------------
  logic signed [  DELTA_SUM_W-1:0] request_sum;
  logic        [RELEASE_SUM_W-1:0] release_sum;
  logic                            sum_ok;
  logic        [ NUM_CHANNELS-1:0] rate_ok;
  logic        [ NUM_CHANNELS-1:0] admit_ok;
  logic        [ NUM_CHANNELS-1:0] part_ok;
  logic        [ NUM_CHANNELS-1:0] enable_ok;
  logic        [ NUM_CHANNELS-1:0] commit_ok;
  logic                            enable_write;
  logic                            commit_write;
  logic                            enable_pass;
  logic                            commit_pass;

  assign request_sum = g_level[LEVELS].request_node[0];
  assign release_sum = g_level[LEVELS].release_node[0];
  assign sum_ok = DELTA_SUM_W'(request_sum) <= DELTA_SUM_W'(headroom_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      rate_ok[c] = shadow_rate[c] >= RATE_MIN && shadow_rate[c] <= RATE_MAX;
      part_ok[c] = geometry_ok_q[c] && !(|(overlap_q[c] & (enabled | requested)));
    end
  end

  // The requests of one write pass or fail together, so the sum needs no
  // second tree over the accepted subset.
  assign admit_ok     = rate_ok & {NUM_CHANNELS{sum_ok}};
  assign enable_ok    = admit_ok & part_ok;
  assign commit_ok    = admit_ok & ~pending;
  assign enable_write = write_complete && enable_access;
  assign commit_write = write_complete && commit_access;
  assign enable_pass  = (requested & ~enable_ok) == '0;
  assign commit_pass  = (requested & ~commit_ok) == '0;

  // A refused write flags only the channels that failed a check of their own
  // or the sum. A requested channel that passed every check is refused with
  // the write but sets no error bit, which tells software what to correct.
  always_comb begin
    enable_accept = '0;
    commit_accept = '0;
    admit_refused = '0;
    part_refused  = '0;
    if (enable_write) begin
      if (enable_pass) begin
        enable_accept = requested;
      end else begin
        admit_refused = requested & ~admit_ok;
        part_refused  = requested & admit_ok & ~part_ok;
      end
    end
    if (commit_write) begin
      if (commit_pass) begin
        commit_accept = requested;
      end else begin
        admit_refused = requested & ~commit_ok;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_request_q <= '0;
      update_release_q <= '0;
    end else begin
      update_request_q <= ((enable_write && enable_pass) || (commit_write && commit_pass)) ?
          request_sum : '0;
      update_release_q <= enable_write ? release_sum : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  logic        [   RATE_SUM_W-1:0] enabled_rate_sum;
  logic signed [  DELTA_SUM_W-1:0] request_flat_sum;
  logic        [RELEASE_SUM_W-1:0] release_flat_sum;

  always_comb begin
    enabled_rate_sum = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (enabled[c]) begin
        enabled_rate_sum = enabled_rate_sum + RATE_SUM_W'(current_rate[c]);
      end
    end
  end

  always_comb begin
    request_flat_sum = '0;
    release_flat_sum = '0;
    for (int unsigned c = 0; c < LEAVES; c++) begin
      request_flat_sum = request_flat_sum + DELTA_SUM_W'(signed'(request_term[c]));
      release_flat_sum = release_flat_sum + RELEASE_SUM_W'(release_term[c]);
    end
  end

  rate_tree_matches :
  assert property (@(posedge clk) disable iff (!rst_n) enable_write || commit_write
                   |-> request_sum == request_flat_sum && release_sum == release_flat_sum);

  admitted_sum_matches :
  assert property (@(posedge clk) disable iff (!rst_n) enable_write || commit_write
                   |-> admitted_sum_q == enabled_rate_sum);

  headroom_matches :
  assert property (@(posedge clk) disable iff (!rst_n) enable_write || commit_write
                   |-> headroom_q == signed'({1'b0, rate_cap}) - signed'({1'b0, enabled_rate_sum}));

  accept_and_refuse_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((enable_accept | commit_accept) & (admit_refused | part_refused)) == '0);

  one_error_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) (admit_refused & part_refused) == '0);

  refusal_names_a_channel :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (enable_write && !enable_pass) || (commit_write && !commit_pass)
                   |-> (admit_refused | part_refused) != '0);

  admissible_channel_not_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((admit_refused | part_refused)
                    & (enable_write ? enable_ok : commit_ok)) == '0);

  enabled_partitions_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (enabled & ~geometry_ok_q) == '0);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_overlap_assertion
    enabled_partitions_disjoint :
    assert property (@(posedge clk) disable iff (!rst_n)
                     enabled[c] |-> (overlap_q[c] & enabled) == '0);
  end
`endif

endmodule
