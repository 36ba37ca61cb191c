// ============================================================================
// sal_netlist_ports.svh: netlist testbench ports, clock and idle inputs
// ============================================================================

// Icarus Verilog cannot import sal_pkg, so both netlist testbenches take their
// ports and constants from this file instead of the harness. The signals carry
// the block's port names, and each testbench connects the block with .* after
// the include, because Verible cannot parse an instance outside a module.
localparam realtime CLOCK_HALF = 1.5ns;
localparam int unsigned RESET_CYCLES = 8;
localparam int unsigned APB_TIMEOUT = 64;
localparam int unsigned REPORT_LIMIT = 10;

localparam logic [11:0] REG_ID = 12'h000;
localparam logic [31:0] ID_VALUE = 32'h5A1D_0100;

// ============================================================================
// Block and ports
// ============================================================================
logic clk;
logic rst_n;

logic s_axis_tvalid;
wire s_axis_tready;
logic [31:0] s_axis_tdata;
logic [3:0] s_axis_tdest;

wire m_axis_tvalid;
logic m_axis_tready;
wire [31:0] m_axis_tdata;
wire m_axis_tuser;
wire [3:0] m_axis_tdest;

logic credit_valid;
wire credit_ready;
logic [3:0] credit_dest;
logic credit_clear;
wire credit_restart;

logic psel;
logic penable;
logic pwrite;
logic [11:0] paddr;
logic [31:0] pwdata;
logic [3:0] pstrb;
logic [2:0] pprot;
wire [31:0] prdata;
wire pready;
wire pslverr;

wire irq;

// ============================================================================
// Clock and idle inputs
// ============================================================================
initial begin
  clk = 1'b0;
  forever #(CLOCK_HALF) clk = !clk;
end

// Every input but the reset, at its idle value with the sink ready
task automatic drive_idle();
  s_axis_tvalid = 1'b0;
  s_axis_tdata  = '0;
  s_axis_tdest  = '0;
  m_axis_tready = 1'b1;
  credit_valid  = 1'b0;
  credit_dest   = '0;
  credit_clear  = 1'b0;
  psel          = 1'b0;
  penable       = 1'b0;
  pwrite        = 1'b0;
  paddr         = '0;
  pwdata        = '0;
  pstrb         = '0;
  pprot         = '0;
endtask
