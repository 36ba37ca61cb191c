// ============================================================================
// tb_sal_ram_1r1w.sv: random RAM wrapper test against a word model
// ============================================================================

module tb_sal_ram_1r1w #(
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned WIDTH = 64,
    parameter int unsigned MASK_WIDTH = 2
);

  localparam int unsigned ADDR_WIDTH = $clog2(DEPTH);
  localparam int unsigned LANE_WIDTH = WIDTH / MASK_WIDTH;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1000;
  localparam int unsigned PHASE_CYCLES = 1000;
  localparam int unsigned WINDOW = 8;

  typedef logic [WIDTH-1:0] word_t;

  logic                   clk;
  logic                   wr_en;
  logic  [ADDR_WIDTH-1:0] wr_addr;
  logic  [MASK_WIDTH-1:0] wr_mask;
  word_t                  wr_data;
  logic                   rd_en;
  logic  [ADDR_WIDTH-1:0] rd_addr;
  word_t                  rd_data;

  sal_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .MASK_WIDTH(MASK_WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_mask(wr_mask),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // ==========================================================================
  // Clock and watchdog
  // ==========================================================================
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
  end

  // ==========================================================================
  // Model
  // ==========================================================================
  // Bits never written are unknown and excluded from the compare.
  word_t       model_data         [DEPTH];
  word_t       model_known        [DEPTH];
  word_t       expected_data;
  word_t       expected_known;
  int unsigned reads_checked;
  int unsigned full_words_checked;
  int unsigned reads_after_write;

  function automatic bit chance(input int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic word_t random_word();
    word_t value;
    for (int unsigned base = 0; base < WIDTH; base += 32) begin
      logic [31:0] chunk;
      chunk = $urandom();
      for (int unsigned offset = 0; offset < 32 && base + offset < WIDTH; offset++) begin
        value[base+offset] = chunk[offset];
      end
    end
    return value;
  endfunction

  function automatic word_t lane_bits(input logic [MASK_WIDTH-1:0] mask);
    word_t bits;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index++) begin
      bits[bit_index] = mask[bit_index/LANE_WIDTH];
    end
    return bits;
  endfunction

  function automatic logic [ADDR_WIDTH-1:0] random_address(input bit narrow,
                                                           input int unsigned base);
    if (narrow) begin
      return ADDR_WIDTH'((base + $urandom_range(WINDOW - 1)) % DEPTH);
    end
    return ADDR_WIDTH'($urandom_range(DEPTH - 1));
  endfunction

  task automatic check_read(input int unsigned cycle);
    if (((rd_data ^ expected_data) & expected_known) != '0) begin
      $fatal(1, "FAIL: cycle %0d read %h, model %h known %h", cycle, rd_data, expected_data,
             expected_known);
    end
    if (expected_known != '0) begin
      reads_checked++;
    end
    if (expected_known == '1) begin
      full_words_checked++;
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  initial begin
    int unsigned                  seed;
    int unsigned                  window_base;
    bit                           narrow;
    bit                           last_write_valid;
    logic        [ADDR_WIDTH-1:0] last_write_addr;
    word_t                        bits;

    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    for (int unsigned address = 0; address < DEPTH; address++) begin
      model_known[address] = '0;
    end
    expected_known = '0;
    expected_data = '0;
    last_write_valid = 1'b0;
    last_write_addr = '0;
    wr_en = 1'b0;
    rd_en = 1'b0;
    wr_addr = '0;
    rd_addr = '0;
    wr_mask = '0;
    wr_data = '0;
    window_base = 0;
    @(negedge clk);

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      narrow = (cycle / PHASE_CYCLES) % 2 == 1;
      if (cycle % PHASE_CYCLES == 0) begin
        window_base = $urandom_range(DEPTH - 1);
      end
      check_read(cycle);

      // Requests for the next edge
      wr_en   = chance(narrow ? 50 : 70);
      wr_addr = random_address(narrow, window_base);
      wr_mask = MASK_WIDTH'($urandom());
      wr_data = random_word();
      rd_en   = chance(60);
      if (last_write_valid && chance(40)) begin
        rd_addr = last_write_addr;
      end else begin
        rd_addr = random_address(narrow, window_base);
      end
      if (rd_en && wr_en && rd_addr == wr_addr) begin
        wr_en = 1'b0;
      end

      // Read sees the content before this edge's write
      if (rd_en) begin
        expected_data  = model_data[rd_addr];
        expected_known = model_known[rd_addr];
        if (last_write_valid && rd_addr == last_write_addr) begin
          reads_after_write++;
        end
      end
      if (wr_en) begin
        bits = lane_bits(wr_mask);
        model_data[wr_addr] = (wr_data & bits) | (model_data[wr_addr] & ~bits);
        model_known[wr_addr] = model_known[wr_addr] | bits;
      end
      last_write_valid = wr_en;
      last_write_addr  = wr_addr;

      @(negedge clk);
    end

    rd_en = 1'b0;
    wr_en = 1'b0;
    check_read(CYCLES);

    $display("reads checked %0d full words %0d reads right after write %0d", reads_checked,
             full_words_checked, reads_after_write);
    if (full_words_checked == 0 || reads_after_write == 0) begin
      $fatal(1, "FAIL: stimulus missed a case");
    end
    $display("PASS");
    $finish;
  end

endmodule
