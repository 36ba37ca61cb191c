// ============================================================================
// sal_demod.sv: sixteen-channel QAM demodulator top level
// ============================================================================

module sal_demod
  import sal_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic            s_axis_tvalid,
    output logic            s_axis_tready,
    input  logic [    31:0] s_axis_tdata,
    input  logic [CH_W-1:0] s_axis_tdest,

    output logic            m_axis_tvalid,
    input  logic            m_axis_tready,
    output logic [    31:0] m_axis_tdata,
    output logic            m_axis_tuser,
    output logic [CH_W-1:0] m_axis_tdest,

    input  logic            credit_valid,
    output logic            credit_ready,
    input  logic [CH_W-1:0] credit_dest,
    input  logic            credit_clear,
    output logic            credit_restart,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq
);

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------
  logic rst_sync_n;

  sal_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(rst_sync_n)
  );

  // --------------------------------------------------------------------------
  // Unit interconnect
  // --------------------------------------------------------------------------
  sal_cfg_t                                           cfg;
  chan_ctl_t                                          chan_ctl;

  sample_req_t                                        sample_req;
  sample_rsp_t                                        sample_rsp;
  logic            [NUM_CHANNELS-1:0]                 avail;
  logic            [NUM_CHANNELS-1:0]                 fill_high;
  ingress_events_t                                    ingress_events;

  logic            [NUM_CHANNELS-1:0][T2_COUNT_W-1:0] t2_count;
  t2_pop_req_t                                        t2_pop;
  t2_pair_t                                           t2_pair;

  logic            [NUM_CHANNELS-1:0]                 out_credit;
  logic            [NUM_CHANNELS-1:0]                 in_flight;
  pick_t                                              pick;
  pick_ctl_t                                          pick_ctl;

  slot_t                                              slot;
  row_rd_t                                            row_rd;
  row_wb_t                                            row_wb;
  filter_rsp_t                                        filter_rsp;
  retire_t                                            retire;
  egress_events_t                                     egress_events;

  epoch_t          [NUM_CHANNELS-1:0]                 search_epoch;
  capture_wr_t                                        carrier_capture_wr;
  capture_wr_t                                        capture_wr;
  seed_entry_t     [NUM_CHANNELS-1:0]                 seed_table;
  logic            [NUM_CHANNELS-1:0]                 seed_written;
  logic                                               retire_live;

  // --------------------------------------------------------------------------
  // Control
  // --------------------------------------------------------------------------
  sal_control #(
      .pick_t          (pick_t),
      .pick_ctl_t      (pick_ctl_t),
      .retire_t        (retire_t),
      .ingress_events_t(ingress_events_t),
      .egress_events_t (egress_events_t)
  ) u_control (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .prdata        (prdata),
      .pready        (pready),
      .pslverr       (pslverr),
      .irq           (irq),
      .cfg           (cfg),
      .chan_ctl      (chan_ctl),
      .pick          (pick),
      .pick_ctl      (pick_ctl),
      .retire        (retire),
      .ingress_events(ingress_events),
      .egress_events (egress_events)
  );

  // --------------------------------------------------------------------------
  // Ingress
  // --------------------------------------------------------------------------
  sal_ingress #(
      .req_t   (sample_req_t),
      .rsp_t   (sample_rsp_t),
      .events_t(ingress_events_t)
  ) u_ingress (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .chan_ctl     (chan_ctl),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tready(s_axis_tready),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tdest (s_axis_tdest),
      .sample_req   (sample_req),
      .sample_rsp   (sample_rsp),
      .avail        (avail),
      .fill_high    (fill_high),
      .events       (ingress_events)
  );

  // --------------------------------------------------------------------------
  // Front end
  // --------------------------------------------------------------------------
  sal_frontend #(
      .req_t (sample_req_t),
      .rsp_t (sample_rsp_t),
      .pop_t (t2_pop_req_t),
      .pair_t(t2_pair_t)
  ) u_frontend (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .cfg       (cfg),
      .chan_ctl  (chan_ctl),
      .avail     (avail),
      .sample_req(sample_req),
      .sample_rsp(sample_rsp),
      .t2_count  (t2_count),
      .t2_pop    (t2_pop),
      .t2_pair   (t2_pair)
  );

  // --------------------------------------------------------------------------
  // Scheduler
  // --------------------------------------------------------------------------
  sal_scheduler #(
      .pick_t  (pick_t),
      .retire_t(retire_t)
  ) u_scheduler (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .cfg       (cfg),
      .chan_ctl  (chan_ctl),
      .t2_count  (t2_count),
      .out_credit(out_credit),
      .retire    (retire),
      .pick      (pick),
      .in_flight (in_flight)
  );

  // --------------------------------------------------------------------------
  // Context manager
  // --------------------------------------------------------------------------
  sal_context #(
      .pick_t    (pick_t),
      .pick_ctl_t(pick_ctl_t),
      .pop_t     (t2_pop_req_t),
      .pair_t    (t2_pair_t),
      .slot_t    (slot_t),
      .row_rd_t  (row_rd_t),
      .row_wb_t  (row_wb_t),
      .retire_t  (retire_t)
  ) u_context (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .chan_ctl    (chan_ctl),
      .pick        (pick),
      .pick_ctl    (pick_ctl),
      .t2_pop      (t2_pop),
      .t2_pair     (t2_pair),
      .slot        (slot),
      .row_rd      (row_rd),
      .row_wb      (row_wb),
      .retire      (retire),
      .search_epoch(search_epoch)
  );

  // --------------------------------------------------------------------------
  // Equalizer engine
  // --------------------------------------------------------------------------
  sal_equalizer #(
      .slot_t  (slot_t),
      .row_rd_t(row_rd_t),
      .row_wb_t(row_wb_t),
      .rsp_t   (filter_rsp_t)
  ) u_equalizer (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .slot      (slot),
      .row_rd    (row_rd),
      .row_wb    (row_wb),
      .filter_rsp(filter_rsp)
  );

  // --------------------------------------------------------------------------
  // Carrier and slicer
  // --------------------------------------------------------------------------
  sal_carrier #(
      .slot_t      (slot_t),
      .rsp_t       (filter_rsp_t),
      .retire_t    (retire_t),
      .capture_wr_t(capture_wr_t),
      .seed_entry_t(seed_entry_t)
  ) u_carrier (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .cfg         (cfg),
      .slot        (slot),
      .filter_rsp  (filter_rsp),
      .seed_table  (seed_table),
      .seed_written(seed_written),
      .retire      (retire),
      .capture_wr  (carrier_capture_wr)
  );

  // --------------------------------------------------------------------------
  // Frequency search
  // --------------------------------------------------------------------------
  // A stale symbol writes no capture word and queues no request.
  assign retire_live = retire_is_live(retire.valid, retire.channel, retire.gen, chan_ctl);

  always_comb begin
    capture_wr       = carrier_capture_wr;
    capture_wr.valid = carrier_capture_wr.valid && retire_live;
  end

  sal_freq_search #(
      .capture_wr_t(capture_wr_t),
      .seed_entry_t(seed_entry_t)
  ) u_freq_search (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .capture_wr  (capture_wr),
      .search_epoch(search_epoch),
      .seed_table  (seed_table),
      .seed_written(seed_written)
  );

  // --------------------------------------------------------------------------
  // Egress
  // --------------------------------------------------------------------------
  sal_egress #(
      .retire_t(retire_t),
      .pick_t  (pick_t),
      .events_t(egress_events_t)
  ) u_egress (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .cfg           (cfg),
      .chan_ctl      (chan_ctl),
      .pick          (pick),
      .retire        (retire),
      .fill_high     (fill_high),
      .out_credit    (out_credit),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tuser  (m_axis_tuser),
      .m_axis_tdest  (m_axis_tdest),
      .credit_valid  (credit_valid),
      .credit_ready  (credit_ready),
      .credit_dest   (credit_dest),
      .credit_clear  (credit_clear),
      .credit_restart(credit_restart),
      .events        (egress_events)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // a symbol retires only for a channel in flight
  a_retire_in_flight :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    retire.valid |-> in_flight[retire.channel]);

  // a capture word travels with the retire of its own channel
  a_capture_with_retire :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    carrier_capture_wr.valid |-> retire.valid && carrier_capture_wr.channel == retire.channel);

  // a stale symbol writes no capture word
  a_stale_retire_captures_nothing :
  assert property (@(posedge clk) disable iff (!rst_sync_n)
    retire.valid && (retire.gen != chan_ctl.gen[retire.channel]
    || chan_ctl.chan_reset[retire.channel]) |-> !capture_wr.valid);

  // Flops start from random values and take their reset value only at a clock
  // edge in reset, so the check counts reset edges from the start of time.
  int unsigned reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_sync_n ? 0 : reset_edges + 1;
  end

  // ports accept nothing while the logic behind them is in reset
  a_reset_quiet :
  assert property (@(posedge clk) reset_edges >= 2 |-> !s_axis_tready && !m_axis_tvalid
    && !credit_ready && !pready);
`endif

endmodule
