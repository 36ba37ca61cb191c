// ============================================================================
// sal_fifo.sv: flop-based first-word fall-through FIFO
// ============================================================================

module sal_fifo #(
    parameter type data_t = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned POINTER_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    flush,
    input  logic                    push,
    input  data_t                   push_data,
    input  logic                    pop,
    output data_t                   pop_data,
    output logic                    full,
    output logic                    empty,
    output logic  [COUNT_WIDTH-1:0] count
);

  localparam logic [POINTER_WIDTH-1:0] LAST_ENTRY = POINTER_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  // Packed, so that synthesis keeps the entries in flops instead of
  // inferring a memory outside the RAM wrapper.
  data_t [        DEPTH-1:0] storage;
  logic  [POINTER_WIDTH-1:0] write_pointer;
  logic  [POINTER_WIDTH-1:0] read_pointer;
  logic                      push_accepted;
  logic                      pop_accepted;

  function automatic logic [POINTER_WIDTH-1:0] next_pointer(
      input logic [POINTER_WIDTH-1:0] pointer);
    return (pointer == LAST_ENTRY) ? '0 : pointer + 1'b1;
  endfunction

  // A flush drops the whole content, including a push in the same cycle.
  assign push_accepted = push && !flush;
  assign pop_accepted  = pop && !flush;

  // Pointers and occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else if (flush) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push_accepted) begin
        write_pointer <= next_pointer(write_pointer);
      end
      if (pop_accepted) begin
        read_pointer <= next_pointer(read_pointer);
      end
      if (push_accepted && !pop_accepted) begin
        count <= count + 1'b1;
      end else if (pop_accepted && !push_accepted) begin
        count <= count - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push_accepted) begin
      storage[write_pointer] <= push_data;
    end
  end

  assign pop_data = storage[read_pointer];
  assign full     = (count == FULL_COUNT);
  assign empty    = (count == '0);

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push && full |-> pop);

  pop_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty);

  if (DEPTH + 1 < 2 ** COUNT_WIDTH) begin : g_count_assertion
    count_in_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);
  end

  pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (count == '0 || count == FULL_COUNT) == (write_pointer == read_pointer));
`endif

endmodule
