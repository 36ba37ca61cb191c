// ============================================================================
// sal_regfile_model.sv: shared core of the register-file macro models
// ============================================================================

module sal_regfile_model #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  wclk,
    input  logic                  wen_in,
    input  logic [ADDR_WIDTH-1:0] waddr_in,
    input  logic [     WIDTH-1:0] wmask_in,
    input  logic [     WIDTH-1:0] wdata_in,
    input  logic                  rclk,
    input  logic                  ren_in,
    input  logic [ADDR_WIDTH-1:0] raddr_in,
    output logic [     WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
    end
  end

  // The macro defines no result for a read of the row being written. The
  // model returns the row inverted, so a design that relies on either the old
  // or the new row fails its data checks.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory[raddr_in] ^ {WIDTH{wen_in && waddr_in == raddr_in}};
    end
  end

endmodule
