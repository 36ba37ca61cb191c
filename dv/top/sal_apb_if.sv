// ============================================================================
// sal_apb_if.sv: APB bus and master of the top-level testbenches
// ============================================================================

interface sal_apb_if #(
    parameter int unsigned WAIT_LIMIT = 64
) (
    input logic clk
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned PROT_W = 3;

  logic               psel;
  logic               penable;
  logic               pwrite;
  logic  [ADDR_W-1:0] paddr;
  logic  [DATA_W-1:0] pwdata;
  logic  [STRB_W-1:0] pstrb;
  logic  [PROT_W-1:0] pprot;
  logic  [DATA_W-1:0] prdata;
  logic               pready;
  logic               pslverr;

  // Prefix of failure messages, set by the test
  string              label = "apb";

  function automatic void fail(input string message);
    $fatal(1, "FAIL: %s: %s", label, message);
  endfunction

  task automatic idle();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  endtask

  // ==========================================================================
  // Accesses from the calling process
  // ==========================================================================
  // Signals are driven after a rising edge and sampled at the next one, so
  // any number of wait states is handled.
  realtime release_time = -1.0;

  function automatic void check_start();
    if ($realtime == release_time) begin
      fail("APB access started in the time step of a release, use a burst");
    end
  endfunction

  // Starts the setup phase in the cycle after the current edge, so a write
  // begun at the tick of cycle n completes in cycle n + 3.
  task automatic access_now(input bit write, input logic [ADDR_W-1:0] address,
                            input logic [DATA_W-1:0] write_data,
                            output logic [DATA_W-1:0] read_data, output logic error);
    int unsigned waits;
    check_start();
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= write_data;
    pstrb   <= '1;
    pprot   <= '0;
    @(posedge clk);
    penable <= 1'b1;
    waits = 0;
    do begin
      @(posedge clk);
      waits++;
      if (waits > WAIT_LIMIT) begin
        fail($sformatf("APB access to 0x%03h never completed", address));
      end
    end while (pready !== 1'b1);
    read_data = prdata;
    error = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    release_time = $realtime;
  endtask

  task automatic access (input bit write, input logic [ADDR_W-1:0] address,
                         input logic [DATA_W-1:0] write_data, output logic [DATA_W-1:0] read_data,
                         output logic error);
    @(posedge clk);
    access_now(write, address, write_data, read_data, error);
  endtask

  // Back-to-back writes with no idle cycle between them. psel is assigned
  // once per edge only, because two nonblocking assignments to it in one time
  // step do not resolve reliably in suspended processes.
  task automatic write_burst(input logic [ADDR_W-1:0] addresses[$],
                             input logic [DATA_W-1:0] values[$]);
    int unsigned waits;
    check_start();
    foreach (addresses[k]) begin
      if (k == 0) begin
        psel <= 1'b1;
      end
      penable <= 1'b0;
      pwrite  <= 1'b1;
      paddr   <= addresses[k];
      pwdata  <= values[k];
      pstrb   <= '1;
      pprot   <= '0;
      @(posedge clk);
      penable <= 1'b1;
      waits = 0;
      do begin
        @(posedge clk);
        waits++;
        if (waits > WAIT_LIMIT) begin
          fail($sformatf("APB access to 0x%03h never completed", addresses[k]));
        end
      end while (pready !== 1'b1);
      if (pslverr !== 1'b0) begin
        fail($sformatf("APB write 0x%08h to 0x%03h returned pslverr", values[k], addresses[k]));
      end
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    release_time = $realtime;
  endtask

  // ==========================================================================
  // Accesses through the master process
  // ==========================================================================
  // One process runs every queued access. A request made right after a
  // rising edge starts its setup cycle at once, pready is sampled in the
  // middle of each access cycle, and the caller resumes right after the edge
  // that ends the completion cycle. The simulator (5.052) drops the second of
  // two nonblocking writes that one process makes to a signal from two
  // resumptions at the same time, so a request that follows another at once
  // waits one idle cycle.
  bit                       busy = 1'b0;
  bit                       request_write;
  logic        [ADDR_W-1:0] request_address;
  logic        [DATA_W-1:0] request_data;
  logic        [STRB_W-1:0] request_strobe;
  logic        [PROT_W-1:0] request_prot;
  logic        [DATA_W-1:0] response_data;
  logic                     response_error;
  logic                     response_early_ready;
  int unsigned              response_waits;

  // Returns the read data, pslverr, pready in the first access cycle and the
  // number of access cycles up to the completion
  task automatic request(input bit write, input logic [ADDR_W-1:0] address,
                         input logic [DATA_W-1:0] write_data, input logic [STRB_W-1:0] strobe,
                         input logic [PROT_W-1:0] prot, output logic [DATA_W-1:0] read_data,
                         output logic error, output logic early_ready, output int unsigned waits);
    request_write = write;
    request_address = address;
    request_data = write_data;
    request_strobe = strobe;
    request_prot = prot;
    busy = 1'b1;
    wait (!busy);
    read_data   = response_data;
    error       = response_error;
    early_ready = response_early_ready;
    waits       = response_waits;
  endtask

  initial begin : master
    realtime finished;
    finished = -1.0;
    forever begin
      wait (busy);
      if ($realtime == finished) begin
        @(posedge clk);
      end
      psel    <= 1'b1;
      penable <= 1'b0;
      pwrite  <= request_write;
      paddr   <= request_address;
      pwdata  <= request_data;
      pstrb   <= request_write ? request_strobe : '0;
      pprot   <= request_prot;
      @(posedge clk);
      penable <= 1'b1;
      @(negedge clk);
      response_early_ready = pready;
      response_waits = 1;
      forever begin
        @(posedge clk);
        @(negedge clk);
        if (pready === 1'b1) begin
          break;
        end
        response_waits++;
        if (response_waits > WAIT_LIMIT) begin
          fail($sformatf("access to 0x%03h never completed", request_address));
        end
      end
      response_data  = prdata;
      response_error = pslverr;
      @(posedge clk);
      psel    <= 1'b0;
      penable <= 1'b0;
      finished = $realtime;
      busy = 1'b0;
    end
  end

endinterface
