// ============================================================================
// sal_freq_search.sv: capture store, FFT engine and seed table
// ============================================================================

module sal_freq_search
  import sal_pkg::*;
#(
    parameter type capture_wr_t = sal_pkg::capture_wr_t,
    parameter type seed_entry_t = sal_pkg::seed_entry_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  capture_wr_t                    capture_wr,
    input  epoch_t      [NUM_CHANNELS-1:0] search_epoch,
    output seed_entry_t [NUM_CHANNELS-1:0] seed_table,
    output logic        [NUM_CHANNELS-1:0] seed_written
);

  // --------------------------------------------------------------------------
  // Stage map, in cycles after a butterfly is issued
  // --------------------------------------------------------------------------
  // The twiddle sums are formed in cycle 5 and rounded in cycle 6.
  localparam int unsigned READ_STAGE = 1;
  localparam int unsigned OPERAND_STAGE = 2;
  localparam int unsigned ADD_STAGE = 3;
  localparam int unsigned PRODUCT_STAGE = 4;
  localparam int unsigned WRITE_STAGE = 7;
  localparam int unsigned POWER_STAGE = 8;
  localparam int unsigned PAIR_STAGE = 9;
  localparam int unsigned PEAK_STAGE = 10;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned REQUEST_DEPTH = NUM_CHANNELS;
  localparam int unsigned REQUEST_POINTER_W = $clog2(REQUEST_DEPTH);
  localparam int unsigned REQUEST_COUNT_W = $clog2(REQUEST_DEPTH + 1);
  localparam int unsigned CAPTURE_ADDR_W = $clog2(CAPTURE_DEPTH);
  localparam int unsigned CAPTURE_WORD_W = CAPTURE_PER_WORD * $bits(capture_entry_t);
  localparam int unsigned INDEX_W = SEARCH_N_W;
  localparam int unsigned BUTTERFLIES = SEARCH_N / 2;
  localparam int unsigned BUTTERFLY_W = $clog2(BUTTERFLIES);
  localparam int unsigned STAGE_W = $clog2(SEARCH_N_W);
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_DEPTH = SEARCH_N / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_WIDTH = 64;
  localparam int unsigned VALUE_W = 2 * FFT_W;
  localparam int unsigned DIFF_W = FFT_W + 1;
  localparam int unsigned PRODUCT_W = DIFF_W + TWIDDLE_W;
  localparam int unsigned ROTATED_W = PRODUCT_W + 1;
  localparam int unsigned ROTATE_SHIFT = TWIDDLE_W - 1;
  localparam int unsigned SQUARE_W = 2 * FFT_W;

  localparam logic [STAGE_W-1:0] LAST_STAGE = STAGE_W'(SEARCH_N_W - 1);
  localparam logic [BUTTERFLY_W-1:0] LAST_BUTTERFLY = BUTTERFLY_W'(BUTTERFLIES - 1);
  localparam logic [CAPTURE_WORD_IDX_W-1:0] LAST_WORD = CAPTURE_WORD_IDX_W'(CAPTURE_WORDS - 1);
  localparam logic signed [ROTATED_W-1:0] ROTATE_BIAS = ROTATED_W'(1) <<< (ROTATE_SHIFT - 1);
  localparam logic signed [FFT_W-1:0] VALUE_MAX = {1'b0, {(FFT_W - 1) {1'b1}}};
  localparam logic signed [FFT_W-1:0] VALUE_MIN = {1'b1, {(FFT_W - 1) {1'b0}}};
  localparam bin_t BIN_MAX = {1'b0, {(SEARCH_N_W - 1) {1'b1}}};

  typedef struct packed {
    chan_t  channel;
    epoch_t epoch;
  } request_t;

  typedef struct packed {
    logic signed [FFT_W-1:0] q;
    logic signed [FFT_W-1:0] i;
  } value_t;

  typedef struct packed {
    logic signed [DIFF_W-1:0] q;
    logic signed [DIFF_W-1:0] i;
  } diff_t;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;
  typedef logic [BUTTERFLY_W-1:0] twiddle_index_t;
  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [ROTATED_W-1:0] rotated_t;
  typedef logic signed [SQUARE_W-1:0] square_t;
  typedef logic [BIN_POWER_W-1:0] power_t;

  // Butterfly tag carried down the pipeline
  typedef struct packed {
    logic           valid;
    logic           last_stage;
    logic           first_bank;
    index_t         first;
    index_t         second;
    twiddle_index_t twiddle;
  } tag_t;

  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_LOAD,
    ENGINE_FFT,
    ENGINE_PEAK
  } engine_state_e;

  // Round by the twiddle scale and clamp to the value width
  function automatic logic signed [FFT_W-1:0] round_clamp(input rotated_t value);
    rotated_t rounded;
    rounded = (value + ROTATE_BIAS) >>> ROTATE_SHIFT;
    if ((&rounded[ROTATED_W-1:FFT_W-1]) || !(|rounded[ROTATED_W-1:FFT_W-1])) begin
      round_clamp = rounded[FFT_W-1:0];
    end else begin
      round_clamp = rounded[ROTATED_W-1] ? VALUE_MIN : VALUE_MAX;
    end
  endfunction

  // Larger power wins, and of equal powers the smaller signed bin
  function automatic logic beats(input power_t power, input bin_t bin, input power_t best_power,
                                 input bin_t best_bin);
    beats = (power > best_power) || ((power == best_power) && (bin < best_bin));
  endfunction

  // Capture entry to work value
  function automatic value_t widen(input capture_entry_t entry);
    widen.i = FFT_W'(entry.i) <<< FFT_IN_SHIFT;
    widen.q = FFT_W'(entry.q) <<< FFT_IN_SHIFT;
  endfunction

  // Bin held by a work index after the last stage
  function automatic bin_t bin_of(input index_t index);
    for (int unsigned bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      bin_of[bit_index] = index[INDEX_W-1-bit_index];
    end
  endfunction

  // ==========================================================================
  // Capture RAM
  // ==========================================================================
  logic                      capture_rd_en;
  logic [CAPTURE_ADDR_W-1:0] capture_rd_addr;
  logic [CAPTURE_WORD_W-1:0] capture_rd_data;
  logic [CAPTURE_ADDR_W-1:0] capture_wr_addr;

  assign capture_wr_addr = {capture_wr.channel, capture_wr.word};

  sal_ram_1r1w #(
      .DEPTH(CAPTURE_DEPTH),
      .WIDTH(CAPTURE_WORD_W)
  ) u_capture_ram (
      .clk    (clk),
      .wr_en  (capture_wr.valid),
      .wr_addr(capture_wr_addr),
      .wr_mask(1'b1),
      .wr_data(capture_wr.data),
      .rd_en  (capture_rd_en),
      .rd_addr(capture_rd_addr),
      .rd_data(capture_rd_data)
  );

  // ==========================================================================
  // Request queue
  // ==========================================================================
  request_t                       request_in;
  request_t                       request_head;
  logic                           request_push;
  logic                           request_pop;
  logic                           request_empty;
  logic                           request_full;
  logic     [REQUEST_COUNT_W-1:0] request_count;

  assign request_push = capture_wr.valid && capture_wr.last;
  assign request_in   = '{channel: capture_wr.channel, epoch: capture_wr.epoch};

  sal_fifo #(
      .data_t(request_t),
      .DEPTH (REQUEST_DEPTH)
  ) u_request_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .push     (request_push),
      .push_data(request_in),
      .pop      (request_pop),
      .pop_data (request_head),
      .full     (request_full),
      .empty    (request_empty),
      .count    (request_count)
  );

  // ==========================================================================
  // Engine control
  // ==========================================================================
  engine_state_e                          engine_state;
  request_t                               service;
  logic          [CAPTURE_WORD_IDX_W-1:0] load_word;
  logic                                   load_second_cycle;
  logic          [           STAGE_W-1:0] stage;
  logic          [       BUTTERFLY_W-1:0] butterfly;
  logic                                   issuing;

  logic                                   head_current;
  logic                                   service_current;
  logic                                   request_drop;
  logic                                   service_start;
  logic                                   pipe_drained;
  logic                                   pipe_empty;
  logic                                   butterfly_issue;
  logic                                   fft_abort;
  logic                                   seed_write;

  tag_t          [          PEAK_STAGE:1] tag;
  logic                                   load_fetch;
  logic                                   load_first_half;
  logic                                   load_second_half;

  assign head_current    = (request_head.epoch == search_epoch[request_head.channel]);
  assign service_current = (service.epoch == search_epoch[service.channel]);

  assign request_pop     = (engine_state == ENGINE_IDLE) && !request_empty;
  assign request_drop    = request_pop && !head_current;
  assign service_start   = request_pop && head_current;

  // A capture read is issued only while its request is current. A channel's
  // next capture is written only after an initialization has advanced its
  // epoch, so such a read never meets a write on its row.
  assign capture_rd_en   = (engine_state == ENGINE_LOAD) && service_current && !load_second_cycle;
  assign capture_rd_addr = {service.channel, load_word};

  // A stage reads only after every write of the load or of the stage before.
  // The last of those writes may fall in the cycle of the first issue,
  // because the issue reads one cycle later.
  always_comb begin
    pipe_drained = !load_fetch && !load_first_half;
    for (int unsigned position = READ_STAGE; position < WRITE_STAGE; position++) begin
      pipe_drained = pipe_drained && !tag[position].valid;
    end
    pipe_empty = 1'b1;
    for (int unsigned position = READ_STAGE; position <= PEAK_STAGE; position++) begin
      pipe_empty = pipe_empty && !tag[position].valid;
    end
  end

  // A request made stale in mid-service is given up between stages
  assign butterfly_issue = (engine_state == ENGINE_FFT) &&
      (issuing || (pipe_drained && service_current));
  assign fft_abort = (engine_state == ENGINE_FFT) && !issuing && pipe_drained && !service_current;
  assign seed_write = (engine_state == ENGINE_PEAK) && pipe_empty && service_current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_state      <= ENGINE_IDLE;
      service           <= '0;
      load_word         <= '0;
      load_second_cycle <= 1'b0;
      stage             <= '0;
      butterfly         <= '0;
      issuing           <= 1'b0;
    end else begin
      unique case (engine_state)
        ENGINE_IDLE: begin
          if (service_start) begin
            engine_state      <= ENGINE_LOAD;
            service           <= request_head;
            load_word         <= '0;
            load_second_cycle <= 1'b0;
            stage             <= '0;
            butterfly         <= '0;
            issuing           <= 1'b0;
          end
        end

        ENGINE_LOAD: begin
          load_second_cycle <= !load_second_cycle;
          if (!service_current) begin
            engine_state <= ENGINE_IDLE;
          end else if (capture_rd_en) begin
            load_word <= load_word + 1'b1;
            if (load_word == LAST_WORD) begin
              engine_state <= ENGINE_FFT;
            end
          end
        end

        ENGINE_FFT: begin
          if (fft_abort) begin
            engine_state <= ENGINE_IDLE;
          end else if (butterfly_issue) begin
            butterfly <= butterfly + 1'b1;
            issuing   <= (butterfly != LAST_BUTTERFLY);
            if (butterfly == LAST_BUTTERFLY) begin
              if (stage == LAST_STAGE) begin
                engine_state <= ENGINE_PEAK;
              end else begin
                stage <= stage + 1'b1;
              end
            end
          end
        end

        ENGINE_PEAK: begin
          if (pipe_empty) begin
            engine_state <= ENGINE_IDLE;
          end
        end

        default: engine_state <= ENGINE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Work memory
  // ==========================================================================
  // The macros are 64 bits wide, so each word holds one value and zero
  // padding. An index's bank is the parity of its bits, and the two indices
  // of a butterfly differ in one bit, so they always fall in both banks.
  logic       [BANKS-1:0]                 bank_wr_en;
  bank_addr_t [BANKS-1:0]                 bank_wr_addr;
  value_t     [BANKS-1:0]                 bank_wr_value;
  logic       [BANKS-1:0]                 bank_rd_en;
  bank_addr_t [BANKS-1:0]                 bank_rd_addr;
  logic       [BANKS-1:0][BANK_WIDTH-1:0] bank_rd_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    sal_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BANK_WIDTH)
    ) u_work_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en[bank]),
        .wr_addr(bank_wr_addr[bank]),
        .wr_mask(1'b1),
        .wr_data({{(BANK_WIDTH - VALUE_W) {1'b0}}, bank_wr_value[bank]}),
        .rd_en  (bank_rd_en[bank]),
        .rd_addr(bank_rd_addr[bank]),
        .rd_data(bank_rd_data[bank])
    );
  end

  // ==========================================================================
  // Load
  // ==========================================================================
  // Entry 4w + j of word w sits in bank parity(w) ^ parity(j) at address
  // 2w + (j >> 1). Entries 0 and 1 are written in the first cycle after the
  // registered word, entries 2 and 3 in the second, one to each bank.
  logic           [CAPTURE_WORD_IDX_W-1:0] load_read_word;
  capture_entry_t [  CAPTURE_PER_WORD-1:0] load_entry;
  logic           [CAPTURE_WORD_IDX_W-1:0] load_row;
  logic                                    load_write;
  logic                                    load_low_bank;
  value_t                                  load_low;
  value_t                                  load_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_fetch       <= 1'b0;
      load_first_half  <= 1'b0;
      load_second_half <= 1'b0;
    end else begin
      load_fetch       <= capture_rd_en;
      load_first_half  <= load_fetch;
      load_second_half <= load_first_half;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_rd_en) begin
      load_read_word <= load_word;
    end
    if (load_fetch) begin
      load_entry <= capture_rd_data;
      load_row   <= load_read_word;
    end
  end

  assign load_write    = load_first_half || load_second_half;
  assign load_low_bank = (^load_row) ^ load_second_half;
  assign load_low      = widen(load_entry[{load_second_half, 1'b0}]);
  assign load_high     = widen(load_entry[{load_second_half, 1'b1}]);

  // ==========================================================================
  // Butterfly issue
  // ==========================================================================
  // The span is 128 >> stage. The first index is the butterfly number with a
  // zero inserted at the span's bit, and the second index sets that bit.
  index_t                 issue_span;
  index_t                 issue_low_mask;
  index_t                 issue_number;
  index_t                 issue_first;
  index_t                 issue_second;
  logic                   issue_first_bank;
  tag_t                   issue_tag;
  bank_addr_t [BANKS-1:0] read_addr;

  always_comb begin
    issue_number = INDEX_W'(butterfly);
    issue_span = INDEX_W'(BUTTERFLIES) >> stage;
    issue_low_mask = issue_span - 1'b1;
    issue_first = ((issue_number & ~issue_low_mask) << 1) | (issue_number & issue_low_mask);
    issue_second = issue_first | issue_span;
    issue_first_bank = ^issue_first;

    issue_tag = '0;
    issue_tag.valid = butterfly_issue;
    issue_tag.last_stage = (stage == LAST_STAGE);
    issue_tag.first_bank = issue_first_bank;
    issue_tag.first = issue_first;
    issue_tag.second = issue_second;
    issue_tag.twiddle = twiddle_index_t'((issue_number & issue_low_mask) << stage);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      tag <= {tag[PEAK_STAGE-1:READ_STAGE], issue_tag};
    end
  end

  always_ff @(posedge clk) begin
    if (butterfly_issue) begin
      read_addr[0] <= issue_first_bank ? issue_second[INDEX_W-1:1] : issue_first[INDEX_W-1:1];
      read_addr[1] <= issue_first_bank ? issue_first[INDEX_W-1:1] : issue_second[INDEX_W-1:1];
    end
  end

  assign bank_rd_en   = {BANKS{tag[READ_STAGE].valid}};
  assign bank_rd_addr = read_addr;

  // ==========================================================================
  // Operands, sum and difference
  // ==========================================================================
  value_t      [ BANKS-1:0] operand;
  value_t                   first_operand;
  value_t                   second_operand;
  logic signed [DIFF_W-1:0] sum_i;
  logic signed [DIFF_W-1:0] sum_q;
  twiddle_t                 rom_real;
  twiddle_t                 rom_imaginary;

  always_ff @(posedge clk) begin
    if (tag[OPERAND_STAGE].valid) begin
      operand[0] <= bank_rd_data[0][VALUE_W-1:0];
      operand[1] <= bank_rd_data[1][VALUE_W-1:0];
    end
  end

  assign first_operand = tag[ADD_STAGE].first_bank ? operand[1] : operand[0];
  assign second_operand = tag[ADD_STAGE].first_bank ? operand[0] : operand[1];
  assign sum_i = DIFF_W'(first_operand.i) + DIFF_W'(second_operand.i) + 1'b1;
  assign sum_q = DIFF_W'(first_operand.q) + DIFF_W'(second_operand.q) + 1'b1;

  sal_twiddle_rom u_twiddle_rom (
      .k (tag[ADD_STAGE].twiddle),
      .wr(rom_real),
      .wi(rom_imaginary)
  );

  value_t   [WRITE_STAGE:PRODUCT_STAGE] half;
  diff_t                                diff;
  twiddle_t                             twiddle_real;
  twiddle_t                             twiddle_imaginary;

  always_ff @(posedge clk) begin
    half[PRODUCT_STAGE] <= '{i: sum_i[DIFF_W-1:1], q: sum_q[DIFF_W-1:1]};
    half[WRITE_STAGE:PRODUCT_STAGE+1] <= half[WRITE_STAGE-1:PRODUCT_STAGE];
    diff.i <= DIFF_W'(first_operand.i) - DIFF_W'(second_operand.i);
    diff.q <= DIFF_W'(first_operand.q) - DIFF_W'(second_operand.q);
    twiddle_real <= rom_real;
    twiddle_imaginary <= rom_imaginary;
  end

  // ==========================================================================
  // Twiddle products, sums and rounding
  // ==========================================================================
  product_t product_ir;
  product_t product_qi;
  product_t product_ii;
  product_t product_qr;
  rotated_t rotated_i;
  rotated_t rotated_q;
  value_t   rotated;

  always_ff @(posedge clk) begin
    product_ir <= diff.i * twiddle_real;
    product_qi <= diff.q * twiddle_imaginary;
    product_ii <= diff.i * twiddle_imaginary;
    product_qr <= diff.q * twiddle_real;
    rotated_i  <= ROTATED_W'(product_ir) - ROTATED_W'(product_qi);
    rotated_q  <= ROTATED_W'(product_ii) + ROTATED_W'(product_qr);
    rotated.i  <= round_clamp(rotated_i);
    rotated.q  <= round_clamp(rotated_q);
  end

  // ==========================================================================
  // Write back
  // ==========================================================================
  // The last stage writes nothing back, its outputs go to the peak search
  logic butterfly_write;

  assign butterfly_write = tag[WRITE_STAGE].valid && !tag[WRITE_STAGE].last_stage;

  logic       write_swap;
  bank_addr_t write_first_addr;
  bank_addr_t write_second_addr;

  assign write_swap        = tag[WRITE_STAGE].first_bank;
  assign write_first_addr  = tag[WRITE_STAGE].first[INDEX_W-1:1];
  assign write_second_addr = tag[WRITE_STAGE].second[INDEX_W-1:1];

  always_comb begin
    if (load_write) begin
      bank_wr_en       = '1;
      bank_wr_addr[0]  = {load_row, load_second_half};
      bank_wr_addr[1]  = {load_row, load_second_half};
      bank_wr_value[0] = load_low_bank ? load_high : load_low;
      bank_wr_value[1] = load_low_bank ? load_low : load_high;
    end else begin
      bank_wr_en       = {BANKS{butterfly_write}};
      bank_wr_addr[0]  = write_swap ? write_second_addr : write_first_addr;
      bank_wr_addr[1]  = write_swap ? write_first_addr : write_second_addr;
      bank_wr_value[0] = write_swap ? rotated : half[WRITE_STAGE];
      bank_wr_value[1] = write_swap ? half[WRITE_STAGE] : rotated;
    end
  end

  // ==========================================================================
  // Bin powers and peak
  // ==========================================================================
  square_t                 square_first_i;
  square_t                 square_first_q;
  square_t                 square_second_i;
  square_t                 square_second_q;
  logic    [BIN_POWER_W:0] power_first_sum;
  logic    [BIN_POWER_W:0] power_second_sum;
  power_t                  power_first;
  power_t                  power_second;
  logic                    pair_second_wins;
  power_t                  pair_power;
  bin_t                    pair_bin;
  power_t                  peak_power;
  bin_t                    peak_bin;
  logic                    peak_update;
  bin_t                    bin_first;
  bin_t                    bin_second;

  always_ff @(posedge clk) begin
    square_first_i  <= half[WRITE_STAGE].i * half[WRITE_STAGE].i;
    square_first_q  <= half[WRITE_STAGE].q * half[WRITE_STAGE].q;
    square_second_i <= rotated.i * rotated.i;
    square_second_q <= rotated.q * rotated.q;
  end

  // A 16-bit square is at most 2^30, so its low bits are exact
  assign power_first_sum  = (BIN_POWER_W + 1)'(square_first_i[BIN_POWER_W-1:0]) +
      (BIN_POWER_W + 1)'(square_first_q[BIN_POWER_W-1:0]);
  assign power_second_sum = (BIN_POWER_W + 1)'(square_second_i[BIN_POWER_W-1:0]) +
      (BIN_POWER_W + 1)'(square_second_q[BIN_POWER_W-1:0]);

  always_ff @(posedge clk) begin
    power_first  <= power_first_sum[BIN_POWER_W-1:0];
    power_second <= power_second_sum[BIN_POWER_W-1:0];
  end

  assign bin_first        = bin_of(tag[PAIR_STAGE].first);
  assign bin_second       = bin_of(tag[PAIR_STAGE].second);
  assign pair_second_wins = beats(power_second, bin_second, power_first, bin_first);

  always_ff @(posedge clk) begin
    pair_power <= pair_second_wins ? power_second : power_first;
    pair_bin   <= pair_second_wins ? bin_second : bin_first;
  end

  assign peak_update = tag[PEAK_STAGE].valid && tag[PEAK_STAGE].last_stage && beats(
      pair_power, pair_bin, peak_power, peak_bin
  );

  // The peak starts as bin 127 at zero power, which loses to or equals every
  // real candidate, so no first-candidate flag is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_power <= '0;
      peak_bin   <= BIN_MAX;
    end else if (service_start) begin
      peak_power <= '0;
      peak_bin   <= BIN_MAX;
    end else if (peak_update) begin
      peak_power <= pair_power;
      peak_bin   <= pair_bin;
    end
  end

  // ==========================================================================
  // Seed table
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_table <= '0;
    end else if (seed_write) begin
      seed_table[service.channel].valid <= 1'b1;
      seed_table[service.channel].epoch <= service.epoch;
      seed_table[service.channel].bin   <= peak_bin;
    end
  end

  // Write strobe, high with the entry it marks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_written <= '0;
    end else begin
      seed_written <= NUM_CHANNELS'(seed_write) << service.channel;
    end
  end

  // Upper halves of the work words are zero, the halving drops the sums' low
  // bits, and a square's top bit is never set. The queue holds at most one
  // request per channel, so it is never full.
  logic unused_bits;
  assign unused_bits = ^{request_full, sum_i[0], sum_q[0], bank_rd_data[0][BANK_WIDTH-1:VALUE_W],
                         bank_rd_data[1][BANK_WIDTH-1:VALUE_W],
                         square_first_i[SQUARE_W-1:BIN_POWER_W],
                         square_first_q[SQUARE_W-1:BIN_POWER_W],
                         square_second_i[SQUARE_W-1:BIN_POWER_W],
                         square_second_q[SQUARE_W-1:BIN_POWER_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  // Service time from the pop to the seed write, the pop cycle counted as 1
  int unsigned service_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      service_cycles <= 0;
    end else if (service_start) begin
      service_cycles <= 2;
    end else if (engine_state != ENGINE_IDLE) begin
      service_cycles <= service_cycles + 1;
    end
  end

  // A channel has at most one request, queued or in service, because a
  // capture of 1,024 symbols outlasts sixteen services. The queue depth and
  // the bound on L rest on this.
  logic request_duplicate;

  always_comb begin
    request_duplicate = (engine_state != ENGINE_IDLE) && (service.channel == capture_wr.channel);
    for (int unsigned offset = 0; offset < REQUEST_DEPTH; offset++) begin
      logic [REQUEST_POINTER_W-1:0] position;
      position = u_request_queue.read_pointer + REQUEST_POINTER_W'(offset);
      if ((offset < 32'(request_count)) && !(offset == 0 && request_pop) &&
          (u_request_queue.storage[position].channel == capture_wr.channel)) begin
        request_duplicate = 1'b1;
      end
    end
  end

  one_request_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n) request_push |-> !request_duplicate);

  // Capture words of a channel arrive in order from word 0, and a capture
  // starts again at word 0 only after an initialization, which the step of
  // the channel's epoch shows.
  typedef logic [CAPTURE_WORD_IDX_W-1:0] word_index_t;

  epoch_t      [NUM_CHANNELS-1:0] epoch_q;
  logic                           epoch_primed_q;
  logic        [NUM_CHANNELS-1:0] epoch_stepped;
  logic                           epoch_misstep;
  logic        [NUM_CHANNELS-1:0] initialized_q;
  word_index_t [NUM_CHANNELS-1:0] word_expected_q;
  epoch_t      [NUM_CHANNELS-1:0] capture_epoch_q;
  logic                           capture_continues;
  logic                           capture_starts;

  // The copy of the epochs is taken one cycle after reset, because a reset
  // may change them without a clock edge.
  always_ff @(posedge clk) begin
    epoch_q <= search_epoch;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_primed_q <= 1'b0;
    end else begin
      epoch_primed_q <= 1'b1;
    end
  end

  always_comb begin
    epoch_misstep = 1'b0;
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      epoch_stepped[channel] = epoch_primed_q && search_epoch[channel] != epoch_q[channel];
      if (epoch_stepped[channel] && search_epoch[channel] != epoch_q[channel] + 1'b1) begin
        epoch_misstep = 1'b1;
      end
    end
  end

  // A step in the cycle of a write counts towards the next capture
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      initialized_q   <= '0;
      word_expected_q <= '0;
      capture_epoch_q <= '0;
    end else begin
      initialized_q <= initialized_q | epoch_stepped;
      if (capture_wr.valid) begin
        initialized_q[capture_wr.channel]   <= epoch_stepped[capture_wr.channel];
        word_expected_q[capture_wr.channel] <= capture_wr.word + 1'b1;
        capture_epoch_q[capture_wr.channel] <= capture_wr.epoch;
      end
    end
  end

  assign capture_continues = capture_wr.word == word_expected_q[capture_wr.channel]
                             && capture_wr.word != '0 && !initialized_q[capture_wr.channel]
                             && capture_wr.epoch == capture_epoch_q[capture_wr.channel];
  assign capture_starts = capture_wr.word == '0 && initialized_q[capture_wr.channel];

  epoch_steps_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) !epoch_misstep);

  capture_words_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_wr.valid |-> capture_continues || capture_starts);

  last_with_last_word :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_wr.valid && capture_wr.last |-> capture_wr.word == LAST_WORD);

  drop_was_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_drop |-> request_head.epoch != search_epoch[request_head.channel]);

  capture_read_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_rd_en |-> service.epoch == search_epoch[service.channel]);

  seed_write_current :
  assert property (@(posedge clk) disable iff (!rst_n)
                   seed_write |-> service.epoch == search_epoch[service.channel]);

  load_and_butterfly_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(load_write && butterfly_write));

  power_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag[POWER_STAGE].valid && tag[POWER_STAGE].last_stage
                   |-> !power_first_sum[BIN_POWER_W] && !power_second_sum[BIN_POWER_W]);

  service_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   engine_state != ENGINE_IDLE |-> service_cycles <= SEARCH_CYCLES_MAX);
`endif

endmodule
