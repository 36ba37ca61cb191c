// ============================================================================
// sal_ingress.sv: sample input into partitioned sample RAM
// ============================================================================

module sal_ingress
  import sal_pkg::*;
#(
    parameter type req_t = sal_pkg::sample_req_t,
    parameter type rsp_t = sal_pkg::sample_rsp_t,
    parameter type events_t = sal_pkg::ingress_events_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  sal_cfg_t                     cfg,
    input  chan_ctl_t                    chan_ctl,
    input  logic                         s_axis_tvalid,
    output logic                         s_axis_tready,
    input  logic      [            31:0] s_axis_tdata,
    input  logic      [        CH_W-1:0] s_axis_tdest,
    input  req_t                         sample_req,
    output rsp_t                         sample_rsp,
    output logic      [NUM_CHANNELS-1:0] avail,
    output logic      [NUM_CHANNELS-1:0] fill_high,
    output events_t                      events
);

  localparam int unsigned HALVES = 2;
  localparam int unsigned HALF_W = $bits(sample_t);
  localparam int unsigned WORD_W = HALVES * HALF_W;
  localparam int unsigned RAM_WORDS = SAMPLE_RAM_DEPTH / HALVES;
  localparam int unsigned WORD_ADDR_W = SAMPLE_ADDR_W - 1;

  typedef logic [SAMPLE_ADDR_W-1:0] address_t;
  typedef logic [PART_SIZE_W-1:0] count_t;

  // ==========================================================================
  // Input register
  // ==========================================================================
  logic    tready_q;
  logic    in_valid;
  chan_t   in_channel;
  logic    in_discard;
  sample_t in_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q   <= 1'b0;
      in_valid   <= 1'b0;
      in_channel <= '0;
      in_discard <= 1'b0;
    end else begin
      tready_q   <= 1'b1;
      in_valid   <= s_axis_tvalid && tready_q;
      in_channel <= s_axis_tdest;
      in_discard <= !chan_ctl.active[s_axis_tdest] || chan_ctl.chan_reset[s_axis_tdest];
    end
  end

  always_ff @(posedge clk) begin
    in_sample <= s_axis_tdata;
  end

  assign s_axis_tready = tready_q;

  // ==========================================================================
  // Partition accounting
  // ==========================================================================
  address_t [NUM_CHANNELS-1:0] write_offset;
  address_t [NUM_CHANNELS-1:0] read_offset;
  count_t   [NUM_CHANNELS-1:0] occupancy;

  address_t                    in_base;
  count_t                      in_size;
  address_t                    in_offset;
  address_t                    write_offset_step;
  count_t                      write_sum;
  logic                        in_full;
  logic                        discard_event;
  logic                        overflow_event;
  logic                        accept;

  assign in_base = cfg.stat[in_channel].part_base;
  assign in_size = cfg.stat[in_channel].part_size;
  assign in_offset = write_offset[in_channel];
  assign in_full = (occupancy[in_channel] == in_size);
  assign write_sum = count_t'(in_base) + count_t'(in_offset);

  assign write_offset_step = (count_t'(in_offset) + 1'b1 == in_size) ? '0 : in_offset + 1'b1;

  // A sample whose channel enters reset while it sits here is dropped without
  // an event, because it was accepted before the reset cycle.
  assign discard_event = in_valid && in_discard;
  assign overflow_event = in_valid && !in_discard && in_full;
  assign accept = in_valid && !in_discard && !in_full && !chan_ctl.chan_reset[in_channel];

  // Pop side
  address_t read_base;
  count_t   read_size;
  address_t read_offset_now;
  address_t read_offset_step;
  count_t   read_sum;

  assign read_base = cfg.stat[sample_req.channel].part_base;
  assign read_size = cfg.stat[sample_req.channel].part_size;
  assign read_offset_now = read_offset[sample_req.channel];
  assign read_sum = count_t'(read_base) + count_t'(read_offset_now);

  assign read_offset_step =
      (count_t'(read_offset_now) + 1'b1 == read_size) ? '0 : read_offset_now + 1'b1;

  // Per-channel next state
  address_t [NUM_CHANNELS-1:0] write_offset_next;
  address_t [NUM_CHANNELS-1:0] read_offset_next;
  count_t   [NUM_CHANNELS-1:0] occupancy_next;
  logic     [NUM_CHANNELS-1:0] avail_next;
  logic     [NUM_CHANNELS-1:0] fill_high_next;
  logic     [NUM_CHANNELS-1:0] push;
  logic     [NUM_CHANNELS-1:0] pop;

  always_comb begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      push[channel] = accept && (in_channel == chan_t'(channel));
      pop[channel] = sample_req.valid && (sample_req.channel == chan_t'(channel));

      write_offset_next[channel] = write_offset[channel];
      read_offset_next[channel] = read_offset[channel];
      occupancy_next[channel] = occupancy[channel] + count_t'(push[channel]) - count_t'(pop[channel]);
      if (push[channel]) begin
        write_offset_next[channel] = write_offset_step;
      end
      if (pop[channel]) begin
        read_offset_next[channel] = read_offset_step;
      end

      // The sample counted in this cycle is written to the RAM in the next
      // cycle, so it is left out of avail for one more cycle.
      avail_next[channel] = (occupancy[channel] > count_t'(pop[channel]));

      if (chan_ctl.chan_reset[channel]) begin
        write_offset_next[channel] = '0;
        read_offset_next[channel] = '0;
        occupancy_next[channel] = '0;
        avail_next[channel] = 1'b0;
      end

      fill_high_next[channel] = (occupancy_next[channel] >= cfg.stat[channel].part_size -
                                 (cfg.stat[channel].part_size >> 2));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_offset <= '0;
      read_offset  <= '0;
      occupancy    <= '0;
      avail        <= '0;
      fill_high    <= '0;
    end else begin
      write_offset <= write_offset_next;
      read_offset  <= read_offset_next;
      occupancy    <= occupancy_next;
      avail        <= avail_next;
      fill_high    <= fill_high_next;
    end
  end

  // Events
  events_t events_next;

  always_comb begin
    events_next = '0;
    events_next.discard[in_channel] = discard_event;
    events_next.overflow[in_channel] = overflow_event;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      events <= '0;
    end else begin
      events <= events_next;
    end
  end

  // ==========================================================================
  // Sample store
  // ==========================================================================
  // The register file returns an undefined row when a row is read and written
  // in the same cycle, so a RAM read must never meet a write. Every write is
  // therefore a whole word. An even sample waits in its channel's stage
  // register until its partner arrives, and both are written together. The
  // first sample of a partition at an odd base shares its word with another
  // partition, so it is kept in a register of its own and never written. A
  // sample read from either register skips the RAM.
  typedef logic [WORD_ADDR_W-1:0] word_address_t;

  sample_t [NUM_CHANNELS-1:0] stage_sample;
  sample_t [NUM_CHANNELS-1:0] first_sample;

  logic                       in_even;
  logic                       in_last;
  logic                       in_first_odd;
  logic                       in_staged;
  logic                       in_ram_write;

  assign in_even = !write_sum[0];
  assign in_last = (count_t'(in_offset) + 1'b1 == in_size);
  assign in_first_odd = (in_offset == '0) && in_base[0];
  assign in_staged = in_even && !in_last;
  assign in_ram_write = accept && !in_first_odd && !in_staged;

  always_ff @(posedge clk) begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (push[channel] && in_staged) begin
        stage_sample[channel] <= in_sample;
      end
      if (push[channel] && in_first_odd) begin
        first_sample[channel] <= in_sample;
      end
    end
  end

  // RAM write
  logic          write_valid;
  chan_t         write_channel;
  word_address_t write_word;
  sample_t       write_high;
  sample_t       write_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid   <= 1'b0;
      write_channel <= '0;
      write_word    <= '0;
    end else begin
      write_valid   <= in_ram_write;
      write_channel <= in_channel;
      write_word    <= write_sum[SAMPLE_ADDR_W-1:1];
    end
  end

  // The last sample of a partition at an even address is written with a copy
  // of itself in the high half. That half is either outside every enabled
  // partition or the first sample of a partition at an odd base, which is
  // never read from the RAM.
  always_ff @(posedge clk) begin
    write_high <= in_sample;
    write_low  <= in_even ? in_sample : stage_sample[in_channel];
  end

  // RAM read
  count_t                     read_occupancy;
  logic                       read_even;
  logic                       read_last;
  logic                       read_first_odd;
  logic                       read_partner_pending;
  logic                       read_staged;
  logic                       read_register;
  logic                       ram_read;
  word_address_t              read_word;
  logic          [WORD_W-1:0] ram_rd_data;

  assign read_occupancy = occupancy[sample_req.channel];
  assign read_even = !read_sum[0];
  assign read_last = (count_t'(read_offset_now) + 1'b1 == read_size);
  assign read_first_odd = (read_offset_now == '0) && read_base[0];
  assign read_word = read_sum[SAMPLE_ADDR_W-1:1];

  // The partner of the oldest sample is not yet in the RAM when it is the only
  // sample, or when it arrived in the last cycle and is being written now.
  assign read_partner_pending = (read_occupancy == count_t'(1)) ||
      (read_occupancy == count_t'(2) && write_valid && write_channel == sample_req.channel);
  assign read_staged = read_even && !read_last && read_partner_pending;
  assign read_register = read_first_odd || read_staged;
  assign ram_read = sample_req.valid && !read_register;

  sal_ram_1r1w #(
      .DEPTH     (RAM_WORDS),
      .WIDTH     (WORD_W),
      .MASK_WIDTH(1)
  ) u_sample_ram (
      .clk    (clk),
      .wr_en  (write_valid),
      .wr_addr(write_word),
      .wr_mask(1'b1),
      .wr_data({write_high, write_low}),
      .rd_en  (ram_read),
      .rd_addr(read_word),
      .rd_data(ram_rd_data)
  );

  // ==========================================================================
  // Read response
  // ==========================================================================
  logic    read_valid;
  logic    read_half;
  logic    read_from_register;
  sample_t register_sample;
  logic    response_valid;
  sample_t response_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid         <= 1'b0;
      read_half          <= 1'b0;
      read_from_register <= 1'b0;
      response_valid     <= 1'b0;
    end else begin
      read_valid         <= sample_req.valid;
      read_half          <= read_sum[0];
      read_from_register <= read_register;
      response_valid     <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    register_sample <= read_first_odd ? first_sample[sample_req.channel] :
        stage_sample[sample_req.channel];
  end

  always_ff @(posedge clk) begin
    if (read_from_register) begin
      response_sample <= register_sample;
    end else begin
      response_sample <= read_half ? ram_rd_data[HALF_W+:HALF_W] : ram_rd_data[0+:HALF_W];
    end
  end

  always_comb begin
    sample_rsp        = '0;
    sample_rsp.valid  = response_valid;
    sample_rsp.sample = response_sample;
  end

  // Configuration fields owned by other units
  logic unused_inputs;
  assign unused_inputs = ^{cfg.chan, cfg.glb, chan_ctl.gen};

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  pop_only_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid |-> avail[sample_req.channel]);

  response_after_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid |-> ##SAMPLE_RD_LATENCY sample_rsp.valid);

  no_response_without_request :
  assert property (@(posedge clk) disable iff (!rst_n) sample_rsp.valid |-> $past(
      sample_req.valid, SAMPLE_RD_LATENCY
  ));

  write_inside_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
                   accept |-> write_sum < count_t'(in_base) + in_size
                   && write_sum < count_t'(SAMPLE_RAM_DEPTH));

  read_inside_partition :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid |-> read_sum < count_t'(read_base) + read_size
                   && read_sum < count_t'(SAMPLE_RAM_DEPTH));

  // Flops start from random values and take their reset value only at a clock
  // edge in reset, so the check counts reset edges from the start of time.
  int unsigned reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
  end

  tready_low_in_reset :
  assert property (@(posedge clk) reset_edges >= 2 |-> !s_axis_tready);

  // Address of each channel's staged sample, kept for the checks only
  address_t [NUM_CHANNELS-1:0] stage_address;

  always_ff @(posedge clk) begin
    for (int unsigned channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (push[channel] && in_staged) begin
        stage_address[channel] <= address_t'(write_sum);
      end
    end
  end

  odd_write_pairs_with_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_ram_write && !in_even |->
                   stage_address[in_channel] == address_t'(write_sum) - 1'b1);

  staged_read_hits_stage :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sample_req.valid && read_staged |->
                   stage_address[sample_req.channel] == address_t'(read_sum));

  ram_read_apart_from_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(ram_read && write_valid && read_word == write_word));

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel_assertions
    occupancy_within_size :
    assert property (@(posedge clk) disable iff (!rst_n)
                     occupancy[channel] <= cfg.stat[channel].part_size);

    avail_has_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
                     avail[channel] |-> occupancy[channel] != '0);
  end
`endif

endmodule
