// ============================================================================
// sal_carrier_headers.sv: slot header ring and per-stage reads
// ============================================================================

module sal_carrier_headers
  import sal_pkg::*;
#(
    parameter type         header_t          = logic,
    parameter int unsigned LAST_STAGE        = RETIRE_LATENCY - 1,
    parameter int unsigned READS             = 1,
    parameter int unsigned READ_STAGE[READS] = '{default: LAST_STAGE}
) (
    input  logic                   clk,
    input  logic                   rst_n,
    // Slot start
    input  logic                   write,
    input  header_t                header,
    // Stage k of the slot
    output logic    [LAST_STAGE:1] stage_valid,
    output header_t [   READS-1:0] read
);

  // A header is read for the last time in LAST_STAGE, and slots are at least
  // SLOT_CYCLES apart, so it is overwritten only after that.
  localparam int unsigned DEPTH = (LAST_STAGE + SLOT_CYCLES - 1) / SLOT_CYCLES;
  localparam int unsigned INDEX_W = $clog2(DEPTH);

  for (genvar port = 0; port < READS; port++) begin : g_stage_check
    if (READ_STAGE[port] < 1 || READ_STAGE[port] > LAST_STAGE) begin : g_range
      $error("sal_carrier_headers: read %0d at stage %0d", port, READ_STAGE[port]);
    end
  end

  typedef logic [INDEX_W-1:0] index_t;

  // ==========================================================================
  // Ring and stage indices
  // ==========================================================================
  header_t [   DEPTH-1:0] ring;
  index_t                 write_index;
  index_t  [LAST_STAGE:1] stage_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index <= '0;
    end else if (write) begin
      write_index <= (write_index == index_t'(DEPTH - 1)) ? '0 : write_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      ring[write_index] <= header;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[LAST_STAGE-1:1], write};
    end
  end

  always_ff @(posedge clk) begin
    stage_index <= {stage_index[LAST_STAGE-1:1], write_index};
  end

  // ==========================================================================
  // Reads
  // ==========================================================================
  // Each read selects among the written entries only, so an index outside
  // the ring never reaches the datapath.
  always_comb begin
    for (int unsigned port = 0; port < READS; port++) begin
      read[port] = ring[0];
      for (int unsigned entry = 1; entry < DEPTH; entry++) begin
        if (stage_index[READ_STAGE[port]] == index_t'(entry)) begin
          read[port] = ring[entry];
        end
      end
    end
  end

endmodule
