// ============================================================================
// sal_cover.svh: cover points of the top-level testbench
// ============================================================================

// ============================================================================
// Symbol tracking
// ============================================================================
// The constellation of a symbol is taken from its slot header, because the
// retire carries none. A channel has at most one symbol in flight.
qam_e                    cover_qam       [NUM_CHANNELS];
logic                    cover_was_locked[NUM_CHANNELS];
logic                    cover_was_seeded[NUM_CHANNELS];
logic [NUM_CHANNELS-1:0] cover_in_flight;
logic                    cover_beat_sent;
logic [NUM_CHANNELS-1:0] cover_blocked;

initial begin
  cover_in_flight = '0;
  cover_beat_sent = 1'b0;
  cover_blocked   = '0;
end

always @(posedge harness.clk) begin
  if (!harness.rst_n) begin
    cover_in_flight <= '0;
  end else begin
    if (harness.dut.pick.valid) begin
      cover_in_flight[harness.dut.pick.channel] <= 1'b1;
    end
    if (harness.dut.retire.valid) begin
      cover_in_flight[harness.dut.retire.channel] <= 1'b0;
    end
  end
  if (harness.dut.slot.valid) begin
    cover_qam[harness.dut.slot.channel] <= harness.dut.slot.ctl.cfg.qam;
    cover_was_locked[harness.dut.slot.channel] <= harness.dut.slot.state.locked;
    cover_was_seeded[harness.dut.slot.channel] <= harness.dut.slot.state.seeded;
  end
  cover_blocked <= harness.dut.egress_events.blocked;
  if (harness.m_axis_tvalid && harness.m_axis_tready) begin
    cover_beat_sent <= 1'b1;
  end
end

// ============================================================================
// Retired symbols
// ============================================================================
cover_retire_qam16 :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && cover_qam[harness.dut.retire.channel] == QAM16);
cover_retire_qam32 :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && cover_qam[harness.dut.retire.channel] == QAM32);
cover_retire_qam64 :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && cover_qam[harness.dut.retire.channel] == QAM64);
cover_retire_qam128 :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && cover_qam[harness.dut.retire.channel] == QAM128);
cover_retire_qam256 :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && cover_qam[harness.dut.retire.channel] == QAM256);

cover_lock_reached :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && harness.dut.retire.state.locked
  && !cover_was_locked[harness.dut.retire.channel]);
cover_declaration :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && harness.dut.retire.declare);
cover_flags_clear :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && harness.dut.retire.flags == 2'b00);
cover_tap_saturation :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && harness.dut.retire.sat_count != '0);

// ============================================================================
// Frequency search
// ============================================================================
cover_search_completed :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.capture_wr.valid && harness.dut.capture_wr.last);
cover_seed_applied :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.retire.valid && harness.dut.retire.state.seeded
  && !cover_was_seeded[harness.dut.retire.channel]);
cover_stale_request_dropped :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.u_freq_search.request_drop);
cover_stale_service_given_up :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  harness.dut.u_freq_search.fft_abort);

// ============================================================================
// Egress, resets and credits
// ============================================================================
cover_block_timeout :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  (harness.dut.egress_events.blocked & ~cover_blocked) != '0);
cover_reset_in_flight :
cover property (@(posedge harness.clk) disable iff (!harness.rst_n)
  (harness.dut.chan_ctl.chan_reset & cover_in_flight) != '0);
cover_credit_restart :
cover property (@(posedge harness.clk) cover_beat_sent && $rose(harness.credit_restart));
