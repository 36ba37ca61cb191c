// ============================================================================
// sal_tb_pkg.sv: top-level testbench source, sink and scoreboard
// ============================================================================

// The classes share this file, and register words are read field by field.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
package sal_tb_pkg;

  import sal_pkg::*;
  import sal_model_pkg::*;

  // ==========================================================================
  // Clock, registers and reset values
  // ==========================================================================
  localparam real CLOCK_HZ = 333.333e6;
  localparam real RATE_SCALE = 1048576.0;  // 2^RATE_FRAC_W
  localparam real PACE_SCALE = 4294967296.0;
  localparam longint unsigned PACE_ONE = 64'd1 << 32;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_ENABLE = 12'h004;
  localparam logic [11:0] REG_CHAN_RESET = 12'h008;
  localparam logic [11:0] REG_REACQ = 12'h00C;
  localparam logic [11:0] REG_COMMIT = 12'h010;
  localparam logic [11:0] REG_PENDING = 12'h014;
  localparam logic [11:0] REG_LOCK = 12'h018;
  localparam logic [11:0] REG_BLOCKED = 12'h01C;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h020;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h024;
  localparam logic [11:0] REG_OVF_FLAGS = 12'h028;
  localparam logic [11:0] REG_ADMIT_ERR = 12'h02C;
  localparam logic [11:0] REG_PART_ERR = 12'h030;
  localparam logic [11:0] REG_DECLARED = 12'h034;
  localparam logic [11:0] REG_LOCK_MISC = 12'h054;
  localparam logic [11:0] REG_SEARCH = 12'h068;
  localparam logic [11:0] REG_SYMBOLS = 12'h500;
  localparam logic [11:0] REG_SEED = 12'h580;
  localparam logic [11:0] REG_APPLIED = 12'h504;
  localparam logic [11:0] REG_CHAN_BASE = 12'h100;
  localparam logic [11:0] REG_CHAN_STRIDE = 12'h040;
  localparam logic [11:0] REG_CFG0 = 12'h00;
  localparam logic [11:0] REG_CFG1 = 12'h04;
  localparam logic [11:0] REG_CFG2 = 12'h08;
  localparam logic [11:0] REG_ACTIVE0 = 12'h0C;
  localparam logic [11:0] REG_PART = 12'h18;
  localparam logic [11:0] REG_FRONT = 12'h1C;
  localparam logic [11:0] REG_CNT_OVERFLOW = 12'h20;
  localparam logic [11:0] REG_CNT_DISCARD = 12'h24;
  localparam logic [11:0] REG_CNT_DROP = 12'h28;
  localparam logic [11:0] REG_CNT_DECLARE = 12'h2C;
  localparam logic [11:0] REG_STATUS = 12'h3C;

  localparam int unsigned IRQ_OVERFLOW = 0;
  localparam int unsigned IRQ_DECLARE = 3;
  localparam int unsigned IRQ_BLOCKED = 4;
  localparam int unsigned STATUS_LOCKED = 1;
  localparam int unsigned STATUS_BLOCKED = 2;
  localparam int unsigned STATUS_TRACKING = 5;

  localparam logic [31:0] ID_VALUE = 32'h5A1D_0100;
  localparam logic [31:0] CFG0_RESET = RESET_CFG0;
  localparam logic [31:0] CFG1_RESET = RESET_CFG1;
  localparam logic [31:0] CFG2_RESET = RESET_CFG2;
  localparam logic [31:0] FRONT_RESET = RESET_FRONT;
  localparam int unsigned PART_SIZE_RESET = 128;

  localparam int unsigned SINK_PLACES = 4;
  localparam int unsigned MAX_MISMATCHES = 5;

  function automatic logic [11:0] chan_reg(input int unsigned channel, input logic [11:0] offset);
    return REG_CHAN_BASE + 12'(channel) * REG_CHAN_STRIDE + offset;
  endfunction

  function automatic logic [11:0] symbols_reg(input int unsigned channel);
    return REG_SYMBOLS + 12'(channel) * 12'd8;
  endfunction

  function automatic logic [11:0] applied_reg(input int unsigned channel);
    return REG_APPLIED + 12'(channel) * 12'd8;
  endfunction

  function automatic logic [11:0] seed_reg(input int unsigned channel);
    return REG_SEED + 12'(channel) * 12'd4;
  endfunction

  // Shadow register words to the configuration the channel applies
  function automatic chan_cfg_t decode_cfg(input logic [31:0] cfg0, input logic [31:0] cfg1,
                                           input logic [31:0] cfg2);
    return model_decode_cfg(cfg0, cfg1, cfg2);
  endfunction

  function automatic logic [RATE_W-1:0] rate_code_of(input real symbol_rate_hz);
    return RATE_W'($rtoi($floor(symbol_rate_hz / CLOCK_HZ * RATE_SCALE)));
  endfunction

  function automatic global_cfg_t global_reset();
    return model_reset_global();
  endfunction

  // ==========================================================================
  // Random numbers
  // ==========================================================================
  // Each component owns a stream, so its choices do not depend on the order
  // in which processes run.
  class sal_random;

    longint unsigned state;

    function new(input longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned below(input int unsigned limit);
      return next() % limit;
    endfunction

    function bit chance(input int unsigned percent);
      return below(100) < percent;
    endfunction

    function bit chance_permille(input int unsigned permille);
      return below(1000) < permille;
    endfunction

  endclass

  // ==========================================================================
  // One channel of stimulus and its register set
  // ==========================================================================
  class sal_stim_channel;

    int unsigned channel;
    real symbol_rate_hz;
    int unsigned constellation;
    logic [31:0] samples[$];

    logic [31:0] cfg0;
    logic [31:0] cfg1;
    logic [31:0] cfg2;
    logic [31:0] part;
    logic [31:0] front;

    // Settings from the stimulus header, reset words when it has none
    logic [31:0] case_cfg1;
    logic [31:0] case_cfg2;
    logic [31:0] case_front;

    function new(input int unsigned new_channel);
      channel = new_channel;
      symbol_rate_hz = 0.0;
      constellation = 0;
      case_cfg1 = CFG1_RESET;
      case_cfg2 = CFG2_RESET;
      case_front = FRONT_RESET;
    endfunction

    // Reads one chNN_samples.hex file, returns 0 when it does not exist
    function bit load(input string path);
      int handle;
      string line;
      string key;
      string value;
      logic [31:0] word;

      handle = $fopen(path, "r");
      if (handle == 0) begin
        return 1'b0;
      end
      forever begin
        if ($fgets(line, handle) == 0) begin
          break;
        end
        if (line.len() == 0) begin
          continue;
        end
        if (line[0] == "#") begin
          if ($sscanf(line, "# %s %s", key, value) == 2) begin
            if (key == "symbol_rate_hz") begin
              symbol_rate_hz = value.atoreal();
            end else if (key == "constellation") begin
              constellation = value.atoi();
            end else if (key == "cfg1" || key == "cfg2" || key == "front") begin
              if ($sscanf(value, "%d", word) != 1) begin
                $fatal(1, "FAIL: %s has an unparsed %s line", path, key);
              end
              case (key)
                "cfg1":  case_cfg1 = word;
                "cfg2":  case_cfg2 = word;
                default: case_front = word;
              endcase
            end
          end
        end else if ($sscanf(line, "%h", word) == 1) begin
          samples.push_back(word);
        end
      end
      $fclose(handle);

      if (symbol_rate_hz <= 0.0 || qam_code() < 0 || samples.size() == 0) begin
        $fatal(1, "FAIL: %s has no usable rate, constellation or samples", path);
      end
      set_registers();
      return 1'b1;
    endfunction

    function int qam_code();
      case (constellation)
        16: return int'(QAM16);
        32: return int'(QAM32);
        64: return int'(QAM64);
        128: return int'(QAM128);
        256: return int'(QAM256);
        default: return -1;
      endcase
    endfunction

    // Truncated, because rounding lifts 8 Msym/s above RATE_MAX
    function logic [RATE_W-1:0] rate_code();
      return rate_code_of(symbol_rate_hz);
    endfunction

    function void set_registers();
      cfg0 = CFG0_RESET;
      cfg0[15:0] = rate_code();
      cfg0[18:16] = 3'(qam_code());
      cfg0[21:20] = 2'(LOOP_AUTO);
      cfg0[24] = 1'b1;
      cfg1 = case_cfg1;
      cfg2 = case_cfg2;
      part = {16'(PART_SIZE_RESET), 16'(PART_SIZE_RESET * channel)};
      front = case_front;
    endfunction

    function chan_cfg_t chan_cfg();
      return decode_cfg(cfg0, cfg1, cfg2);
    endfunction

    function chan_static_t chan_static();
      chan_static_t stat;
      stat.part_base = part[SAMPLE_ADDR_W-1:0];
      stat.part_size = part[16+:PART_SIZE_W];
      stat.agc_shift = front[4:0];
      stat.tr_kp = front[12:8];
      stat.tr_ki = front[20:16];
      return stat;
    endfunction

  endclass

  // ==========================================================================
  // Sample source
  // ==========================================================================
  // Every channel is paced at twice its symbol rate by a 32-bit fractional
  // accumulator. Due samples are merged one per cycle in round-robin order,
  // and a presented beat is held until the block accepts it. A test can force
  // the next beat to one channel, taking its sample early if none is due. A
  // channel's samples from its limit on are held back, and a burst makes a
  // number of samples due at once.
  class sal_source;

    sal_stim_channel stim[NUM_CHANNELS];
    longint unsigned phase[NUM_CHANNELS];
    longint unsigned step[NUM_CHANNELS];
    int unsigned due[NUM_CHANNELS];
    int unsigned early[NUM_CHANNELS];
    int unsigned next_sample[NUM_CHANNELS];
    int unsigned limit[NUM_CHANNELS];
    int unsigned taken[NUM_CHANNELS];
    int unsigned pointer;
    bit running;
    int forced;

    bit holding;
    chan_t hold_channel;
    logic [31:0] hold_data;
    longint unsigned accepted_count;

    function new();
      pointer = 0;
      running = 1'b0;
      holding = 1'b0;
      accepted_count = 0;
      forced = -1;
    endfunction

    function void add(input sal_stim_channel channel_stim, input sal_random rng);
      int unsigned c;
      c = channel_stim.channel;
      stim[c] = channel_stim;
      step[c] = longint'(2.0 * channel_stim.symbol_rate_hz / CLOCK_HZ * PACE_SCALE + 0.5);
      phase[c] = longint'(rng.next());

      // Channels of one rate then present their samples in channel order,
      // as a channelizer emitting its channels in turn would
      if ($test$plusargs("pace_in_phase")) begin
        phase[c] = 0;
      end
      due[c] = 0;
      early[c] = 0;
      next_sample[c] = 0;
      limit[c] = '1;
      taken[c] = 0;
    endfunction

    // Paces the channel at twice a new symbol rate from now on
    function void set_rate(input int unsigned channel, input real symbol_rate_hz);
      step[channel] = longint'(2.0 * symbol_rate_hz / CLOCK_HZ * PACE_SCALE + 0.5);
    endfunction

    function void force_next(input int unsigned channel);
      forced = int'(channel);
    endfunction

    function bit remaining(input int unsigned channel);
      return stim[channel] != null && next_sample[channel] < stim[channel].samples.size();
    endfunction

    function bit open(input int unsigned channel);
      return remaining(channel) && next_sample[channel] < limit[channel];
    endfunction

    // Holds the channel's samples from index first on
    function void hold_from(input int unsigned channel, input int unsigned first);
      limit[channel] = first;
    endfunction

    // Lifts the hold and makes the samples up to index last due at once
    function void burst_to(input int unsigned channel, input int unsigned last);
      limit[channel] = '1;
      if (last > next_sample[channel] + due[channel]) begin
        due[channel] = last - next_sample[channel];
      end
    endfunction

    function void start();
      running = 1'b1;
    endfunction

    function void tick();
      if (!running) begin
        return;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stim[c] != null && next_sample[c] + due[c] < stim[c].samples.size()
            && next_sample[c] + due[c] < limit[c]) begin
          phase[c] += step[c];
          if (phase[c] >= PACE_ONE) begin
            phase[c] -= PACE_ONE;
            if (early[c] > 0) begin
              early[c]--;
            end else begin
              due[c]++;
            end
          end
        end
      end
    endfunction

    function bit present(output chan_t channel, output logic [31:0] data);
      int unsigned c;
      if (!holding && forced >= 0 && open(forced)) begin
        c = forced;
        if (due[c] > 0) begin
          due[c]--;
        end else begin
          early[c]++;
        end
        holding = 1'b1;
        hold_channel = chan_t'(c);
        hold_data = stim[c].samples[next_sample[c]];
        next_sample[c]++;
      end
      forced = -1;
      if (!holding) begin
        for (int unsigned offset = 0; offset < NUM_CHANNELS; offset++) begin
          c = (pointer + offset) % NUM_CHANNELS;
          if (due[c] > 0 && open(c)) begin
            due[c]--;
            holding = 1'b1;
            hold_channel = chan_t'(c);
            hold_data = stim[c].samples[next_sample[c]];
            next_sample[c]++;
            pointer = (c + 1) % NUM_CHANNELS;
            break;
          end
        end
      end
      channel = hold_channel;
      data = hold_data;
      return holding;
    endfunction

    function void accepted();
      holding = 1'b0;
      accepted_count++;
      taken[hold_channel]++;
    endfunction

    function bit done();
      if (holding) begin
        return 1'b0;
      end
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (open(c)) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

  endclass

  // ==========================================================================
  // Sink (FEC bank)
  // ==========================================================================
  // Each channel has SINK_PLACES places unless a test sets another count, each
  // free, granted to the block as a credit, or holding a symbol. Symbols are
  // consumed at random times, and a consumer can stall for a while to throttle
  // the credits. A channel's credits can be withheld, and its consumer slowed
  // to a rate per mille or paused.
  //
  // The sink can also reset itself while the block runs. Its places empty,
  // the credits it had not returned are forgotten, and it drives credit_clear
  // for a number of cycles with m_axis_tready low. It then accepts the beat
  // that was valid in the first cycle of the block's credit restart, and only
  // that beat, and grants its free places from the cycle in which the restart
  // is due to fall.
  class sal_sink;

    sal_random rng;
    int unsigned ready_percent;
    int unsigned consume_percent;
    int unsigned stall_permille;
    int unsigned stall_min;
    int unsigned stall_max;
    int unsigned credit_gap_percent;

    int unsigned places[NUM_CHANNELS];
    int unsigned free_places[NUM_CHANNELS];
    int unsigned granted[NUM_CHANNELS];
    int unsigned occupied[NUM_CHANNELS];
    int unsigned stall[NUM_CHANNELS];
    bit withhold[NUM_CHANNELS];
    bit stall_enable[NUM_CHANNELS];
    int unsigned consume_permille[NUM_CHANNELS];
    bit paused[NUM_CHANNELS];
    bit in_restart;
    int unsigned pointer;

    bit offering;
    chan_t offer_channel;

    // Own reset
    int unsigned clear_left;
    bit clear_now;
    bit clear_ahead;
    bit clear_first_ahead;
    bit offer_in_clear;
    bit restart_opening;
    bit restart_seen;
    bit rejoining;
    bit bursting;
    bit grant_ahead;
    bit first_grant;
    bit beat_allowed;
    chan_t beat_allowed_channel;
    bit valid_before;

    longint unsigned beats;
    longint unsigned credits;
    longint unsigned stalls;
    longint unsigned no_credit_run[NUM_CHANNELS];
    longint unsigned no_credit_max;
    longint unsigned resets;
    longint unsigned restart_beats;
    longint unsigned restart_beats_launched;
    longint unsigned cleared_credits;

    function new(input sal_random new_rng);
      rng = new_rng;
      ready_percent = 75;
      consume_percent = 25;
      stall_permille = 0;
      stall_min = 100;
      stall_max = 400;
      credit_gap_percent = 0;
      pointer = 0;
      offering = 1'b0;
      in_restart = 1'b1;
      clear_left = 0;
      clear_now = 1'b0;
      clear_ahead = 1'b0;
      clear_first_ahead = 1'b0;
      offer_in_clear = 1'b0;
      restart_opening = 1'b0;
      restart_seen = 1'b0;
      rejoining = 1'b0;
      bursting = 1'b0;
      grant_ahead = 1'b0;
      first_grant = 1'b0;
      beat_allowed = 1'b0;
      beat_allowed_channel = '0;
      valid_before = 1'b0;
      beats = 0;
      credits = 0;
      stalls = 0;
      no_credit_max = 0;
      resets = 0;
      restart_beats = 0;
      restart_beats_launched = 0;
      cleared_credits = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        places[c] = SINK_PLACES;
        free_places[c] = SINK_PLACES;
        granted[c] = 0;
        occupied[c] = 0;
        stall[c] = 0;
        no_credit_run[c] = 0;
        withhold[c] = 1'b0;
        stall_enable[c] = 1'b1;
        consume_permille[c] = 0;
        paused[c] = 1'b0;
      end
    endfunction

    // While credit_restart is high the block holds no credits, so every place
    // not holding a symbol is free again.
    function void restart(input bit credit_restart);
      in_restart = credit_restart;
      if (credit_restart) begin
        offering = 1'b0;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          granted[c] = 0;
          free_places[c] = places[c] - occupied[c];
        end
      end
    endfunction

    // Returns 0 when the block sent without a credit
    function bit take_beat(input chan_t channel);
      if (granted[channel] == 0) begin
        if (!beat_allowed || channel != beat_allowed_channel) begin
          return 1'b0;
        end
        beat_allowed = 1'b0;
        restart_beats++;
      end else begin
        granted[channel]--;
      end
      occupied[channel]++;
      beats++;
      return 1'b1;
    endfunction

    function void take_credit(input chan_t channel);
      free_places[channel]--;
      granted[channel]++;
      offering = 1'b0;
      credits++;
      if (clear_now) begin
        cleared_credits++;
      end
    endfunction

    // ------------------------------------------------------------------------
    // Own reset
    // ------------------------------------------------------------------------
    // Drives credit_clear for the given number of cycles, starting two cycles
    // after the call. With keep_offer set, a credit is still presented in the
    // first of them, so the block sees a credit returned with the clear.
    function void reset_self(input int unsigned cycles, input bit keep_offer);
      clear_left = cycles;
      offer_in_clear = keep_offer;
    endfunction

    // Called first in every cycle with its credit_clear and m_axis_tvalid. The
    // beat valid in the first cycle of the block's restart, the one after the
    // first clear cycle, is the only one the sink may take without a credit.
    function void start_cycle(input bit clear, input bit valid, input chan_t channel);
      clear_now = clear;
      if (restart_opening) begin
        restart_opening = 1'b0;
        beat_allowed = valid;
        beat_allowed_channel = channel;
        if (valid && !valid_before) begin
          restart_beats_launched++;
        end
      end
      if (clear && clear_first_ahead) begin
        restart_opening = 1'b1;
        restart_seen = 1'b0;
        resets++;
      end
      valid_before = valid;
    endfunction

    // Called after the cycle's beats, credits and restart(), with the block's
    // credit_restart and whether a beat waits on m_axis. Decides credit_clear
    // for the next cycle. The block's restart falls in the cycle after the
    // first one with neither a clear nor a waiting beat, so the first grant is
    // presented in that cycle.
    function void end_cycle(input bit credit_restart, input bit waiting);
      if (clear_now) begin
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          granted[c] = 0;
          occupied[c] = 0;
          free_places[c] = places[c];
          stall[c] = 0;
        end
        offering = 1'b0;
        bursting = 1'b0;
        grant_ahead = 1'b0;
      end else if (rejoining) begin
        restart_seen |= credit_restart;
        if (restart_seen && !waiting) begin
          rejoining = 1'b0;
          beat_allowed = 1'b0;
          in_restart = 1'b0;
          bursting = 1'b1;
          grant_ahead = 1'b1;
        end
      end

      clear_ahead = clear_left > 0;
      if (clear_ahead) begin
        clear_left--;
      end
      clear_first_ahead = clear_ahead && !clear_now;
      if (clear_now && !clear_ahead) begin
        rejoining = 1'b1;
      end
    endfunction

    function bit stall_starts();
      return rng.chance_permille(stall_permille);
    endfunction

    function bit consumes(input int unsigned channel);
      if (consume_permille[channel] > 0) begin
        return rng.chance_permille(consume_permille[channel]);
      end
      return rng.chance(consume_percent);
    endfunction

    function void consume();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        no_credit_run[c] = granted[c] == 0 ? no_credit_run[c] + 1 : 0;
        if (no_credit_run[c] > no_credit_max) begin
          no_credit_max = no_credit_run[c];
        end
        if (paused[c]) begin
          continue;
        end
        if (stall[c] > 0) begin
          stall[c]--;
        end else if (stall_enable[c] && stall_permille > 0 && stall_starts()) begin
          stall[c] = stall_min + rng.below(stall_max - stall_min + 1);
          stalls++;
        end else if (occupied[c] > 0 && consumes(c)) begin
          occupied[c]--;
          free_places[c]++;
        end
      end
    endfunction

    function bit tready();
      return rng.chance(ready_percent);
    endfunction

    // A presented credit is held until it transfers, or until the sink
    // resets. Free places are granted without gaps after a reset of the sink.
    function bit credit(output chan_t channel);
      int unsigned c;
      bit eager;
      first_grant = 1'b0;
      if (rejoining || (clear_ahead && !(clear_first_ahead && offer_in_clear))) begin
        offering = 1'b0;
        channel  = offer_channel;
        return 1'b0;
      end
      eager = bursting || grant_ahead || clear_ahead;
      if (!offering && !in_restart && (eager || !rng.chance(credit_gap_percent))) begin
        for (int unsigned offset = 0; offset < NUM_CHANNELS; offset++) begin
          c = (pointer + offset) % NUM_CHANNELS;
          if (free_places[c] > 0 && !withhold[c]) begin
            offering = 1'b1;
            offer_channel = chan_t'(c);
            pointer = (c + 1) % NUM_CHANNELS;
            break;
          end
        end
        if (!offering) begin
          bursting = 1'b0;
        end
      end
      first_grant = grant_ahead && offering;
      grant_ahead = 1'b0;
      if (clear_ahead) begin
        offer_in_clear = 1'b0;
      end
      channel = offer_channel;
      return offering;
    endfunction

  endclass

  // ==========================================================================
  // Scoreboard
  // ==========================================================================
  typedef struct {
    symbol_t         symbol;
    longint unsigned index;
    longint unsigned cycle;
  } sal_expected_t;

  typedef struct {
    logic [31:0]     data;
    longint unsigned cycle;
  } sal_sample_t;

  typedef struct {
    symbol_t         symbol;
    longint unsigned cycle;
  } sal_beat_t;

  // Each channel's samples feed its model, eagerly or, for a lazy channel,
  // only as far as its received symbols need, so a configuration switch
  // learned later can still be scheduled. A held channel queues its beats
  // until released. A channel that allows drops matches its received stream
  // as a subsequence of its model's stream and counts the symbols skipped.
  // A reset starts a new epoch: the old model's symbols are discarded, except
  // that one beat presented at the reset may still complete.
  class sal_scoreboard;

    string test_name;
    int unsigned seed;
    sal_sink sink;
    sal_chan_model model[NUM_CHANNELS];
    sal_expected_t expected[NUM_CHANNELS][$];
    sal_sample_t pending[NUM_CHANNELS][$];
    sal_beat_t held_beats[NUM_CHANNELS][$];
    longint unsigned produced[NUM_CHANNELS];
    longint unsigned received[NUM_CHANNELS];
    longint unsigned samples[NUM_CHANNELS];
    int dump[NUM_CHANNELS];
    int unsigned mismatches;

    bit lazy[NUM_CHANNELS];
    bit hold[NUM_CHANNELS];
    bit allow_drops[NUM_CHANNELS];
    bit accepting[NUM_CHANNELS];
    int unsigned old_window[NUM_CHANNELS];
    longint unsigned drops[NUM_CHANNELS];
    longint unsigned drop_cycles[NUM_CHANNELS][$];
    longint unsigned discarded[NUM_CHANNELS];
    longint unsigned ignored_samples[NUM_CHANNELS];
    longint unsigned epochs[NUM_CHANNELS];
    longint unsigned epoch_received[NUM_CHANNELS];
    longint unsigned old_beats[NUM_CHANNELS];

    longint unsigned backlog_max[NUM_CHANNELS];
    longint unsigned latency_max[NUM_CHANNELS];
    longint unsigned latency_sum[NUM_CHANNELS];

    // Model results kept for the channels a test inspects
    bit trace_on[NUM_CHANNELS];
    sal_eng_result_t trace[NUM_CHANNELS][$];

    function new(input string new_test_name, input int unsigned new_seed, input sal_sink new_sink);
      test_name = new_test_name;
      seed = new_seed;
      sink = new_sink;
      mismatches = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        dump[c] = 0;
        produced[c] = 0;
        received[c] = 0;
        samples[c] = 0;
        lazy[c] = 1'b0;
        hold[c] = 1'b0;
        allow_drops[c] = 1'b0;
        accepting[c] = 1'b1;
        old_window[c] = 0;
        drops[c] = 0;
        discarded[c] = 0;
        ignored_samples[c] = 0;
        epochs[c] = 0;
        epoch_received[c] = 0;
        old_beats[c] = 0;
        backlog_max[c] = 0;
        latency_max[c] = 0;
        latency_sum[c] = 0;
        trace_on[c] = 1'b0;
      end
    endfunction

    // The model applies the channel's configuration and a full initialization
    // at its symbol 0, as the enable does at the first pick.
    function void add_channel(input sal_stim_channel stim, input global_cfg_t glb);
      int unsigned c;
      c = stim.channel;
      model[c] = new(stim.chan_static(), glb, stim.chan_cfg());
      model[c].apply_cfg(stim.chan_cfg());
      model[c].apply_init(INIT_FULL);
    endfunction

    function void open_dump(input int unsigned channel, input string path);
      dump[channel] = $fopen(path, "w");
      if (dump[channel] == 0) begin
        $fatal(1, "FAIL: cannot write %s", path);
      end
    endfunction

    function void close_dumps();
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (dump[c] != 0) begin
          $fclose(dump[c]);
          dump[c] = 0;
        end
      end
    endfunction

    function void report(input chan_t channel, input longint unsigned index, input string field,
                         input longint expected_value, input longint got_value);
      if (mismatches == 0) begin
        $display("CONTEXT channel %0d backlog %0d symbols, sink holds %0d and granted %0d",
                 channel, expected[channel].size(), sink.occupied[channel], sink.granted[channel]);
      end
      $display("MISMATCH test %s seed %0d channel %0d symbol %0d field %s expected %0d got %0d",
               test_name, seed, channel, index, field, expected_value, got_value);
      mismatches++;
      if (mismatches >= MAX_MISMATCHES) begin
        $fatal(1, "FAIL: %0d mismatches", mismatches);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Model feed
    // ------------------------------------------------------------------------
    function void feed_one(input chan_t channel);
      sal_eng_result_t results[$];
      sal_sample_t sample;
      sal_expected_t entry;
      int i;
      int q;
      sample = pending[channel].pop_front();
      i = int'($signed(sample.data[15:0]));
      q = int'($signed(sample.data[31:16]));
      model[channel].push_sample(i, q, results);
      foreach (results[k]) begin
        if (trace_on[channel]) begin
          trace[channel].push_back(results[k]);
        end
        entry.symbol = results[k].symbol;
        entry.index  = model[channel].symbols - 64'(results.size()) + 64'(k);
        entry.cycle  = sample.cycle;
        expected[channel].push_back(entry);
        produced[channel]++;
      end
      if (64'(expected[channel].size()) > backlog_max[channel]) begin
        backlog_max[channel] = 64'(expected[channel].size());
      end
    endfunction

    function void feed_all(input chan_t channel);
      while (pending[channel].size() != 0) begin
        feed_one(channel);
      end
    endfunction

    // Returns 1 when at least count symbols are expected
    function bit ensure(input chan_t channel, input int unsigned count);
      while (expected[channel].size() < count && pending[channel].size() != 0) begin
        feed_one(channel);
      end
      return expected[channel].size() >= count;
    endfunction

    function void add_sample(input chan_t channel, input logic [31:0] data,
                             input longint unsigned cycle);
      sal_sample_t sample;
      if (model[channel] == null) begin
        $fatal(1, "FAIL: sample accepted for unconfigured channel %0d", channel);
      end
      if (!accepting[channel]) begin
        ignored_samples[channel]++;
        return;
      end
      samples[channel]++;
      sample.data  = data;
      sample.cycle = cycle;
      pending[channel].push_back(sample);
      if (!lazy[channel]) begin
        feed_all(channel);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Matching
    // ------------------------------------------------------------------------
    function void compare(input chan_t channel, input longint unsigned index, input symbol_t want,
                          input symbol_t got);
      if (got.hard_i != want.hard_i) begin
        report(channel, index, "hard_i", longint'(want.hard_i), longint'(got.hard_i));
      end
      if (got.hard_q != want.hard_q) begin
        report(channel, index, "hard_q", longint'(want.hard_q), longint'(got.hard_q));
      end
      if (got.soft_i != want.soft_i) begin
        report(channel, index, "soft_i", longint'(want.soft_i), longint'(got.soft_i));
      end
      if (got.soft_q != want.soft_q) begin
        report(channel, index, "soft_q", longint'(want.soft_q), longint'(got.soft_q));
      end
      if (got.lock != want.lock) begin
        report(channel, index, "lock", longint'(want.lock), longint'(got.lock));
      end
    endfunction

    function void take(input chan_t channel, input longint unsigned cycle);
      sal_expected_t   want;
      longint unsigned latency;
      want = expected[channel].pop_front();
      latency = cycle - want.cycle;
      latency_sum[channel] += latency;
      if (latency > latency_max[channel]) begin
        latency_max[channel] = latency;
      end
    endfunction

    // Position of the first expected symbol equal to got among the first
    // limit entries, or -1
    function int find(input chan_t channel, input symbol_t got, input int unsigned limit);
      for (int unsigned k = 0; k < limit; k++) begin
        if (!ensure(channel, k + 1)) begin
          return -1;
        end
        if (expected[channel][k].symbol == got) begin
          return int'(k);
        end
      end
      return -1;
    endfunction

    function void match(input chan_t channel, input symbol_t got, input longint unsigned cycle);
      int position;
      int unsigned limit;
      bit old;

      old   = old_window[channel] != 0;
      limit = old ? old_window[channel] : 32'hFFFF_FFFF;
      received[channel]++;
      if (old) begin
        old_beats[channel]++;
      end else begin
        epoch_received[channel]++;
      end

      if (!ensure(channel, 1)) begin
        report(channel, model[channel].symbols, "count", longint'(model[channel].symbols),
               longint'(model[channel].symbols + 1));
        return;
      end

      if (!allow_drops[channel]) begin
        compare(channel, expected[channel][0].index, expected[channel][0].symbol, got);
        take(channel, cycle);
        position = 0;
      end else begin
        position = find(channel, got, limit);
        if (position < 0) begin
          report(channel, expected[channel][0].index, "symbol",
                 longint'(expected[channel][0].symbol), longint'(got));
          void'(expected[channel].pop_front());
          position = 0;
        end else begin
          drops[channel] += 64'(position);
          for (int k = 0; k < position; k++) begin
            drop_cycles[channel].push_back(expected[channel][0].cycle);
            void'(expected[channel].pop_front());
          end
          take(channel, cycle);
        end
      end

      // The rest of the old epoch never leaves
      if (old) begin
        for (int unsigned k = unsigned'(position) + 1; k < old_window[channel]; k++) begin
          void'(expected[channel].pop_front());
          discarded[channel]++;
        end
        old_window[channel] = 0;
      end
    endfunction

    function void check_beat(input chan_t channel, input logic [31:0] data, input logic user,
                             input longint unsigned cycle);
      symbol_t   got;
      sal_beat_t beat;

      got = {user, data};
      if (dump[channel] != 0) begin
        $fdisplay(dump[channel], "%08h %0d", data, user);
      end
      if (model[channel] == null) begin
        report(channel, received[channel], "tdest", -1, longint'(channel));
        received[channel]++;
        return;
      end
      if (hold[channel]) begin
        beat.symbol = got;
        beat.cycle  = cycle;
        held_beats[channel].push_back(beat);
        return;
      end
      match(channel, got, cycle);
    endfunction

    // ------------------------------------------------------------------------
    // Control events
    // ------------------------------------------------------------------------
    // Applied in the reset cycle, after its samples and beats. With a beat of
    // the channel presented and not taken, the old epoch's symbols stay
    // expected until that beat completes.
    function void chan_reset(input chan_t channel, input bit beat_presented);
      int unsigned keep;
      if (hold[channel] || held_beats[channel].size() != 0) begin
        $fatal(1, "FAIL: reset of channel %0d while its beats are held", channel);
      end
      feed_all(channel);
      keep = 0;
      if (beat_presented) begin
        keep = old_window[channel] != 0 ? old_window[channel] : expected[channel].size();
      end
      while (expected[channel].size() > keep) begin
        void'(expected[channel].pop_back());
        discarded[channel]++;
      end
      old_window[channel] = keep;
      model[channel].reset();
      epochs[channel]++;
      epoch_received[channel] = 0;
    endfunction

    function void disable_channel(input chan_t channel, input bit beat_presented);
      chan_reset(channel, beat_presented);
      accepting[channel] = 1'b0;
    endfunction

    // Samples are processed from the cycle after the enable's completion
    function void enable_channel(input chan_t channel, input chan_cfg_t cfg);
      accepting[channel] = 1'b1;
      model[channel].reset();
      model[channel].apply_cfg(cfg);
      epoch_received[channel] = 0;
    endfunction

    function void schedule_cfg(input chan_t channel, input chan_cfg_t cfg,
                               input longint unsigned index);
      if (index < model[channel].symbols) begin
        $fatal(1, "FAIL: channel %0d switch at symbol %0d, model already at %0d", channel, index,
               model[channel].symbols);
      end
      model[channel].schedule_cfg(cfg, index);
    endfunction

    function void release_beats(input chan_t channel);
      sal_beat_t beat;
      hold[channel] = 1'b0;
      while (held_beats[channel].size() != 0) begin
        beat = held_beats[channel].pop_front();
        match(channel, beat.symbol, beat.cycle);
      end
    endfunction

    // ------------------------------------------------------------------------
    // End of run
    // ------------------------------------------------------------------------
    function longint unsigned outstanding();
      longint unsigned total;
      total = 0;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        total += 64'(expected[c].size());
      end
      return total;
    endfunction

    // Returns the number of drops of a symbol completed outside every window
    // [first, last] of acceptance cycles of its last sample
    function longint unsigned drops_outside(input chan_t channel, input longint unsigned first[$],
                                            input longint unsigned last[$]);
      longint unsigned outside;
      bit in_window;
      outside = 0;
      foreach (drop_cycles[channel][k]) begin
        in_window = 1'b0;
        foreach (first[w]) begin
          if (drop_cycles[channel][k] >= first[w] && drop_cycles[channel][k] <= last[w]) begin
            in_window = 1'b1;
          end
        end
        if (!in_window) begin
          if (outside == 0) begin
            $display("channel %0d dropped the symbol completed by the sample of cycle %0d",
                     channel, drop_cycles[channel][k]);
          end
          outside++;
        end
      end
      return outside;
    endfunction

    // Every symbol the model still expects was lost, which is a drop where
    // drops are allowed
    function void final_check();
      longint unsigned missing;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (model[c] == null) begin
          continue;
        end
        if (hold[c]) begin
          release_beats(chan_t'(c));
        end
        feed_all(chan_t'(c));
        if (old_window[c] != 0) begin
          report(chan_t'(c), expected[c][0].index, "old_beat", 1, 0);
          for (int unsigned k = 0; k < old_window[c]; k++) begin
            void'(expected[c].pop_front());
          end
          old_window[c] = 0;
        end
        missing = 64'(expected[c].size());
        if (allow_drops[c]) begin
          drops[c] += missing;
          foreach (expected[c][k]) begin
            drop_cycles[c].push_back(expected[c][k].cycle);
          end
          expected[c].delete();
        end else if (missing != 0) begin
          report(chan_t'(c), received[c], "count", longint'(received[c] + missing),
                 longint'(received[c]));
        end
      end
      if (mismatches != 0) begin
        $fatal(1, "FAIL: %0d mismatches", mismatches);
      end
    endfunction

  endclass

endpackage
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
