// ============================================================================
// sal_ram_1r1w.sv: one-read one-write synchronous RAM wrapper
// ============================================================================

module sal_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned MASK_WIDTH = 1,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  clk,
    input  logic                  wr_en,
    input  logic [ADDR_WIDTH-1:0] wr_addr,
    input  logic [MASK_WIDTH-1:0] wr_mask,
    input  logic [     WIDTH-1:0] wr_data,
    input  logic                  rd_en,
    input  logic [ADDR_WIDTH-1:0] rd_addr,
    output logic [     WIDTH-1:0] rd_data
);

  localparam int unsigned LANE_WIDTH = WIDTH / MASK_WIDTH;

`ifndef SAL_ASAP7

  // ==========================================================================
  // Behavioural array
  // ==========================================================================
  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge clk) begin
    if (wr_en) begin
      for (int unsigned lane = 0; lane < MASK_WIDTH; lane++) begin
        if (wr_mask[lane]) begin
          memory[wr_addr][lane*LANE_WIDTH+:LANE_WIDTH] <= wr_data[lane*LANE_WIDTH+:LANE_WIDTH];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data <= memory[rd_addr];
    end
  end

`else

  // ==========================================================================
  // ASAP7 register-file macro grid
  // ==========================================================================
  localparam int unsigned MACRO_DEPTH = (DEPTH > 64) ? 128 : 64;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned COLUMNS = WIDTH / MACRO_WIDTH;
  localparam int unsigned ROW_WIDTH = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned GRID_ADDR_WIDTH = MACRO_ADDR_WIDTH + ROW_WIDTH;

  logic [          WIDTH-1:0] bit_enable;
  logic [GRID_ADDR_WIDTH-1:0] wr_grid_addr;
  logic [GRID_ADDR_WIDTH-1:0] rd_grid_addr;
  logic [      ROW_WIDTH-1:0] rd_row;
  logic [          WIDTH-1:0] row_rd_data  [ROWS];

  for (genvar lane = 0; lane < MASK_WIDTH; lane++) begin : g_lane
    assign bit_enable[lane*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{wr_mask[lane]}};
  end

  assign wr_grid_addr = GRID_ADDR_WIDTH'(wr_addr);
  assign rd_grid_addr = GRID_ADDR_WIDTH'(rd_addr);

  // Macros hold their output while ren_in is low, so only the row that was
  // read last needs to be remembered.
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_row <= rd_grid_addr[GRID_ADDR_WIDTH-1-:ROW_WIDTH];
    end
  end

  assign rd_data = row_rd_data[rd_row];

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    localparam logic [ROW_WIDTH-1:0] ROW_INDEX = ROW_WIDTH'(row);

    logic row_wr_en;
    logic row_rd_en;

    assign row_wr_en = wr_en && (wr_grid_addr[GRID_ADDR_WIDTH-1-:ROW_WIDTH] == ROW_INDEX);
    assign row_rd_en = rd_en && (rd_grid_addr[GRID_ADDR_WIDTH-1-:ROW_WIDTH] == ROW_INDEX);

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      if (MACRO_DEPTH == 128) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_grid_addr[MACRO_ADDR_WIDTH-1:0]),
            .wmask_in (bit_enable[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_grid_addr[MACRO_ADDR_WIDTH-1:0]),
            .rdata_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (row_wr_en),
            .waddr_in (wr_grid_addr[MACRO_ADDR_WIDTH-1:0]),
            .wmask_in (bit_enable[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wdata_in (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rclk     (clk),
            .ren_in   (row_rd_en),
            .raddr_in (rd_grid_addr[MACRO_ADDR_WIDTH-1:0]),
            .rdata_out(row_rd_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end
  end

  if (WIDTH % MACRO_WIDTH != 0) begin : g_width_check
    $error("sal_ram_1r1w: WIDTH %0d must be a multiple of %0d on ASAP7", WIDTH, MACRO_WIDTH);
  end

`endif

  // ==========================================================================
  // Parameter checks
  // ==========================================================================
  if (WIDTH % MASK_WIDTH != 0) begin : g_mask_check
    $error("sal_ram_1r1w: WIDTH %0d must be a multiple of MASK_WIDTH %0d", WIDTH, MASK_WIDTH);
  end

  if (ADDR_WIDTH < unsigned'($clog2(DEPTH))) begin : g_address_check
    $error("sal_ram_1r1w: ADDR_WIDTH %0d cannot reach DEPTH %0d", ADDR_WIDTH, DEPTH);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS

  if (DEPTH < 2 ** ADDR_WIDTH) begin : g_range_assertions
    write_in_range :
    assert property (@(posedge clk) wr_en |-> wr_addr < ADDR_WIDTH'(DEPTH));

    read_in_range :
    assert property (@(posedge clk) rd_en |-> rd_addr < ADDR_WIDTH'(DEPTH));
  end

  // The register-file macros define no result for a read of the row being
  // written, so users must keep reads and writes on different rows.
  read_write_apart :
  assert property (@(posedge clk) !(wr_en && rd_en && wr_addr == rd_addr));
`endif

endmodule
