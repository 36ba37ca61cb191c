// ============================================================================
// tb_sal_freq_search.sv: frequency search unit against the search model
// ============================================================================

module tb_sal_freq_search;

  import sal_pkg::*;
  import sal_model_pkg::*;

  // Pacing of the carrier: one capture word per three cycles, a pick of one
  // channel at most every 33 cycles, one capture per 1,024 symbols
  localparam int unsigned BEAT_CYCLES = 3;
  localparam longint unsigned TURNAROUND = 33;
  localparam longint unsigned REQUEST_SPACING = 64'(SEARCH_SYMBOLS) * TURNAROUND;
  localparam longint unsigned ADVANCE_AFTER_BEAT = 6;

  // Bounds of the algorithm specification, section 4.7.7
  localparam longint unsigned SERVICE_MAX = 64'(SEARCH_CYCLES_MAX);
  localparam longint unsigned QUEUE_WAIT_MAX = 64'(NUM_CHANNELS + 1) * SERVICE_MAX;
  localparam longint unsigned SEED_PATH_CYCLES = 60;
  localparam longint unsigned SEED_DEADLINE = 64'(SEED_LATENCY) * TURNAROUND - SEED_PATH_CYCLES;

  // The push into the queue is not part of the service time. An advance of
  // the epoch within STALE_GRACE cycles of a write may still see it.
  localparam longint unsigned QUEUE_PATH_CYCLES = 4;
  localparam longint unsigned STALE_GRACE = 2;

  localparam int unsigned RANDOM_REQUESTS = 240;
  localparam int unsigned REAL_TONES = 32;
  localparam int unsigned MASKED_TONES = 16;
  localparam int unsigned BURSTS = 2;
  localparam int unsigned WAIT_CASES = 4;
  localparam int unsigned SERVICE_CASES = 8;
  localparam longint unsigned SERVICE_DELAY[SERVICE_CASES] = '{2, 12, 40, 70, 150, 400, 800, 1000};
  localparam int unsigned WATCHDOG_CYCLES = 2_500_000;
  localparam int unsigned MAX_ERRORS = 10;
  localparam real PI = 3.14159265358979323846;

  localparam int unsigned POINTS = SEARCH_N;
  localparam int unsigned WORDS = CAPTURE_WORDS;
  localparam int unsigned PER_WORD = CAPTURE_PER_WORD;
  localparam int ENTRY_MAX = 127;
  localparam int ENTRY_MIN = -128;

  logic                           clk;
  logic                           rst_n;
  capture_wr_t                    capture_wr;
  epoch_t      [NUM_CHANNELS-1:0] search_epoch;
  seed_entry_t [NUM_CHANNELS-1:0] seed_table;
  logic        [NUM_CHANNELS-1:0] seed_written;

  sal_freq_search #(
      .capture_wr_t(capture_wr_t),
      .seed_entry_t(seed_entry_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .capture_wr  (capture_wr),
      .search_epoch(search_epoch),
      .seed_table  (seed_table),
      .seed_written(seed_written)
  );

  // ==========================================================================
  // Clock, watchdog and reset
  // ==========================================================================
  `include "sal_unit_clock.svh"

  // The stimulus keeps the interface contract, which is checked here.
  valid_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
                   capture_wr.valid |=> !capture_wr.valid ##1 !capture_wr.valid);

  // ==========================================================================
  // Requests and channel state
  // ==========================================================================
  typedef struct {
    int unsigned     id;
    chan_t           channel;
    epoch_t          epoch;
    bin_t            bin;
    longint unsigned power;
    int unsigned     ties;
    longint unsigned queued;
    bit              stale;
    longint unsigned stale_at;
    int unsigned     ahead;
    string           kind;
  } request_t;

  typedef struct {
    string           name;
    int unsigned     requests;
    int unsigned     written;
    int unsigned     stale;
    longint unsigned worst;
  } case_stat_t;

  int unsigned     seed;
  int unsigned     errors;
  bit              checking;

  request_t        open             [           $];
  int unsigned     request_count;
  epoch_t          epoch            [NUM_CHANNELS];
  longint unsigned advanced_at      [NUM_CHANNELS];
  longint unsigned beat_at          [NUM_CHANNELS];
  longint unsigned capture_ok_at    [NUM_CHANNELS];
  longint unsigned last_queued      [NUM_CHANNELS];
  bit              spaced           [NUM_CHANNELS];
  seed_entry_t     table_seen       [NUM_CHANNELS];
  search_capture_t image            [NUM_CHANNELS];
  longint unsigned next_beat;
  int unsigned     last_id;
  longint unsigned last_at;

  // Statistics
  case_stat_t      stats            [string];
  longint unsigned write_at         [int unsigned];
  longint unsigned worst_latency;
  string           worst_kind;
  longint unsigned worst_alone;
  int unsigned     stale_waiting;
  int unsigned     stale_in_service;
  int unsigned     stale_capturing;
  int unsigned     grace_writes;
  int unsigned     tie_requests;
  int unsigned     equal_rewrites;
  int unsigned     bins_hit         [      POINTS];
  longint unsigned burst_worst;
  longint unsigned burst_gap;

  function automatic void error(input string message);
    errors++;
    $display("ERROR: seed %0d cycle %0d: %s", seed, cycle, message);
    if (errors >= MAX_ERRORS) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
  endfunction

  function automatic string show_request(input request_t r);
    return $sformatf(
        "request %0d (%s) channel %0d epoch %0d queued at %0d",
        r.id,
        r.kind,
        int'(r.channel),
        int'(r.epoch),
        r.queued
    );
  endfunction

  function automatic string show_entry(input seed_entry_t entry);
    return $sformatf("{valid %0d epoch %0d bin %0d}", int'(entry.valid), int'(entry.epoch),
                     int'(entry.bin));
  endfunction

  function automatic void count(input string kind, input int unsigned requests,
                                input int unsigned written, input int unsigned stale,
                                input longint unsigned latency);
    if (!stats.exists(kind)) begin
      stats[kind] = '{name: kind, requests: 0, written: 0, stale: 0, worst: 0};
    end
    stats[kind].requests += requests;
    stats[kind].written += written;
    stats[kind].stale += stale;
    if (latency > stats[kind].worst) begin
      stats[kind].worst = latency;
    end
  endfunction

  function automatic longint unsigned request_bound(input request_t r);
    return 64'(r.ahead + 1) * SERVICE_MAX + QUEUE_PATH_CYCLES;
  endfunction

  function automatic bit channel_pending(input chan_t c);
    foreach (open[k]) begin
      if (open[k].channel == c && !open[k].stale) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int unsigned current_open();
    int unsigned total;
    total = 0;
    foreach (open[k]) begin
      if (!open[k].stale) begin
        total++;
      end
    end
    return total;
  endfunction

  // ==========================================================================
  // Seed table checks, once per cycle
  // ==========================================================================
  function automatic void table_write(input chan_t c, input seed_entry_t entry);
    int              match;
    longint unsigned latency;
    request_t        r;

    match = -1;
    foreach (open[k]) begin
      if (match < 0 && open[k].channel == c && open[k].epoch == entry.epoch) begin
        match = k;
      end
    end
    if (match < 0) begin
      error($sformatf(
            "channel %0d written from %s to %s without a current request",
            int'(c),
            show_entry(
                table_seen[c]
            ),
            show_entry(
                entry
            )
            ));
      return;
    end
    r = open[match];
    if (64'(cycle) < r.queued) begin
      error($sformatf("%s written before its last word", show_request(r)));
      open.delete(match);
      return;
    end
    latency = 64'(cycle) - r.queued;

    if (r.stale) begin
      if (64'(cycle) > r.stale_at + STALE_GRACE) begin
        error($sformatf(
              "%s, stale since cycle %0d, wrote the table: %s",
              show_request(
                  r
              ),
              r.stale_at,
              show_entry(
                  entry
              )
              ));
        open.delete(match);
        return;
      end
      grace_writes++;
    end

    if (entry.valid !== 1'b1 || entry.bin !== r.bin) begin
      error($sformatf(
            "%s: expected bin %0d (power %0d, %0d tied), got %s",
            show_request(
                r
            ),
            int'(r.bin),
            r.power,
            r.ties,
            show_entry(
                entry
            )
            ));
    end

    for (int k = 0; k < match; k++) begin
      if (!open[k].stale) begin
        error($sformatf("%s written before %s", show_request(r), show_request(open[k])));
      end
    end

    if (latency > request_bound(r)) begin
      error($sformatf(
            "%s written after %0d cycles with %0d requests ahead, bound %0d",
            show_request(
                r
            ),
            latency,
            r.ahead,
            request_bound(
                r
            )
            ));
    end
    if (latency > SEED_DEADLINE) begin
      error(
          $sformatf(
          "%s written after %0d cycles, seed deadline %0d", show_request(r), latency, SEED_DEADLINE
          ));
    end
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_kind = r.kind;
    end
    if (r.ahead == 0 && latency > worst_alone) begin
      worst_alone = latency;
    end
    write_at[r.id] = 64'(cycle);
    bins_hit[int'(8'(r.bin))]++;
    count(r.kind, 0, 1, 0, latency);
    open.delete(match);
  endfunction

  // Every strobe is one write and answers one request. An entry that
  // changes without its strobe is still matched to a request, so that the
  // missing strobe is reported once.
  function automatic void check_table();
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if ($isunknown(seed_table[c]) || $isunknown(seed_written[c])) begin
        error($sformatf(
              "channel %0d table entry %s, write strobe %b unknown",
              c,
              show_entry(
                  seed_table[c]
              ),
              seed_written[c]
              ));
      end else if (seed_written[c]) begin
        if (seed_table[c] == table_seen[c]) begin
          equal_rewrites++;
        end
        table_write(chan_t'(c), seed_table[c]);
      end else if (seed_table[c] != table_seen[c]) begin
        error($sformatf(
              "channel %0d table changed from %s to %s without a write strobe",
              c,
              show_entry(
                  table_seen[c]
              ),
              show_entry(
                  seed_table[c]
              )
              ));
        table_write(chan_t'(c), seed_table[c]);
      end
      table_seen[c] = seed_table[c];
    end
  endfunction

  // A current request past its bound is reported once. A stale one is
  // forgotten once the engine must have dropped it, so any later write of
  // it counts as a write without a request.
  function automatic void check_deadlines();
    for (int k = open.size() - 1; k >= 0; k--) begin
      if (!open[k].stale && 64'(cycle) > open[k].queued + request_bound(open[k])) begin
        error($sformatf(
              "%s not written within %0d cycles (%0d requests ahead)",
              show_request(
                  open[k]
              ),
              request_bound(
                  open[k]
              ),
              open[k].ahead
              ));
        open.delete(k);
      end else if (open[k].stale && 64'(cycle) > open[k].queued + QUEUE_WAIT_MAX + QUEUE_PATH_CYCLES
                   && 64'(cycle) > open[k].stale_at + STALE_GRACE) begin
        open.delete(k);
      end
    end
  endfunction

  always @(negedge clk) begin
    if (checking) begin
      check_table();
      check_deadlines();
    end
  end

  // ==========================================================================
  // Stimulus primitives, each starting and ending at a falling edge
  // ==========================================================================
  function automatic capture_wr_t idle_beat();
    capture_wr_t beat;
    beat = capture_wr_t'({$urandom, $urandom, $urandom});
    beat.valid = 1'b0;
    return beat;
  endfunction

  task automatic step();
    @(negedge clk);
    capture_wr = idle_beat();
  endtask

  task automatic idle(input longint unsigned cycles);
    for (longint unsigned k = 0; k < cycles; k++) begin
      step();
    end
  endtask

  task automatic wait_until(input longint unsigned at);
    while (64'(cycle) < at) begin
      step();
    end
  endtask

  // Every capture follows an initialization, which advances the epoch and
  // leaves any request of the channel stale.
  task automatic advance(input chan_t c);
    wait_until(advanced_at[c] + TURNAROUND);
    wait_until(beat_at[c] + ADVANCE_AFTER_BEAT);
    epoch[c] = epoch[c] + 1'b1;
    search_epoch[c] = epoch[c];
    advanced_at[c] = 64'(cycle);
    capture_ok_at[c] = 64'(cycle) + TURNAROUND;
    foreach (open[k]) begin
      if (open[k].channel == c && !open[k].stale) begin
        open[k].stale = 1'b1;
        open[k].stale_at = 64'(cycle) + 1;
        spaced[c] = 1'b1;
        if (current_ahead(k)) begin
          stale_waiting++;
        end else begin
          stale_in_service++;
        end
        count(open[k].kind, 0, 0, 1, 0);
      end
    end
  endtask

  function automatic bit current_ahead(input int index);
    for (int k = 0; k < index; k++) begin
      if (!open[k].stale) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic register_request(input chan_t c, input string kind);
    request_t r;
    search_power_t power;
    r.id = request_count++;
    r.channel = c;
    r.epoch = epoch[c];
    r.bin = sal_search_model::peak(image[c], r.power);
    sal_search_model::spectrum(image[c], power);
    r.ties = 0;
    for (int b = 0; b < POINTS; b++) begin
      if (power[b] == r.power) begin
        r.ties++;
      end
    end
    if (r.ties > 1) begin
      tie_requests++;
    end
    r.queued = 64'(cycle) + 1;
    r.stale = 1'b0;
    r.stale_at = 0;
    r.ahead = open.size();
    r.kind = kind;
    open.push_back(r);
    last_id = r.id;
    last_at = r.queued;
    last_queued[c] = r.queued;
    spaced[c] = 1'b0;
    count(kind, 1, 0, 0, 0);
  endtask

  // One capture word, taking the first free beat
  task automatic beat(input chan_t c, input int unsigned word, input string kind);
    capture_wr_t wr;
    bit          last;
    last = word == WORDS - 1;
    wait_until(next_beat);
    wait_until(capture_ok_at[c]);
    if (last && spaced[c]) begin
      wait_until(last_queued[c] + REQUEST_SPACING);
    end
    wait_until(next_beat);

    wr = idle_beat();
    wr.valid = 1'b1;
    wr.channel = c;
    wr.epoch = epoch[c];
    wr.word = CAPTURE_WORD_IDX_W'(word);
    wr.last = last;
    for (int unsigned j = 0; j < PER_WORD; j++) begin
      wr.data[j] = image[c][PER_WORD*word+j];
    end
    capture_wr = wr;
    if (last) begin
      register_request(c, kind);
    end
    beat_at[c] = 64'(cycle) + 1;
    next_beat  = 64'(cycle) + 64'(BEAT_CYCLES);
    step();
  endtask

  task automatic wait_channel(input chan_t c);
    while (channel_pending(
        c
    )) begin
      step();
    end
  endtask

  // A whole capture of one channel, words in order, after an initialization
  task automatic capture(input chan_t c, input search_capture_t entries, input string kind);
    wait_channel(c);
    advance(c);
    image[c] = entries;
    for (int unsigned word = 0; word < WORDS; word++) begin
      beat(c, word, kind);
    end
  endtask

  // Every current request written and the engine idle
  task automatic drain();
    while (current_open() != 0) begin
      step();
    end
    idle(SERVICE_MAX + QUEUE_PATH_CYCLES);
    for (int k = open.size() - 1; k >= 0; k--) begin
      if (64'(cycle) > open[k].stale_at + STALE_GRACE) begin
        open.delete(k);
      end
    end
  endtask

  // ==========================================================================
  // Capture contents
  // ==========================================================================
  function automatic capture_entry_t make_entry(input int value_i, input int value_q);
    capture_entry_t e;
    e.i = 8'(value_i < ENTRY_MIN ? ENTRY_MIN : value_i > ENTRY_MAX ? ENTRY_MAX : value_i);
    e.q = 8'(value_q < ENTRY_MIN ? ENTRY_MIN : value_q > ENTRY_MAX ? ENTRY_MAX : value_q);
    return e;
  endfunction

  function automatic int round_real(input real value);
    return int'($floor(value + 0.5));
  endfunction

  function automatic int random_int(input int low, input int high);
    return low + int'($urandom_range(32'(high - low)));
  endfunction

  // x[n] = A exp(j (2 pi b n / N + phase)), or its real part
  function automatic search_capture_t tone(input int bin, input real amplitude, input real phase,
                                           input bit complex_tone);
    search_capture_t entries;
    real angle;
    for (int n = 0; n < POINTS; n++) begin
      angle = 2.0 * PI * real'(bin) * real'(n) / real'(POINTS) + phase;
      entries[n] = make_entry(
          round_real(
              amplitude * $cos(angle)
          ),
          complex_tone ? round_real(
              amplitude * $sin(angle)) : 0
      );
    end
    return entries;
  endfunction

  function automatic search_capture_t random_capture(output string style);
    search_capture_t entries;
    int unsigned     pick;
    int              spread;
    int              bin;
    real             amplitude;
    real             phase;
    pick = $urandom_range(4);
    case (pick)
      0: begin
        style = "uniform";
        for (int n = 0; n < POINTS; n++) begin
          entries[n] =
              make_entry(random_int(ENTRY_MIN, ENTRY_MAX), random_int(ENTRY_MIN, ENTRY_MAX));
        end
      end
      1: begin
        style  = "small";
        spread = random_int(1, 6);
        for (int n = 0; n < POINTS; n++) begin
          entries[n] = make_entry(random_int(-spread, spread), random_int(-spread, spread));
        end
      end
      2: begin
        style = "sparse";
        for (int n = 0; n < POINTS; n++) begin
          entries[n] = $urandom_range(9) == 0 ?
              make_entry(random_int(ENTRY_MIN, ENTRY_MAX), random_int(ENTRY_MIN, ENTRY_MAX)) : '0;
        end
      end
      default: begin
        style = "noisy tone";
        bin = random_int(-128, 127);
        amplitude = real'(random_int(8, 100));
        phase = 2.0 * PI * real'($urandom_range(999)) / 1000.0;
        spread = random_int(0, 40);
        entries = tone(bin, amplitude, phase, $urandom_range(3) != 0);
        for (int n = 0; n < POINTS; n++) begin
          entries[n] = make_entry(
              int'(entries[n].i) + random_int(
                  -spread, spread
              ),
              int'(entries[n].q) + random_int(
                  -spread, spread)
          );
        end
      end
    endcase
    return entries;
  endfunction

  function automatic search_capture_t any_capture();
    string style;
    any_capture = random_capture(style);
    if (style.len() == 0) begin
      $fatal(1, "FAIL: capture without a style");
    end
  endfunction

  function automatic search_capture_t constant_capture(input int value_i, input int value_q);
    search_capture_t entries;
    for (int n = 0; n < POINTS; n++) begin
      entries[n] = make_entry(value_i, value_q);
    end
    return entries;
  endfunction

  // ==========================================================================
  // Case (a): random captures, interleaved over random channels
  // ==========================================================================
  task automatic random_traffic(input int unsigned requests);
    bit              busy     [NUM_CHANNELS];
    int unsigned     cursor   [NUM_CHANNELS];
    search_capture_t pending  [NUM_CHANNELS];
    string           style    [NUM_CHANNELS];
    int unsigned     started;
    int unsigned     finished;
    int unsigned     ready    [           $];
    chan_t           c;

    started  = 0;
    finished = 0;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      busy[k] = 1'b0;
    end
    while (finished < requests) begin
      // New capture, now and then on a channel whose request is still open
      if (started < requests && $urandom_range(99) < 20) begin
        c = chan_t'($urandom_range(NUM_CHANNELS - 1));
        if (!busy[c] && 64'(cycle) >= advanced_at[c] + TURNAROUND && (!channel_pending(
                c
            ) || $urandom_range(
                1999
            ) == 0)) begin
          advance(c);
          pending[c] = random_capture(style[c]);
          image[c] = pending[c];
          busy[c] = 1'b1;
          cursor[c] = 0;
          started++;
        end
      end

      // Initialization in the middle of a capture, which restarts it
      if ($urandom_range(9999) < 2) begin
        c = chan_t'($urandom_range(NUM_CHANNELS - 1));
        if (busy[c] && cursor[c] > 0 && 64'(cycle) >= advanced_at[c] + TURNAROUND) begin
          advance(c);
          stale_capturing++;
          if ($urandom_range(1) == 0) begin
            pending[c] = random_capture(style[c]);
          end
          image[c]  = pending[c];
          cursor[c] = 0;
        end
      end

      // Initialization of an idle channel
      if ($urandom_range(9999) < 1) begin
        c = chan_t'($urandom_range(NUM_CHANNELS - 1));
        if (!busy[c] && 64'(cycle) >= advanced_at[c] + TURNAROUND) begin
          advance(c);
        end
      end

      ready.delete();
      for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
        if (busy[k] && 64'(cycle) >= capture_ok_at[k]
            && (cursor[k] < WORDS - 1 || !spaced[k]
                || 64'(cycle) >= last_queued[k] + REQUEST_SPACING)) begin
          ready.push_back(k);
        end
      end
      if (ready.size() == 0 || 64'(cycle) < next_beat || $urandom_range(99) < 15) begin
        step();
        continue;
      end
      c = chan_t'(ready[$urandom_range(ready.size()-1)]);
      beat(c, cursor[c], {"random ", style[c]});
      cursor[c]++;
      if (cursor[c] == WORDS) begin
        busy[c] = 1'b0;
        finished++;
      end
    end
    drain();
  endtask

  // ==========================================================================
  // Case (b): a tone in every bin, and real tones
  // ==========================================================================
  task automatic tone_sweep();
    search_capture_t entries;
    longint unsigned power;
    bin_t            found;
    real             amplitude;
    real             phase;
    int              bin;
    int unsigned     channel;
    int unsigned     order     [$];

    for (int b = 0; b < int'(POINTS); b++) begin
      order.push_back(b);
    end
    order.shuffle();
    channel = 0;
    foreach (order[k]) begin
      bin = int'(order[k]) - int'(POINTS / 2);
      amplitude = real'(random_int(90, 110));
      phase = (k % 2 == 0) ? 0.0 : 2.0 * PI * real'($urandom_range(999)) / 1000.0;
      entries = tone(bin, amplitude, phase, 1'b1);
      found = sal_search_model::peak(entries, power);
      if (int'(found) != bin) begin
        error($sformatf(
              "model: tone at bin %0d peaks at bin %0d, power %0d", bin, int'(found), power));
      end
      capture(chan_t'(channel), entries, "tone");
      channel = (channel + 1) % NUM_CHANNELS;
    end

    for (int k = 0; k < int'(REAL_TONES); k++) begin
      bin = random_int(-128, 127);
      entries = tone(bin, real'(random_int(90, 110)),
                     2.0 * PI * real'($urandom_range(999)) / 1000.0, 1'b0);
      capture(chan_t'(channel), entries, "real tone");
      channel = (channel + 1) % NUM_CHANNELS;
    end
    drain();
  endtask

  // ==========================================================================
  // Case (c): full-scale captures
  // ==========================================================================
  task automatic full_scale();
    search_capture_t entries;
    int unsigned     channel;
    channel = $urandom_range(NUM_CHANNELS - 1);

    capture(chan_t'(channel), constant_capture(ENTRY_MAX, ENTRY_MAX), "full scale");
    capture(chan_t'(channel + 1), constant_capture(ENTRY_MIN, ENTRY_MIN), "full scale");
    capture(chan_t'(channel + 2), constant_capture(ENTRY_MAX, ENTRY_MIN), "full scale");
    capture(chan_t'(channel + 3), constant_capture(ENTRY_MIN, ENTRY_MAX), "full scale");

    // Alternating signs, bin -128
    for (int n = 0; n < POINTS; n++) begin
      entries[n] = n % 2 == 0 ? make_entry(ENTRY_MAX, ENTRY_MAX) : make_entry(ENTRY_MIN, ENTRY_MIN);
    end
    capture(chan_t'(channel + 4), entries, "full scale");
    for (int n = 0; n < POINTS; n++) begin
      entries[n] = n % 2 == 0 ? make_entry(ENTRY_MIN, ENTRY_MAX) : make_entry(ENTRY_MAX, ENTRY_MIN);
    end
    capture(chan_t'(channel + 5), entries, "full scale");

    // Quarter-rate rotation and a square wave
    for (int n = 0; n < POINTS; n++) begin
      case (n % 4)
        0: entries[n] = make_entry(ENTRY_MAX, ENTRY_MIN);
        1: entries[n] = make_entry(ENTRY_MAX, ENTRY_MAX);
        2: entries[n] = make_entry(ENTRY_MIN, ENTRY_MAX);
        default: entries[n] = make_entry(ENTRY_MIN, ENTRY_MIN);
      endcase
    end
    capture(chan_t'(channel + 6), entries, "full scale");
    for (int n = 0; n < POINTS; n++) begin
      entries[n] = n < int'(POINTS / 2) ? make_entry(ENTRY_MAX, ENTRY_MIN) :
          make_entry(ENTRY_MIN, ENTRY_MAX);
    end
    capture(chan_t'(channel + 7), entries, "full scale");

    // Full-scale tone, clipped
    capture(chan_t'(channel + 8), tone(random_int(-128, 127), 160.0, 0.3, 1'b1), "full scale");

    // Random extremes per component
    for (int k = 0; k < 6; k++) begin
      for (int n = 0; n < POINTS; n++) begin
        entries[n] = make_entry(
            $urandom_range(
                1
            ) == 0 ? ENTRY_MIN : ENTRY_MAX,
            $urandom_range(
                1) == 0 ? ENTRY_MIN : ENTRY_MAX
        );
      end
      capture(chan_t'(channel + 9 + k), entries, "full scale");
    end
    drain();
  endtask

  // ==========================================================================
  // Ties: equal powers, where the smaller signed bin must win
  // ==========================================================================
  task automatic ties();
    search_capture_t entries;
    search_capture_t masked;
    longint unsigned power;
    bin_t            found;
    int              bin;
    int unsigned     channel;
    int unsigned     tied_before;

    tied_before = tie_requests;
    channel = $urandom_range(NUM_CHANNELS - 1);

    // Every bin equal: all zero, and an impulse at n = 0
    capture(chan_t'(channel), constant_capture(0, 0), "tie");
    entries = constant_capture(0, 0);
    entries[0] = make_entry(random_int(ENTRY_MIN, ENTRY_MAX), random_int(ENTRY_MIN, ENTRY_MAX));
    capture(chan_t'(channel + 1), entries, "tie");
    entries[0] = make_entry(ENTRY_MIN, ENTRY_MIN);
    capture(chan_t'(channel + 2), entries, "tie");

    // A tone on even n only: bins b and b - 128 tie exactly, and b - 128
    // sits after b in the last stage, so neither a first-found nor an
    // unsigned comparison gives the smaller signed bin.
    for (int k = 0; k < int'(MASKED_TONES); k++) begin
      bin = k == 0 ? 0 : k == 1 ? 127 : random_int(0, 127);
      entries = tone(bin, real'(random_int(60, 120)),
                     2.0 * PI * real'($urandom_range(999)) / 1000.0, 1'b1);
      masked = constant_capture(0, 0);
      for (int n = 0; n < POINTS; n += 2) begin
        masked[n] = entries[n];
      end
      found = sal_search_model::peak(masked, power);
      if (int'(found) != bin - 128) begin
        error($sformatf(
              "model: masked tone at bin %0d peaks at bin %0d, power %0d", bin, int'(found), power
              ));
      end
      capture(chan_t'(channel + 3 + k), masked, "tie");
    end

    // Every fourth n: four bins tie
    for (int k = 0; k < 4; k++) begin
      entries = tone(random_int(0, 63), 100.0, 0.0, 1'b1);
      masked  = constant_capture(0, 0);
      for (int n = 0; n < POINTS; n += 4) begin
        masked[n] = entries[n];
      end
      capture(chan_t'(channel + 7 + k), masked, "tie");
    end
    drain();
    if (tie_requests - tied_before < 3 + MASKED_TONES + 4) begin
      error($sformatf("tie case made only %0d ties", tie_requests - tied_before));
    end
  endtask

  // ==========================================================================
  // Case (d): requests made stale while waiting and in service
  // ==========================================================================
  task automatic stale_requests();
    chan_t           first;
    chan_t           victim;
    chan_t           behind;
    chan_t           reissue[           $];
    bit              whole  [NUM_CHANNELS];
    longint unsigned at;

    // Waiting: the victim queues behind a request in service and one more
    // queues behind it. The last case advances the victim twice.
    for (int unsigned k = 0; k < WAIT_CASES; k++) begin
      drain();
      first  = chan_t'(12 + k);
      victim = chan_t'(8 + k);
      behind = chan_t'(12 + (k + 1) % WAIT_CASES);
      capture(first, any_capture(), "stale case, ahead");
      capture(victim, any_capture(), "stale case, victim");
      at = last_at;
      capture(behind, any_capture(), "stale case, behind");
      wait_until(at + 64'($urandom_range(300, 1)));
      advance(victim);
      if (k == WAIT_CASES - 1) begin
        advance(victim);
      end
      reissue.push_back(victim);
      whole[victim] = 1'b1;
    end

    // In service: the new capture's words follow the advance after one
    // turnaround, so a capture read that went on after the advance would
    // meet them in the RAM.
    for (int unsigned k = 0; k < SERVICE_CASES; k++) begin
      drain();
      victim = chan_t'(k);
      capture(victim, any_capture(), "stale case, in service");
      wait_until(last_at + SERVICE_DELAY[k]);
      advance(victim);
      image[victim] = any_capture();
      for (int unsigned word = 0; word < WORDS - 1; word++) begin
        beat(victim, word, "stale case, renewed");
      end
      reissue.push_back(victim);
      whole[victim] = 1'b0;
    end
    drain();

    // New captures of the victims, one capture spacing after their stale
    // requests
    foreach (reissue[k]) begin
      victim = reissue[k];
      if (whole[victim]) begin
        image[victim] = any_capture();
        for (int unsigned word = 0; word < WORDS; word++) begin
          beat(victim, word, "stale case, renewed");
        end
      end else begin
        beat(victim, WORDS - 1, "stale case, renewed");
      end
    end
    drain();
  endtask

  // ==========================================================================
  // Case (e): sixteen requests behind one in service
  // ==========================================================================
  // The channel in service is initialized, so its result is discarded, and
  // all sixteen channels then end captures on consecutive beats. The second
  // variant leaves the request in service current and queues the fifteen
  // other channels.
  task automatic burst(input bit all_channels);
    chan_t           first;
    int unsigned     order   [$];
    int unsigned     ids     [$];
    longint unsigned queued  [$];
    longint unsigned latency;
    longint unsigned worst;

    drain();
    first = chan_t'($urandom_range(NUM_CHANNELS - 1));
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (chan_t'(c) != first) begin
        order.push_back(c);
      end
    end
    order.shuffle();

    foreach (order[k]) begin
      advance(chan_t'(order[k]));
    end
    foreach (order[k]) begin
      image[order[k]] = any_capture();
      for (int unsigned word = 0; word < WORDS - 1; word++) begin
        beat(chan_t'(order[k]), word, "burst");
      end
    end

    capture(first, any_capture(), "burst, in service");
    if (all_channels) begin
      wait_until(last_at + 64'($urandom_range(300, 100)));
      advance(first);
      image[first] = any_capture();
      for (int unsigned word = 0; word < WORDS - 1; word++) begin
        beat(first, word, "burst");
      end
      // The spacing of one capture per 1,024 symbols is waived here, so the
      // burst can hold every channel behind the request in service.
      spaced[first] = 1'b0;
      order.push_back(int'(first));
      order.shuffle();
    end

    // The last words on consecutive beats
    foreach (order[k]) begin
      beat(chan_t'(order[k]), WORDS - 1, "burst");
      ids.push_back(last_id);
      queued.push_back(last_at);
    end
    drain();

    worst = 0;
    foreach (ids[k]) begin
      if (!write_at.exists(ids[k])) begin
        error($sformatf("burst request %0d never written", ids[k]));
        continue;
      end
      latency = write_at[ids[k]] - queued[k];
      if (latency > worst) begin
        worst = latency;
      end
      if (k > 0 && write_at.exists(
              ids[k-1]
          ) && write_at[ids[k]] - write_at[ids[k-1]] > burst_gap) begin
        burst_gap = write_at[ids[k]] - write_at[ids[k-1]];
      end
    end
    $display("burst of %0d behind one in service: worst request-to-seed %0d cycles", ids.size(),
             worst);
    if (worst > QUEUE_WAIT_MAX) begin
      error($sformatf("burst worst %0d cycles over %0d", worst, QUEUE_WAIT_MAX));
    end
    if (worst > SEED_DEADLINE) begin
      error($sformatf("burst worst %0d cycles over the seed deadline %0d", worst, SEED_DEADLINE));
    end
    if (worst > burst_worst) begin
      burst_worst = worst;
    end
  endtask

  // ==========================================================================
  // Epoch wrap: a rewrite equal to the entry it replaces
  // ==========================================================================
  // After 2^EPOCH_W initializations without a capture the channel's epoch
  // repeats, and the same tone gives the same bin, so the new entry equals
  // the old one and only the strobe shows the write.
  task automatic epoch_wrap();
    search_capture_t entries;
    chan_t           channel;
    int unsigned     rewrites_before;

    drain();
    channel = chan_t'($urandom_range(NUM_CHANNELS - 1));
    entries = tone(random_int(-128, 127), 100.0, 0.0, 1'b1);
    capture(channel, entries, "epoch wrap");
    drain();
    for (int unsigned k = 0; k < (1 << EPOCH_W) - 1; k++) begin
      advance(channel);
    end
    rewrites_before = equal_rewrites;
    capture(channel, entries, "epoch wrap");
    drain();
    if (equal_rewrites == rewrites_before) begin
      error($sformatf("channel %0d epoch wrap made no equal rewrite", int'(channel)));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    $display("seed %0d", seed);

    errors = 0;
    checking = 1'b0;
    request_count = 0;
    next_beat = 0;
    worst_latency = 0;
    worst_alone = 0;
    stale_waiting = 0;
    stale_in_service = 0;
    stale_capturing = 0;
    grace_writes = 0;
    tie_requests = 0;
    equal_rewrites = 0;
    burst_worst = 0;
    burst_gap = 0;
    for (int b = 0; b < int'(POINTS); b++) begin
      bins_hit[b] = 0;
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      epoch[c] = epoch_t'($urandom);
      search_epoch[c] = epoch[c];
      advanced_at[c] = 0;
      beat_at[c] = 0;
      capture_ok_at[c] = 0;
      last_queued[c] = 0;
      spaced[c] = 1'b0;
    end
    capture_wr = idle_beat();
    rst_n = 1'b0;
    apply_reset();

    @(negedge clk);
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if ($isunknown(seed_table[c]) || seed_table[c].valid !== 1'b0) begin
        error($sformatf("channel %0d table entry %s after reset", c, show_entry(seed_table[c])));
      end
      if (seed_written[c] !== 1'b0) begin
        error($sformatf("channel %0d write strobe %b after reset", c, seed_written[c]));
      end
      table_seen[c] = seed_table[c];
    end
    checking = 1'b1;

    random_traffic(RANDOM_REQUESTS);
    tone_sweep();
    full_scale();
    ties();
    stale_requests();
    for (int unsigned k = 0; k < BURSTS; k++) begin
      burst(1'b1);
    end
    burst(1'b0);
    epoch_wrap();
    drain();

    // Summary
    foreach (stats[kind]) begin
      $display("case %-26s %4d requests %4d written %3d made stale, worst %0d cycles", kind,
               stats[kind].requests, stats[kind].written, stats[kind].stale, stats[kind].worst);
    end
    $display("stale: %0d while waiting, %0d in service or at the head, %0d captures restarted",
             stale_waiting, stale_in_service, stale_capturing);
    $display("writes within %0d cycles of their advance: %0d", STALE_GRACE, grace_writes);
    $display("requests with tied peaks: %0d", tie_requests);
    $display("rewrites equal to the entry they replace: %0d", equal_rewrites);
    $display("request-to-seed: alone %0d, worst %0d (%s), burst worst %0d, burst gap %0d cycles",
             worst_alone, worst_latency, worst_kind, burst_worst, burst_gap);
    $display("bounds: service %0d, seventeen requests %0d, seed deadline %0d cycles", SERVICE_MAX,
             QUEUE_WAIT_MAX, SEED_DEADLINE);
    for (int b = 0; b < int'(POINTS); b++) begin
      if (bins_hit[b] == 0) begin
        error($sformatf("no request peaked at bin %0d", int'(8'(b)) - (b >= 128 ? 256 : 0)));
      end
    end
    if (stale_waiting == 0 || stale_in_service == 0 || stale_capturing == 0) begin
      error("stimulus missed a stale case");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors", errors);
    end
    $display("PASS");
    $finish;
  end

endmodule
