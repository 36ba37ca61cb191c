// ============================================================================
// sal_scenario_pkg.sv: constrained-random top-level scenario
// ============================================================================

// Scenario fields are read field by field, and the constraint solver's
// temporaries are reported as undriven.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */
package sal_scenario_pkg;

  import sal_pkg::*;
  import sal_tb_pkg::*;

  // ==========================================================================
  // Limits
  // ==========================================================================
  localparam int unsigned PART_UNIT = 16;
  localparam int unsigned PART_UNITS = SAMPLE_RAM_DEPTH / PART_UNIT;
  localparam int unsigned MAX_EVENTS = 10;
  localparam int unsigned RATE_CAP = 301989;
  localparam int unsigned RATE_1M = 3145;
  localparam int unsigned RATE_2M = 6291;
  localparam int unsigned RATE_4M = 12582;
  localparam int unsigned DURATION_MIN = 50000;
  localparam int unsigned DURATION_MAX = 110000;
  localparam int unsigned EVENT_START = 3000;
  localparam int unsigned EVENT_GAP = 2500;
  localparam int unsigned EVENT_TAIL = 8000;
  localparam int unsigned DISABLE_MIN = 200;
  localparam int unsigned DISABLE_MAX = 1000;

  // A stall of the consumer and a TREADY stall may follow each other, and
  // both together stay well below the 1024-cycle block timeout.
  localparam int unsigned CONSUMER_STALL_MAX = 350;
  localparam int unsigned TREADY_STALL_MIN = 50;
  localparam int unsigned TREADY_STALL_MAX = 400;

  typedef enum int unsigned {
    EVENT_RESET,
    EVENT_COMMIT,
    EVENT_REENABLE,
    EVENT_TREADY
  } sal_event_e;

  typedef struct {
    longint unsigned cycle;
    sal_event_e      kind;
    int unsigned     channel;
    logic [15:0]     mask;
    bit              flag;
    logic [31:0]     words[3];
    real             symbol_rate_hz;
    int unsigned     length;
  } sal_event_t;

  function automatic string event_name(input sal_event_e kind);
    case (kind)
      EVENT_RESET: return "reset";
      EVENT_COMMIT: return "commit";
      EVENT_REENABLE: return "reenable";
      default: return "tready";
    endcase
  endfunction

  function automatic real rate_hz_of(input int unsigned rate_code);
    return real'(rate_code) / RATE_SCALE * CLOCK_HZ;
  endfunction

  // ==========================================================================
  // Scenario of one run
  // ==========================================================================
  class sal_scenario;

    // Channels
    rand bit                 enable             [NUM_CHANNELS];
    rand int unsigned        rate               [NUM_CHANNELS];
    rand bit          [ 2:0] qam                [NUM_CHANNELS];
    rand bit          [ 1:0] loop_mode          [NUM_CHANNELS];
    rand bit                 auto_reacq         [NUM_CHANNELS];
    rand bit          [ 4:0] mu_acq             [NUM_CHANNELS];
    rand bit          [ 4:0] mu_trk             [NUM_CHANNELS];
    rand bit          [ 3:0] leak               [NUM_CHANNELS];
    rand bit          [ 5:0] ref_tap            [NUM_CHANNELS];
    rand bit          [ 3:0] loop_kp            [NUM_CHANNELS];
    rand bit          [ 4:0] loop_ki            [NUM_CHANNELS];
    rand int unsigned        channel_count;
    rand bit                 enable_together;

    // Partitions in units of PART_UNIT words, laid out in key order
    rand int unsigned        part_units         [NUM_CHANNELS];
    rand int unsigned        part_gap           [NUM_CHANNELS];
    rand bit          [ 7:0] part_key           [NUM_CHANNELS];

    // Sink
    rand int unsigned        credit_depth       [NUM_CHANNELS];
    rand int unsigned        ready_percent;
    rand int unsigned        consume_percent;
    rand int unsigned        credit_gap_percent;
    rand int unsigned        stall_permille;
    rand int unsigned        stall_min;
    rand int unsigned        stall_max;

    // Run and events, times from the start of traffic
    rand int unsigned        duration;
    rand int unsigned        event_count;
    rand int unsigned        event_time         [  MAX_EVENTS];
    rand bit          [ 1:0] event_kind         [  MAX_EVENTS];
    rand bit          [ 3:0] event_pick         [  MAX_EVENTS];
    rand bit          [ 3:0] event_other        [  MAX_EVENTS];
    rand bit                 event_flag         [  MAX_EVENTS];
    rand int unsigned        event_permille     [  MAX_EVENTS];
    rand bit          [ 2:0] event_qam          [  MAX_EVENTS];
    rand bit          [ 1:0] event_loop_mode    [  MAX_EVENTS];
    rand bit          [ 4:0] event_mu_acq       [  MAX_EVENTS];
    rand bit          [ 4:0] event_mu_trk       [  MAX_EVENTS];
    rand bit          [ 3:0] event_loop_kp      [  MAX_EVENTS];
    rand bit          [ 4:0] event_loop_ki      [  MAX_EVENTS];
    rand int unsigned        event_length       [  MAX_EVENTS];

    // Knobs drawn from the seed before randomization. The solver returns
    // values near the edges of wide ranges, so rates are drawn in windows and
    // the load, channel count, event count and RAM fill are set here.
    bit                      full_load;
    bit                      fill_ram;
    int unsigned             target_count;
    int unsigned             target_events;
    int unsigned             rate_floor         [NUM_CHANNELS];
    int unsigned             rate_ceiling       [NUM_CHANNELS];

    // Derived after randomization
    int unsigned             part_base          [NUM_CHANNELS];
    int unsigned             part_size          [NUM_CHANNELS];
    int unsigned             enabled_list       [           $];
    logic             [15:0] enabled_mask;
    int unsigned             rate_sum;
    sal_event_t              events             [           $];

    function new(input int unsigned seed);
      sal_random   rng;
      int unsigned center;
      int unsigned width;
      rng = new(64'(seed) * 7 + 5);
      full_load = rng.chance(50);
      fill_ram = rng.chance(50);
      target_count = full_load ? 12 + rng.below(5) : 3 + rng.below(14);
      target_events = 4 + rng.below(MAX_EVENTS - 3);
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (full_load) begin
          center = RATE_CAP * 19 / 20 / target_count;
          width  = center / 8;
        end else begin
          center = RATE_CAP * 17 / 20 / target_count;
          center = center > 32'(RATE_MAX) ? 32'(RATE_MAX) : center;
          center = 32'(RATE_MIN) + rng.below(center - 32'(RATE_MIN) + 1);
          width  = center / 6;
        end
        rate_floor[c]   = center - width < 32'(RATE_MIN) ? 32'(RATE_MIN) : center - width;
        rate_ceiling[c] = center + width > 32'(RATE_MAX) ? 32'(RATE_MAX) : center + width;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Constraints
    // ------------------------------------------------------------------------
    constraint c_rate {
      foreach (rate[c]) {
        rate[c] inside {[32'(RATE_MIN) : 32'(RATE_MAX)]};
      }
    }

    constraint c_load {
      channel_count == target_count;
      foreach (rate[c]) {rate[c] inside {[rate_floor[c] : rate_ceiling[c]]};}
      enable.sum() with (32'(enable[item.index])) == channel_count;
      rate.sum() with (enable[item.index] ? rate[item.index] : 0) <= RATE_CAP;
      full_load -> rate.sum() with (enable[item.index] ? rate[item.index] : 0) >= RATE_CAP * 9 / 10;
    }

    constraint c_channel {
      foreach (qam[c]) {
        qam[c] <= 3'(QAM256);
        mu_acq[c] inside {[9 : 16]};
        mu_trk[c] inside {[11 : 18]};
        leak[c] inside {0, [10 : 15]};
        ref_tap[c] inside {[3 : 15]};
        ref_tap[c][0] == 1'b1;
        loop_kp[c] inside {[1 : 6]};
        loop_ki[c] inside {[4 : 12]};
      }
    }

    // A partition holds the samples of the longest stall below its three
    // quarter mark, so no admitted channel overflows.
    constraint c_partition {
      foreach (part_units[c]) {
        part_units[c] inside {[1 : 8]};
        part_gap[c] <= 8;
        rate[c] > RATE_1M -> part_units[c] >= 2;
        rate[c] > RATE_2M -> part_units[c] >= 4;
        rate[c] > RATE_4M -> part_units[c] >= 6;
      }
      part_units.sum() with (part_units[item.index] + part_gap[item.index]) <= PART_UNITS;
      fill_ram ->
      part_units.sum() with (part_units[item.index] + part_gap[item.index]) == PART_UNITS;
    }

    constraint c_sink {
      foreach (credit_depth[c]) {
        credit_depth[c] inside {[1 : 8]};
        rate[c] > RATE_4M -> credit_depth[c] >= 2;
      }
      ready_percent inside {[50 : 100]};
      consume_percent inside {[12 : 60]};
      credit_gap_percent <= 40;
      stall_permille <= 2;
      stall_min inside {[50 : 200]};
      stall_max inside {[stall_min : CONSUMER_STALL_MAX]};
    }

    constraint c_events {
      duration inside {[DURATION_MIN : DURATION_MAX]};
      event_count == target_events;
      foreach (event_time[k]) {
        event_time[k] inside {[EVENT_START : DURATION_MIN - EVENT_TAIL]};
        event_qam[k] <= 3'(QAM256);
        event_length[k] <= 1000;
        event_mu_acq[k] inside {[9 : 16]};
        event_mu_trk[k] inside {[11 : 18]};
        event_loop_kp[k] inside {[1 : 6]};
        event_loop_ki[k] inside {[4 : 12]};
        event_permille[k] <= 1000;
      }
    }

    // ------------------------------------------------------------------------
    // Derived values
    // ------------------------------------------------------------------------
    function logic [31:0] cfg0_word(input int unsigned rate_code, input int unsigned qam_code,
                                    input int unsigned mode, input bit reacq);
      logic [31:0] word;
      word = CFG0_RESET;
      word[15:0] = 16'(rate_code);
      word[18:16] = 3'(qam_code);
      word[21:20] = 2'(mode);
      word[24] = reacq;
      return word;
    endfunction

    function logic [31:0] cfg1_word(input int unsigned acq, input int unsigned trk,
                                    input int unsigned leak_shift, input int unsigned tap);
      logic [31:0] word;
      word = '0;
      word[4:0] = 5'(acq);
      word[12:8] = 5'(trk);
      word[19:16] = 4'(leak_shift);
      word[29:24] = 6'(tap);
      return word;
    endfunction

    function logic [31:0] cfg2_word(input int unsigned kp, input int unsigned ki);
      logic [31:0] word;
      word = '0;
      word[3:0] = 4'(kp);
      word[12:8] = 5'(ki);
      return word;
    endfunction

    function logic [31:0] part_word(input int unsigned channel);
      return {16'(part_size[channel]), 16'(part_base[channel])};
    endfunction

    function void layout_partitions();
      int unsigned order  [$];
      int unsigned cursor;
      int unsigned c;
      for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
        order.push_back(k);
      end
      // Insertion sort on the drawn keys, ties in channel order
      for (int unsigned i = 1; i < NUM_CHANNELS; i++) begin
        for (int unsigned j = i; j > 0; j--) begin
          if (part_key[order[j]] >= part_key[order[j-1]]) begin
            break;
          end
          c = order[j];
          order[j] = order[j-1];
          order[j-1] = c;
        end
      end
      cursor = 0;
      foreach (order[k]) begin
        c = order[k];
        cursor += part_gap[c];
        part_base[c] = cursor * PART_UNIT;
        part_size[c] = part_units[c] * PART_UNIT;
        cursor += part_units[c];
      end
    endfunction

    function void build_events();
      int unsigned current_rate[NUM_CHANNELS];
      longint unsigned times[$];
      longint unsigned when;
      int unsigned c;
      int unsigned other;
      int unsigned new_rate;
      sal_event_t item;

      foreach (rate[k]) begin
        current_rate[k] = rate[k];
      end
      for (int unsigned k = 0; k < event_count; k++) begin
        times.push_back(64'(event_time[k]));
      end
      times.sort();

      events.delete();
      when = 0;
      for (int unsigned k = 0; k < event_count; k++) begin
        when = k == 0 || times[k] >= when + 64'(EVENT_GAP) ? times[k] : when + 64'(EVENT_GAP);
        if (when + 64'(EVENT_TAIL) > 64'(duration)) begin
          break;
        end
        c = enabled_list[event_pick[k]%enabled_list.size()];
        other = enabled_list[event_other[k]%enabled_list.size()];
        item.cycle = when;
        item.kind = sal_event_e'(event_kind[k]);
        item.channel = c;
        item.mask = 16'(1) << c;
        item.flag = event_flag[k];
        item.length = 0;
        item.symbol_rate_hz = 0.0;
        for (int unsigned r = 0; r < 3; r++) begin
          item.words[r] = '0;
        end
        case (item.kind)
          EVENT_RESET: begin
            if (event_length[k][0]) begin
              item.mask[other] = 1'b1;
            end
          end
          EVENT_COMMIT, EVENT_REENABLE: begin
            // Rates only fall, so every admission sum stays under the cap
            new_rate = 32'(RATE_MIN) + (current_rate[c] - 32'(RATE_MIN)) * event_permille[k] / 1000;
            current_rate[c] = new_rate;
            item.symbol_rate_hz = rate_hz_of(new_rate);
            item.words[0] =
                cfg0_word(new_rate, 32'(event_qam[k]), 32'(event_loop_mode[k]), event_flag[k]);
            item.words[1] = cfg1_word(32'(event_mu_acq[k]), 32'(event_mu_trk[k]), 32'(leak[c]),
                                      32'(ref_tap[c]));
            item.words[2] = cfg2_word(32'(event_loop_kp[k]), 32'(event_loop_ki[k]));
            if (item.kind == EVENT_REENABLE) begin
              item.length = DISABLE_MIN + event_length[k] % (DISABLE_MAX - DISABLE_MIN + 1);
            end
          end
          default: begin
            item.length = TREADY_STALL_MIN
                + event_length[k] % (TREADY_STALL_MAX - TREADY_STALL_MIN + 1);
          end
        endcase
        events.push_back(item);
      end
    endfunction

    function void post_randomize();
      enabled_list.delete();
      enabled_mask = '0;
      rate_sum = 0;
      foreach (enable[c]) begin
        if (enable[c]) begin
          enabled_list.push_back(c);
          enabled_mask[c] = 1'b1;
          rate_sum += rate[c];
        end
      end
      layout_partitions();
      build_events();
    endfunction

    // ------------------------------------------------------------------------
    // Registers of a channel
    // ------------------------------------------------------------------------
    function void channel_words(input int unsigned c, output logic [31:0] words[3]);
      words[0] = cfg0_word(rate[c], 32'(qam[c]), 32'(loop_mode[c]), auto_reacq[c]);
      words[1] = cfg1_word(32'(mu_acq[c]), 32'(mu_trk[c]), 32'(leak[c]), 32'(ref_tap[c]));
      words[2] = cfg2_word(32'(loop_kp[c]), 32'(loop_ki[c]));
    endfunction

    // ------------------------------------------------------------------------
    // Log
    // ------------------------------------------------------------------------
    function void print(input int unsigned seed);
      logic [31:0] words[3];
      $display("SCENARIO seed %0d channels 0x%04h rate sum %0d of %0d (%0.2f Msym/s)", seed,
               enabled_mask, rate_sum, RATE_CAP, rate_hz_of(rate_sum) / 1.0e6);
      $display("SCENARIO duration %0d cycles, full load %0d, fill RAM %0d, enable together %0d",
               duration, full_load, fill_ram, enable_together);
      $display(
          "SCENARIO sink ready %0d%% consume %0d%% credit gap %0d%% stall %0d permille %0d to %0d cycles",
          ready_percent, consume_percent, credit_gap_percent, stall_permille, stall_min, stall_max);
      foreach (enable[c]) begin
        channel_words(c, words);
        $display("SCENARIO ch%02d %s rate %0d (%0.3f Msym/s) qam %0d mode %0d reacq %0d", c,
                 enable[c] ? "on" : "off", rate[c], rate_hz_of(rate[c]) / 1.0e6, qam[c],
                 loop_mode[c], auto_reacq[c]);
        $display(
            "SCENARIO ch%02d mu %0d %0d leak %0d ref %0d kp %0d ki %0d part %0d %0d credits %0d",
            c, mu_acq[c], mu_trk[c], leak[c], ref_tap[c], loop_kp[c], loop_ki[c], part_base[c],
            part_size[c], credit_depth[c]);
        $display("SCENARIO ch%02d cfg 0x%08h 0x%08h 0x%08h part 0x%08h", c, words[0], words[1],
                 words[2], part_word(c));
      end
      foreach (events[k]) begin
        $display(
            "SCENARIO event %0d at %0d: %s channel %0d mask 0x%04h flag %0d length %0d cfg 0x%08h 0x%08h 0x%08h",
            k, events[k].cycle, event_name(events[k].kind), events[k].channel, events[k].mask,
            events[k].flag, events[k].length, events[k].words[0], events[k].words[1],
            events[k].words[2]);
      end
    endfunction

  endclass

endpackage
/* verilator lint_on UNDRIVEN */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
