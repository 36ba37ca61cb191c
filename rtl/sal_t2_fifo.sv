// ============================================================================
// sal_t2_fifo.sv: four-entry T/2 sample FIFO with paired pop
// ============================================================================

module sal_t2_fifo
  import sal_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  flush,
    input  logic                  push,
    input  t2_t                   push_data,
    input  logic                  pop,
    output logic [T2_COUNT_W-1:0] count,
    output t2_t                   older,
    output t2_t                   newer
);

  localparam int unsigned POINTER_W = $clog2(T2_FIFO_DEPTH);
  localparam logic [T2_COUNT_W-1:0] FULL_COUNT = T2_COUNT_W'(T2_FIFO_DEPTH);
  localparam logic [T2_COUNT_W-1:0] PAIR_COUNT = T2_COUNT_W'(2);
  localparam logic [POINTER_W-1:0] PAIR_STEP = POINTER_W'(2);

  t2_t [T2_FIFO_DEPTH-1:0] storage;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;

  // Pointers and occupancy, with a flush overriding both sides
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      count         <= '0;
    end else begin
      if (push) begin
        write_pointer <= write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= read_pointer + PAIR_STEP;
      end
      case ({
        push, pop
      })
        2'b10:   count <= count + 1'b1;
        2'b01:   count <= count - PAIR_COUNT;
        2'b11:   count <= count - 1'b1;
        default: count <= count;
      endcase
      if (flush) begin
        write_pointer <= '0;
        read_pointer  <= '0;
        count         <= '0;
      end
    end
  end

  // Storage
  always_ff @(posedge clk) begin
    if (push && !flush) begin
      storage[write_pointer] <= push_data;
    end
  end

  assign older = storage[read_pointer];
  assign newer = storage[read_pointer+1'b1];

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (T2_FIFO_DEPTH != 2 ** POINTER_W) begin : g_depth_check
    $error("sal_t2_fifo: depth %0d must be a power of two", T2_FIFO_DEPTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count < FULL_COUNT);

  pop_needs_pair :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count >= PAIR_COUNT);

  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL_COUNT);

  pointers_match_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   POINTER_W'(write_pointer - read_pointer) == POINTER_W'(count));
`endif

endmodule
