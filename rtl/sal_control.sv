// ============================================================================
// sal_control.sv: APB registers, requests, counters and interrupt
// ============================================================================

module sal_control
  import sal_pkg::*;
#(
    parameter type pick_t = sal_pkg::pick_t,
    parameter type pick_ctl_t = sal_pkg::pick_ctl_t,
    parameter type retire_t = sal_pkg::retire_t,
    parameter type ingress_events_t = sal_pkg::ingress_events_t,
    parameter type egress_events_t = sal_pkg::egress_events_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   psel,
    input  logic                   penable,
    input  logic                   pwrite,
    input  logic            [11:0] paddr,
    input  logic            [31:0] pwdata,
    input  logic            [ 3:0] pstrb,
    input  logic            [ 2:0] pprot,
    output logic            [31:0] prdata,
    output logic                   pready,
    output logic                   pslverr,
    output logic                   irq,
    output sal_cfg_t               cfg,
    output chan_ctl_t              chan_ctl,
    input  pick_t                  pick,
    output pick_ctl_t              pick_ctl,
    input  retire_t                retire,
    input  ingress_events_t        ingress_events,
    input  egress_events_t         egress_events
);

  // --------------------------------------------------------------------------
  // Address map
  // --------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 12;
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned GLOBAL_WORD_W = 6;
  localparam int unsigned CHAN_WORD_W = 4;
  localparam int unsigned CHAN_SPAN_W = CHAN_WORD_W + WORD_LSB;
  localparam int unsigned SYMBOL_SPAN_W = 3;

  localparam logic [ADDR_W-1:0] GLOBAL_END = ADDR_W'((GLOBAL_SEARCH + 1) << WORD_LSB);
  localparam logic [ADDR_W-1:0] CHAN_BASE = ADDR_W'('h100);
  localparam logic [ADDR_W-1:0] CHAN_END = CHAN_BASE + ADDR_W'(NUM_CHANNELS << CHAN_SPAN_W);
  localparam logic [ADDR_W-1:0] SYMBOL_BASE = ADDR_W'('h500);
  localparam logic [ADDR_W-1:0] SYMBOL_END = SYMBOL_BASE + ADDR_W'(NUM_CHANNELS << SYMBOL_SPAN_W);
  localparam logic [ADDR_W-1:0] SEED_BASE = ADDR_W'('h580);
  localparam logic [ADDR_W-1:0] SEED_END = SEED_BASE + ADDR_W'(NUM_CHANNELS << WORD_LSB);

  localparam logic [REG_W-1:0] BLOCK_ID = 32'h5A1D_0100;

  // Interrupt and status bits
  localparam int unsigned IRQ_W = 6;
  localparam int unsigned IRQ_OVERFLOW = 0;
  localparam int unsigned IRQ_ADMIT = 1;
  localparam int unsigned IRQ_PART = 2;
  localparam int unsigned IRQ_DECLARE = 3;
  localparam int unsigned IRQ_BLOCKED = 4;
  localparam int unsigned IRQ_STATIC = 5;

  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_LOCKED = 1;
  localparam int unsigned STATUS_BLOCKED = 2;
  localparam int unsigned STATUS_PENDING = 3;
  localparam int unsigned STATUS_INIT = 4;
  localparam int unsigned STATUS_TRACKING = 5;

  localparam int unsigned SEED_BIN = 0;
  localparam int unsigned SEED_SEEDED = SEARCH_N_W;

  // --------------------------------------------------------------------------
  // APB handshake
  // --------------------------------------------------------------------------
  logic setup_phase;
  logic first_access;
  logic ready_q;
  logic error_q;
  logic access_error;

  assign setup_phase  = psel && !penable;
  assign first_access = psel && penable && !ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      error_q <= 1'b0;
    end else begin
      ready_q <= first_access;
      error_q <= first_access && access_error;
    end
  end

  // Ready is a flop, so every access takes exactly one wait state and ready
  // stays low in the first cycle after reset.
  assign pready  = ready_q;
  assign pslverr = error_q;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  logic                      global_hit;
  logic                      chan_hit;
  logic                      symbol_hit;
  logic                      seed_hit;
  logic                      mapped;
  logic  [GLOBAL_WORD_W-1:0] global_word;
  logic  [  CHAN_WORD_W-1:0] chan_word;
  chan_t                     channel;
  logic                      applied_word;

  assign global_hit = paddr < GLOBAL_END;
  assign chan_hit = paddr >= CHAN_BASE && paddr < CHAN_END;
  assign symbol_hit = paddr >= SYMBOL_BASE && paddr < SYMBOL_END;
  assign seed_hit = paddr >= SEED_BASE && paddr < SEED_END;
  assign mapped = global_hit || chan_hit || symbol_hit || seed_hit;
  assign global_word = paddr[WORD_LSB+:GLOBAL_WORD_W];
  assign chan_word = paddr[WORD_LSB+:CHAN_WORD_W];
  assign channel      = chan_hit ? CH_W'((paddr - CHAN_BASE) >> CHAN_SPAN_W)
      : seed_hit ? paddr[WORD_LSB+:CH_W] : paddr[SYMBOL_SPAN_W+:CH_W];
  assign applied_word = paddr[WORD_LSB];

  // --------------------------------------------------------------------------
  // Write strobes, completion cycle
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0] enabled;
  logic                    full_strobe;
  logic                    static_refused;
  logic                    write_fire;
  logic                    write_accept;
  logic                    part_refused_write;
  logic                    static_refused_write;

  assign enabled = chan_ctl.active;
  assign full_strobe = pstrb == '1;
  assign static_refused = (global_hit && global_word >= GLOBAL_WORD_W'(GLOBAL_AGC_TARGET)
      && enabled != '0) || (chan_hit && enabled[channel]
      && (chan_word == CHAN_WORD_W'(CHAN_PART) || chan_word == CHAN_WORD_W'(CHAN_FRONT)));
  assign access_error = !mapped || (pwrite && full_strobe && static_refused);

  assign write_fire = ready_q && pwrite && full_strobe && mapped;
  assign write_accept = write_fire && !static_refused;
  assign part_refused_write   = write_fire && static_refused && chan_hit
      && chan_word == CHAN_WORD_W'(CHAN_PART);
  assign static_refused_write = write_fire && static_refused && !part_refused_write;

  logic               [NUM_CHANNELS-1:0][   CFG_WORDS-1:0] cfg_write;
  logic               [NUM_CHANNELS-1:0]                   part_write;
  logic               [NUM_CHANNELS-1:0]                   front_write;
  logic               [NUM_CHANNELS-1:0][NUM_COUNTERS-1:0] counter_clear;
  global_cfg_strobe_t                                      global_write;
  logic               [NUM_CHANNELS-1:0]                   part_refused_hit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      logic selected;
      selected = write_accept && chan_hit && channel == chan_t'(c);
      for (int unsigned word = 0; word < CFG_WORDS; word++) begin
        cfg_write[c][word] = selected && chan_word == CHAN_WORD_W'(CHAN_CFG0 + word);
      end
      part_write[c]  = selected && chan_word == CHAN_WORD_W'(CHAN_PART);
      front_write[c] = selected && chan_word == CHAN_WORD_W'(CHAN_FRONT);
      for (int unsigned k = 0; k < NUM_COUNTERS; k++) begin
        counter_clear[c][k] = selected && chan_word == CHAN_WORD_W'(CHAN_COUNTERS + k);
      end
      part_refused_hit[c] = part_refused_write && channel == chan_t'(c);
    end
    for (int unsigned word = GLOBAL_RATE_CAP; word <= GLOBAL_SEARCH; word++) begin
      global_write[word] = write_accept && global_hit && global_word == GLOBAL_WORD_W'(word);
    end
  end

  logic global_write_hit;
  logic enable_write;
  logic chan_reset_write;
  logic reacq_write;
  logic irq_status_write;
  logic irq_enable_write;
  logic ovf_flags_write;
  logic admit_err_write;
  logic part_err_write;
  logic declared_write;
  logic enable_access;
  logic commit_access;

  assign global_write_hit = write_accept && global_hit;
  assign enable_write     = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_ENABLE);
  assign chan_reset_write = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_CHAN_RESET);
  assign reacq_write      = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_REACQ);
  assign irq_status_write = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_IRQ_STATUS);
  assign irq_enable_write = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_IRQ_ENABLE);
  assign ovf_flags_write  = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_OVF_FLAGS);
  assign admit_err_write  = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_ADMIT_ERR);
  assign part_err_write   = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_PART_ERR);
  assign declared_write   = global_write_hit && global_word == GLOBAL_WORD_W'(GLOBAL_DECLARED);
  assign enable_access    = pwrite && global_hit && global_word == GLOBAL_WORD_W'(GLOBAL_ENABLE);
  assign commit_access    = pwrite && global_hit && global_word == GLOBAL_WORD_W'(GLOBAL_COMMIT);

  // --------------------------------------------------------------------------
  // Retire
  // --------------------------------------------------------------------------
  logic                    retire_live;
  logic [NUM_CHANNELS-1:0] declared;

  assign retire_live = retire_is_live(retire.valid, retire.channel, retire.gen, chan_ctl);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      declared[c] = retire_live && retire.declare && retire.channel == chan_t'(c);
    end
  end

  // --------------------------------------------------------------------------
  // Configuration and channel requests
  // --------------------------------------------------------------------------
  logic              [NUM_CHANNELS-1:0]                                enable_accept;
  logic              [NUM_CHANNELS-1:0]                                commit_accept;
  logic              [NUM_CHANNELS-1:0]                                admit_refused;
  logic              [NUM_CHANNELS-1:0]                                part_refused;
  logic              [NUM_CHANNELS-1:0]                                pending;
  logic              [NUM_CHANNELS-1:0]                                init_requested;
  logic              [NUM_CHANNELS-1:0][        RATE_W-1:0]            shadow_rate;
  logic              [NUM_CHANNELS-1:0][        RATE_W-1:0]            current_rate;
  logic              [  RATE_SUM_W-1:0]                                rate_cap;
  logic              [NUM_CHANNELS-1:0][    CHAN_WORDS-1:0][REG_W-1:0] chan_words;
  global_cfg_words_t                                                   global_words;
  logic              [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0]            symbols;
  logic              [NUM_CHANNELS-1:0][SYMBOL_COUNT_W-1:0]            applied;

  sal_control_regs #(
      .pick_t    (pick_t),
      .pick_ctl_t(pick_ctl_t)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .write_data      (pwdata),
      .enable_write    (enable_write),
      .enable_accept   (enable_accept),
      .commit_accept   (commit_accept),
      .chan_reset_write(chan_reset_write),
      .reacq_write     (reacq_write),
      .declared        (declared),
      .cfg_write       (cfg_write),
      .part_write      (part_write),
      .front_write     (front_write),
      .global_write    (global_write),
      .pick            (pick),
      .pick_ctl        (pick_ctl),
      .cfg             (cfg),
      .chan_ctl        (chan_ctl),
      .pending         (pending),
      .init_requested  (init_requested),
      .shadow_rate     (shadow_rate),
      .current_rate    (current_rate),
      .rate_cap        (rate_cap),
      .chan_words      (chan_words),
      .global_words    (global_words),
      .symbols         (symbols),
      .applied         (applied)
  );

  // --------------------------------------------------------------------------
  // Admission
  // --------------------------------------------------------------------------
  sal_admission u_admission (
      .clk           (clk),
      .rst_n         (rst_n),
      .enable_access (enable_access),
      .commit_access (commit_access),
      .request_bits  (pwdata[NUM_CHANNELS-1:0]),
      .write_complete(write_accept),
      .enabled       (enabled),
      .pending       (pending),
      .shadow_rate   (shadow_rate),
      .current_rate  (current_rate),
      .stat          (cfg.stat),
      .rate_cap      (rate_cap),
      .enable_accept (enable_accept),
      .commit_accept (commit_accept),
      .admit_refused (admit_refused),
      .part_refused  (part_refused)
  );

  // --------------------------------------------------------------------------
  // Counters and retire status
  // --------------------------------------------------------------------------
  logic [NUM_CHANNELS-1:0][ NUM_COUNTERS-1:0][COUNTER_W-1:0] counters;
  logic [NUM_CHANNELS-1:0][        MER_W-1:0]                mer;
  logic [NUM_CHANNELS-1:0][UPDATE_RATE_W-1:0]                update_rate;
  logic [NUM_CHANNELS-1:0]                                   lock;
  logic [NUM_CHANNELS-1:0]                                   tracking;
  logic [NUM_CHANNELS-1:0]                                   blocked;
  logic                                                      blocked_rise;

  sal_counters #(
      .retire_t        (retire_t),
      .ingress_events_t(ingress_events_t),
      .egress_events_t (egress_events_t)
  ) u_counters (
      .clk           (clk),
      .rst_n         (rst_n),
      .retire        (retire),
      .retire_live   (retire_live),
      .ingress_events(ingress_events),
      .egress_events (egress_events),
      .chan_reset    (chan_ctl.chan_reset),
      .counter_clear (counter_clear),
      .counters      (counters),
      .mer           (mer),
      .update_rate   (update_rate),
      .lock          (lock),
      .tracking      (tracking),
      .blocked       (blocked),
      .blocked_rise  (blocked_rise)
  );

  // --------------------------------------------------------------------------
  // Seed status
  // --------------------------------------------------------------------------
  // Taken from the retiring state as the lock bit is, so the first symbol of
  // an initialization clears it.
  logic [NUM_CHANNELS-1:0] seeded_q;
  bin_t [NUM_CHANNELS-1:0] seed_bin_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seeded_q   <= '0;
      seed_bin_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (chan_ctl.chan_reset[c]) begin
          seeded_q[c]   <= 1'b0;
          seed_bin_q[c] <= '0;
        end else if (retire_live && retire.channel == chan_t'(c)) begin
          seeded_q[c]   <= retire.state.seeded;
          seed_bin_q[c] <= retire.state.seed_bin;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sticky flags and interrupt
  // --------------------------------------------------------------------------
  // A hardware set in the cycle of a write-one-to-clear keeps the bit set.
  function automatic logic [NUM_CHANNELS-1:0] sticky_next(
      input logic [NUM_CHANNELS-1:0] flags, input logic clear, input logic [NUM_CHANNELS-1:0] mask,
      input logic [NUM_CHANNELS-1:0] set);
    return (flags & ~(clear ? mask : '0)) | set;
  endfunction

  logic [NUM_CHANNELS-1:0] ovf_flags_q;
  logic [NUM_CHANNELS-1:0] admit_err_q;
  logic [NUM_CHANNELS-1:0] part_err_q;
  logic [NUM_CHANNELS-1:0] declared_q;
  logic [       IRQ_W-1:0] irq_status_q;
  logic [       IRQ_W-1:0] irq_enable_q;
  logic [       IRQ_W-1:0] irq_set;
  logic                    irq_q;
  logic [NUM_CHANNELS-1:0] part_err_set;

  assign part_err_set = part_refused | part_refused_hit;

  always_comb begin
    irq_set               = '0;
    irq_set[IRQ_OVERFLOW] = ingress_events.overflow != '0;
    irq_set[IRQ_ADMIT]    = admit_refused != '0;
    irq_set[IRQ_PART]     = part_err_set != '0;
    irq_set[IRQ_DECLARE]  = declared != '0;
    irq_set[IRQ_BLOCKED]  = blocked_rise;
    irq_set[IRQ_STATIC]   = static_refused_write;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovf_flags_q  <= '0;
      admit_err_q  <= '0;
      part_err_q   <= '0;
      declared_q   <= '0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      ovf_flags_q <= sticky_next(
          ovf_flags_q, ovf_flags_write, pwdata[NUM_CHANNELS-1:0], ingress_events.overflow
      );
      admit_err_q <= sticky_next(
          admit_err_q, admit_err_write, pwdata[NUM_CHANNELS-1:0], admit_refused
      );
      part_err_q <= sticky_next(part_err_q, part_err_write, pwdata[NUM_CHANNELS-1:0], part_err_set);
      declared_q <= sticky_next(declared_q, declared_write, pwdata[NUM_CHANNELS-1:0], declared);
      irq_status_q <= (irq_status_q & ~(irq_status_write ? pwdata[IRQ_W-1:0] : '0)) | irq_set;
      if (irq_enable_write) begin
        irq_enable_q <= pwdata[IRQ_W-1:0];
      end
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  assign irq = irq_q;

  // --------------------------------------------------------------------------
  // Read data, completion cycle
  // --------------------------------------------------------------------------
  // A read returns the registers as they stand in the completion cycle, so an
  // event in that cycle is seen by the next read.
  logic [REG_W-1:0] global_data;
  logic [REG_W-1:0] chan_data;
  logic [REG_W-1:0] symbol_data;
  logic [REG_W-1:0] seed_data;
  logic [REG_W-1:0] status_word;

  always_comb begin
    status_word                  = '0;
    status_word[STATUS_ENABLED]  = enabled[channel];
    status_word[STATUS_LOCKED]   = lock[channel];
    status_word[STATUS_BLOCKED]  = blocked[channel];
    status_word[STATUS_PENDING]  = pending[channel];
    status_word[STATUS_INIT]     = init_requested[channel];
    status_word[STATUS_TRACKING] = tracking[channel];
  end

  always_comb begin
    global_data = '0;
    case (int'(global_word))
      GLOBAL_ID:         global_data = BLOCK_ID;
      GLOBAL_ENABLE:     global_data = REG_W'(enabled);
      GLOBAL_PENDING:    global_data = REG_W'(pending);
      GLOBAL_LOCK:       global_data = REG_W'(lock);
      GLOBAL_BLOCKED:    global_data = REG_W'(blocked);
      GLOBAL_IRQ_STATUS: global_data = REG_W'(irq_status_q);
      GLOBAL_IRQ_ENABLE: global_data = REG_W'(irq_enable_q);
      GLOBAL_OVF_FLAGS:  global_data = REG_W'(ovf_flags_q);
      GLOBAL_ADMIT_ERR:  global_data = REG_W'(admit_err_q);
      GLOBAL_PART_ERR:   global_data = REG_W'(part_err_q);
      GLOBAL_DECLARED:   global_data = REG_W'(declared_q);
      default: begin
        if (int'(global_word) >= GLOBAL_RATE_CAP && int'(global_word) <= GLOBAL_SEARCH) begin
          global_data = global_words[int'(global_word)];
        end
      end
    endcase
  end

  always_comb begin
    chan_data = '0;
    if (int'(chan_word) < CHAN_WORDS) begin
      chan_data = chan_words[channel][chan_word[$clog2(CHAN_WORDS)-1:0]];
    end else if (int'(chan_word) < CHAN_COUNTERS + NUM_COUNTERS) begin
      chan_data = REG_W'(counters[channel][int'(chan_word)-CHAN_COUNTERS]);
    end else begin
      case (int'(chan_word))
        CHAN_MER:         chan_data = REG_W'(mer[channel]);
        CHAN_UPDATE_RATE: chan_data = REG_W'(update_rate[channel]);
        CHAN_STATUS:      chan_data = status_word;
        default:          chan_data = '0;
      endcase
    end
  end

  assign symbol_data = applied_word ? applied[channel] : symbols[channel];

  always_comb begin
    seed_data                       = '0;
    seed_data[SEED_BIN+:SEARCH_N_W] = seed_bin_q[channel];
    seed_data[SEED_SEEDED]          = seeded_q[channel];
  end

  always_comb begin
    prdata = '0;
    if (ready_q && !pwrite) begin
      if (global_hit) begin
        prdata = global_data;
      end else if (chan_hit) begin
        prdata = chan_data;
      end else if (symbol_hit) begin
        prdata = symbol_data;
      end else if (seed_hit) begin
        prdata = seed_data;
      end
    end
  end

  // APB protection is not used.
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // ==========================================================================
  // Assertions
  // ==========================================================================
`ifndef SYNTHESIS
  ready_in_access_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  ready_after_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |=> pready);

  // Admission starts its sums in the setup phase and relies on these.
  setup_leads_to_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup_phase |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  access_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> $past(setup_phase));

  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(
      (irq_status_q & irq_enable_q) != '0
  ));

  stale_retire_declares_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   retire.valid && (retire.gen != chan_ctl.gen[retire.channel]
                   || chan_ctl.chan_reset[retire.channel]) |-> !retire_live && declared == '0);
`endif

endmodule
