// ============================================================================
// sal_rr_arbiter.sv: round-robin arbiter with masked priority
// ============================================================================

module sal_rr_arbiter #(
    parameter int unsigned N = 16,
    localparam int unsigned INDEX_WIDTH = $clog2(N)
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic [          N-1:0] req,
    input  logic                   advance,
    output logic                   grant_valid,
    output logic [INDEX_WIDTH-1:0] grant_index,
    output logic [          N-1:0] grant_onehot
);

  // Bit i is set when any bit below i is set. Doubling the shift distance each
  // step gives a log-depth prefix OR.
  function automatic logic [N-1:0] any_below(input logic [N-1:0] value);
    logic [N-1:0] span;
    span = value << 1;
    for (int unsigned distance = 1; distance < N; distance *= 2) begin
      span = span | (span << distance);
    end
    return span;
  endfunction

  // Indices that carry a one in a given bit position
  function automatic logic [N-1:0] index_bit_set(input int unsigned position);
    logic [N-1:0] members;
    for (int unsigned index = 0; index < N; index++) begin
      members[index] = ((index >> position) & 1) != 0;
    end
    return members;
  endfunction

  logic [N-1:0] priority_mask;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_onehot;
  logic [N-1:0] plain_onehot;

  // Grant
  assign masked_req    = req & priority_mask;
  assign masked_onehot = masked_req & ~any_below(masked_req);
  assign plain_onehot  = req & ~any_below(req);
  assign grant_onehot  = (|masked_req) ? masked_onehot : plain_onehot;
  assign grant_valid   = |req;

  always_comb begin
    for (int unsigned position = 0; position < INDEX_WIDTH; position++) begin
      grant_index[position] = |(grant_onehot & index_bit_set(position));
    end
  end

  // Priority pointer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask <= '1;
    end else if (advance && grant_valid) begin
      priority_mask <= any_below(grant_onehot);
    end
  end

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (N < 2) begin : g_size_check
    $error("sal_rr_arbiter: N %0d must be at least 2", N);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  advance_needs_grant :
  assert property (@(posedge clk) disable iff (!rst_n) advance |-> grant_valid);

  grant_is_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> $onehot(grant_onehot));

  grant_is_requested :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> req[grant_index]
                   && grant_onehot[grant_index]);

  no_grant_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !grant_valid |-> grant_onehot == '0);
`endif

endmodule
