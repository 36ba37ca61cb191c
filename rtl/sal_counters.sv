// ============================================================================
// sal_counters.sv: per-channel event counters and retire status
// ============================================================================

module sal_counters
  import sal_pkg::*;
#(
    parameter type retire_t = sal_pkg::retire_t,
    parameter type ingress_events_t = sal_pkg::ingress_events_t,
    parameter type egress_events_t = sal_pkg::egress_events_t
) (
    input  logic                                                                 clk,
    input  logic                                                                 rst_n,
    input  retire_t                                                              retire,
    input  logic                                                                 retire_live,
    input  ingress_events_t                                                      ingress_events,
    input  egress_events_t                                                       egress_events,
    input  logic            [NUM_CHANNELS-1:0]                                   chan_reset,
    input  logic            [NUM_CHANNELS-1:0][ NUM_COUNTERS-1:0]                counter_clear,
    output logic            [NUM_CHANNELS-1:0][ NUM_COUNTERS-1:0][COUNTER_W-1:0] counters,
    output logic            [NUM_CHANNELS-1:0][        MER_W-1:0]                mer,
    output logic            [NUM_CHANNELS-1:0][UPDATE_RATE_W-1:0]                update_rate,
    output logic            [NUM_CHANNELS-1:0]                                   lock,
    output logic            [NUM_CHANNELS-1:0]                                   tracking,
    output logic            [NUM_CHANNELS-1:0]                                   blocked,
    output logic                                                                 blocked_rise
);

  localparam logic [COUNTER_W-1:0] COUNTER_MAX = '1;

  // --------------------------------------------------------------------------
  // Increments
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] retired;
  logic [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][COUNTER_W-1:0] increment;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      retired[c]                   = retire_live && retire.channel == chan_t'(c);
      increment[c]                 = '0;
      increment[c][COUNT_OVERFLOW] = COUNTER_W'(ingress_events.overflow[c]);
      increment[c][COUNT_DISCARD]  = COUNTER_W'(ingress_events.discard[c]);
      increment[c][COUNT_DROP]     = COUNTER_W'(egress_events.drop[c]);
      increment[c][COUNT_DECLARE]  = COUNTER_W'(retired[c] && retire.declare);
      increment[c][COUNT_SAT]      = retired[c] ? COUNTER_W'(retire.sat_count) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Saturating counters
  // --------------------------------------------------------------------------
  // A clear in the cycle of an event keeps that event's increment.
  logic [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_q;
  logic [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0][COUNTER_W-1:0] counters_next;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        logic [COUNTER_W:0] sum;
        sum = {1'b0, counters_q[c][k]} + {1'b0, increment[c][k]};
        if (counter_clear[c][k]) begin
          counters_next[c][k] = increment[c][k];
        end else if (sum[COUNTER_W]) begin
          counters_next[c][k] = COUNTER_MAX;
        end else begin
          counters_next[c][k] = sum[COUNTER_W-1:0];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters_q <= '0;
    end else begin
      counters_q <= counters_next;
    end
  end

  // --------------------------------------------------------------------------
  // Retire status
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][        MER_W-1:0] mer_q;
  logic [NUM_CHANNELS-1:0][UPDATE_RATE_W-1:0] update_rate_q;
  logic [NUM_CHANNELS-1:0]                    lock_q;
  logic [NUM_CHANNELS-1:0]                    tracking_q;
  logic [NUM_CHANNELS-1:0]                    blocked_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_q         <= '0;
      update_rate_q <= '0;
      lock_q        <= '0;
      tracking_q    <= '0;
      blocked_q     <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (retired[c] && retire.window_end) begin
          mer_q[c]         <= retire.window_pwr;
          update_rate_q[c] <= retire.window_flags;
        end
        if (chan_reset[c]) begin
          lock_q[c]     <= 1'b0;
          tracking_q[c] <= 1'b0;
        end else if (retired[c]) begin
          lock_q[c]     <= retire.symbol.lock;
          tracking_q[c] <= retire.state.tracking;
        end
      end
      blocked_q <= egress_events.blocked;
    end
  end

  assign counters     = counters_q;
  assign mer          = mer_q;
  assign update_rate  = update_rate_q;
  assign lock         = lock_q;
  assign tracking     = tracking_q;
  assign blocked      = blocked_q;
  assign blocked_rise = |(egress_events.blocked & ~blocked_q);

  // The rest of the retire record is for other units.
  logic unused_retire;
  assign unused_retire = ^retire;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  retire_live_is_valid :
  assert property (@(posedge clk) disable iff (!rst_n) retire_live |-> retire.valid);

  sat_count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire_live |-> retire.sat_count <= SAT_COUNT_W'(2 * NUM_TAPS));

  reset_retire_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && chan_reset[retire.channel] |-> !retire_live);

  reset_retire_counts_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && chan_reset[retire.channel]
                   |-> increment[retire.channel][COUNT_DECLARE] == '0
                   && increment[retire.channel][COUNT_SAT] == '0);

  reset_retire_keeps_status :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && chan_reset[retire.channel]
                   |=> $stable(
      mer_q
  ) && $stable(
      update_rate_q
  ));
`endif

endmodule
