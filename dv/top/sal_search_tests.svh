// ============================================================================
// sal_search_tests.svh: frequency-search seed latency and staleness tests
// ============================================================================

/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Search timing
// ==========================================================================
localparam longint unsigned SEARCH_START_RESET = 256;
localparam longint unsigned SEARCH_CAPTURE_END = SEARCH_START_RESET + 64'(SEARCH_SYMBOLS) - 1;
localparam longint unsigned SEARCH_SEED_AGE = SEARCH_CAPTURE_END + 64'(SEED_LATENCY);

// The group is held this many symbols short of its capture end, and its
// hold is computed once a channel is within the arming distance.
localparam longint unsigned SEARCH_GATE_LEAD = 6;
localparam longint unsigned SEARCH_GATE_ARM = 200;
localparam longint unsigned SEARCH_GATE_SETTLE = 300;
localparam longint unsigned SEARCH_GATE_TIMEOUT = 3000000;
localparam longint unsigned SEARCH_AFTER_END = 4;

// The members wait without sink credits for longer than the reset block
// timeout, so the timeout is raised while the group is aligned. A blocked
// member would drop its symbols and pick past its credits.
localparam logic [11:0] REG_BLOCK_TIMEOUT = 12'h03C;
localparam logic [31:0] SEARCH_BLOCK_TIMEOUT_RESET = 32'd1024;
localparam logic [31:0] SEARCH_BLOCK_TIMEOUT_ALIGN = 32'h0000_FFFF;

// Service time of one request. The upper bound is the specification's. The
// lower bound is the capture read of 64 words and eight stages of 128
// butterflies at one per cycle, with no drain. The request path from the
// retire of S to the queue is taken as at most SEARCH_PATH_MAX cycles.
localparam longint unsigned SEARCH_SERVICE_MAX = 64'(SEARCH_CYCLES_MAX);
localparam int unsigned SEARCH_BUTTERFLIES = 8 * (SEARCH_N / 2);
localparam longint unsigned SEARCH_SERVICE_MIN = 64'(CAPTURE_WORDS) + 64'(SEARCH_BUTTERFLIES);
localparam longint unsigned SEARCH_PATH_MAX = 48;

// Backlogged channel: its lead past S and its partition. It is paced at its
// own rate throughout, so every sample it is sent fits the partition as long
// as the block serves the channel at that rate.
localparam int unsigned BACKLOG_CHANNEL = 15;
localparam int unsigned GROUP_SPAN = NUM_CHANNELS - 1;
localparam int unsigned BACKLOG_STALE = 0;
localparam longint unsigned BACKLOG_LEAD = 100;
localparam int unsigned BACKLOG_PART_SIZE = 368;
localparam int unsigned GROUP_PART_SIZE = 112;

// The reacquire of the first request is written this many cycles after its
// S retired, inside the window from SEARCH_PATH_MAX to SEARCH_SERVICE_MIN.
localparam longint unsigned BACKLOG_REACQ_AT = 400;
localparam longint unsigned SEARCH_RELEASE_TIMEOUT = 20000;

// Staleness cases. A declaration is forced by tap saturation: both step
// sizes at their largest from an age just past a window start, so the
// window that ends at the next multiple of 256 symbols declares.
localparam longint unsigned STALE_CAPTURE_AGE = 700;
localparam longint unsigned STALE_DIVERGE_AGE = 530;
localparam longint unsigned STALE_DIVERGE_LAST = 1030;
localparam longint unsigned STALE_QUEUED_AT = 3000;
localparam longint unsigned STALE_QUEUED_STEP = 120;
localparam longint unsigned STALE_RESET_LEAD = 80;
localparam longint unsigned STALE_PICK_LEAD = 30;
localparam longint unsigned STALE_DECLARE_AT = 250;
localparam longint unsigned STALE_HELD = 256;
localparam longint unsigned STALE_DECLARE_TIMEOUT = 200000;
localparam longint unsigned STALE_SETTLE_CHECK = 1024;

// Restart cases. The capture read is taken as at most SEARCH_READ_MAX
// cycles, so a restart landing between the read and the earliest start of
// the last stage finds the request between two FFT stages. The queued
// restarts land before the full service ahead of them can have ended.
localparam longint unsigned SEARCH_READ_MAX = 64'(CAPTURE_WORDS) + 8;
localparam longint unsigned SEARCH_LAST_STAGE_MIN = 64'(CAPTURE_WORDS) + 7 * 64'(SEARCH_N / 2);
localparam longint unsigned RESTART_QUEUED_AT = 200;
localparam longint unsigned RESTART_QUEUED_STEP = 100;

typedef enum int unsigned {
  STALE_ENABLE,
  STALE_RESET,
  STALE_REACQ,
  STALE_MODE,
  STALE_QAM,
  STALE_DECLARE
} stale_kind_e;

typedef enum int unsigned {
  STALE_NONE,
  STALE_IN_CAPTURE,
  STALE_IN_QUEUE,
  STALE_IN_SERVICE
} stale_when_e;

typedef struct {
  int unsigned     channel;
  stale_kind_e     kind;
  stale_when_e     when;
  longint          landed;
  longint unsigned age;
} stale_case_t;

stale_kind_e stale_kind[NUM_CHANNELS];
stale_when_e stale_when[NUM_CHANNELS];
stale_kind_e stale_second[NUM_CHANNELS];
bit stale_has_second[NUM_CHANNELS];
bit search_member[NUM_CHANNELS];
bit search_stop_at_s[NUM_CHANNELS];
longint unsigned search_s_pick[NUM_CHANNELS];
longint unsigned search_s_retire[NUM_CHANNELS];
int unsigned search_position[NUM_CHANNELS];
longint search_landed[NUM_CHANNELS];
stale_case_t stale_cases[$];
longint unsigned stale_declare_base[NUM_CHANNELS];
int unsigned search_seen;
longint search_irq_cycle;

function automatic bit search_is_test();
  return test_name inside {"search_backlog", "search_stale", "search_restart"};
endfunction

// ==========================================================================
// Configuration
// ==========================================================================
// search_backlog holds every channel in a smaller partition, so that the
// backlogged channel can run far ahead of its symbols. search_stale places
// one initialization kind per channel: in service on channels 0 to 5 (the
// declaration at queue position 0, landing just after S), during the
// capture on 6 to 9 and, as a second case after their first, on 6 and 7,
// and queued on 10 to 15. search_restart reacquires channel 0 while its
// request is in service, reacquires channel 2 and resets channel 3 while
// theirs are queued, and serves channels 1 and 4.
function automatic void search_configure();
  stale_kind_e service[6] = '{
      STALE_DECLARE,
      STALE_ENABLE,
      STALE_RESET,
      STALE_REACQ,
      STALE_MODE,
      STALE_QAM
  };
  stale_kind_e capture[4] = '{STALE_ENABLE, STALE_RESET, STALE_REACQ, STALE_MODE};
  stale_kind_e queued[6] = '{
      STALE_ENABLE,
      STALE_RESET,
      STALE_REACQ,
      STALE_MODE,
      STALE_QAM,
      STALE_DECLARE
  };
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    search_member[c] = 1'b0;
    search_stop_at_s[c] = 1'b0;
    stale_declare_base[c] = 0;
    stale_when[c] = STALE_NONE;
    stale_kind[c] = STALE_ENABLE;
    stale_has_second[c] = 1'b0;
    stale_second[c] = STALE_ENABLE;
    search_s_pick[c] = 0;
    search_s_retire[c] = 0;
    search_position[c] = 0;
    search_landed[c] = -1;
    if (stim[c] == null) begin
      continue;
    end
    case (test_name)
      "search_backlog": begin
        search_member[c] = 1'b1;
        if (c == BACKLOG_CHANNEL) begin
          stim[c].part = {16'(BACKLOG_PART_SIZE), 16'(GROUP_PART_SIZE * c)};
        end else begin
          stim[c].part = {16'(GROUP_PART_SIZE), 16'(GROUP_PART_SIZE * c)};
        end
        if (c == BACKLOG_STALE) begin
          acq_role[c] = ROLE_MODE_PATH;
        end
      end
      "search_restart": begin
        search_member[c] = 1'b1;
        case (c)
          0: begin
            stale_when[c] = STALE_IN_SERVICE;
            stale_kind[c] = STALE_REACQ;
          end
          2: begin
            stale_when[c] = STALE_IN_QUEUE;
            stale_kind[c] = STALE_REACQ;
          end
          3: begin
            stale_when[c] = STALE_IN_QUEUE;
            stale_kind[c] = STALE_RESET;
          end
          default: ;
        endcase
        if (stale_when[c] != STALE_NONE) begin
          acq_role[c] = ROLE_MODE_PATH;
        end
      end
      default: begin
        if (c < 6) begin
          stale_when[c] = STALE_IN_SERVICE;
          stale_kind[c] = service[c];
        end else if (c < 10) begin
          stale_when[c] = STALE_IN_CAPTURE;
          stale_kind[c] = capture[c-6];
        end else begin
          stale_when[c] = STALE_IN_QUEUE;
          stale_kind[c] = queued[c-10];
        end
        stale_has_second[c] = c == 6 || c == 7;
        stale_second[c] = c == 6 ? STALE_DECLARE : STALE_QAM;
        search_member[c] = stale_when[c] != STALE_IN_CAPTURE;
        search_stop_at_s[c] = stale_when[c] == STALE_IN_SERVICE && stale_kind[c] == STALE_DECLARE;
        acq_role[c] = ROLE_MODE_PATH;
      end
    endcase
  end
endfunction

// ==========================================================================
// Sample prediction
// ==========================================================================
// Stimulus index below which the channel's samples bring its model to
// target symbols since its last reset. A copy of the model's front end is
// run on the samples it has not yet been fed.
function automatic longint unsigned search_sample_for(
    input int unsigned channel, input longint unsigned target, output longint unsigned reached);
  sal_model_pkg::sal_fe_model scratch;
  t2_t outputs[$];
  longint unsigned produced;
  int unsigned index;
  int i;
  int q;

  scratch  = new board.model[channel].fe;
  outputs  = board.model[channel].t2_queue;
  produced = board.model[channel].symbols + 64'(outputs.size() / 2);
  foreach (board.pending[channel][k]) begin
    i = int'($signed(board.pending[channel][k].data[15:0]));
    q = int'($signed(board.pending[channel][k].data[31:16]));
    scratch.push_sample(i, q, outputs);
  end
  produced = board.model[channel].symbols + 64'(outputs.size() / 2);
  reached  = produced;
  if (produced >= target) begin
    fail($sformatf(
         "channel %0d already has %0d symbols, hold wanted at %0d", channel, produced, target));
  end
  index = source.taken[channel];
  while (index < stim[channel].samples.size()) begin
    i = int'($signed(stim[channel].samples[index][15:0]));
    q = int'($signed(stim[channel].samples[index][31:16]));
    scratch.push_sample(i, q, outputs);
    index++;
    produced = board.model[channel].symbols + 64'(outputs.size() / 2);
    if (produced >= target) begin
      reached = produced;
      return 64'(index);
    end
  end
  fail($sformatf("channel %0d has too few samples for %0d symbols", channel, target));
  return 0;
endfunction

function automatic longint unsigned search_age(input int unsigned channel);
  return pick_count[channel] - init_index[channel];
endfunction

// ==========================================================================
// Group of captures ending together
// ==========================================================================
// Each member is held by its samples SEARCH_GATE_LEAD symbols short of its
// capture end. Its sink credits are then withheld and its samples up to
// SEARCH_AFTER_END symbols past the end are sent, so it runs on the credits
// it holds and stops. Single credits bring every member to the symbol before
// its S. The lead channel gets lead symbols past S instead.
//
// The release frees one sink place per member with the credit gaps and the
// m_axis_tready stalls turned off, so the members become eligible one cycle
// apart in channel order. The last member is held one symbol further back
// and picked alone before the release, which leaves the scheduler's round
// robin pointing at channel 0, so the symbols S are picked in channel order
// in consecutive slots. With in_turn set, each member is released only once
// the previous member has picked its S, which keeps the channel order when
// other channels share the scheduler.
function automatic void search_note_s();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (!search_member[c]) begin
      continue;
    end
    if (last_pick[c] == cycle && search_s_pick[c] == 0
        && pick_count[c] - 1 == init_index[c] + SEARCH_CAPTURE_END) begin
      search_s_pick[c] = cycle;
      search_seen++;
    end
    if (search_s_pick[c] != 0 && search_s_retire[c] == 0 && last_retire[c] == cycle) begin
      search_s_retire[c] = cycle;
      search_seen++;
    end
  end
endfunction

// One sink place freed by the consumer taking a held symbol
function automatic void search_free_place(input int unsigned channel);
  sink.occupied[channel]--;
  sink.free_places[channel]++;
endfunction

function automatic int unsigned search_last_member();
  int unsigned last;
  last = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      last = c;
    end
  end
  return last;
endfunction
task automatic search_wait_still(input string what);
  longint unsigned quiet;
  longint unsigned waits;
  bit busy;
  quiet = 0;
  waits = 0;
  while (quiet < SEARCH_GATE_SETTLE) begin
    @(tick);
    waits++;
    busy = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (search_member[c] && (in_flight[c] || last_pick[c] + SEARCH_GATE_SETTLE > cycle
                               || source.next_sample[c] != source.limit[c] && source.limit[c] != '1)) begin
        busy = 1'b1;
      end
    end
    quiet = busy ? 0 : quiet + 1;
    if (waits > SEARCH_GATE_TIMEOUT) begin
      fail($sformatf("the group never came to rest %s", what));
    end
  end
endtask

// State of each member at a step of the alignment
function automatic void search_show(input string step);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      $display(
          "ALIGN %s ch%02d symbol %0d granted %0d free %0d occupied %0d sample %0d limit %0d taken %0d t2 %0d out_credit %0d in_flight %0d",
          step, c, pick_count[c], sink.granted[c], sink.free_places[c], sink.occupied[c],
          source.next_sample[c], source.limit[c], source.taken[c], harness.dut.t2_count[c],
          harness.dut.out_credit[c], in_flight[c]);
    end
  end
endfunction

task automatic search_align(input int unsigned lead_channel, input longint unsigned lead,
                            input bit in_turn);
  bit armed[NUM_CHANNELS];
  bit stopped;
  longint unsigned hold;
  longint unsigned reached;
  longint unsigned target[NUM_CHANNELS];
  longint unsigned common;
  longint unsigned waits;
  longint unsigned back;
  int unsigned members;
  int unsigned last;
  int unsigned ready_percent;
  int unsigned credit_gap_percent;

  members = 0;
  last = search_last_member();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    armed[c] = !search_member[c];
    members += search_member[c] ? 1 : 0;
  end
  apb_write(REG_BLOCK_TIMEOUT, SEARCH_BLOCK_TIMEOUT_ALIGN);

  // Hold every member by its samples short of its capture end
  waits = 0;
  do begin
    @(tick);
    waits++;
    stopped = 1'b1;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (!search_member[c]) begin
        continue;
      end
      if (!armed[c] && search_age(c) + SEARCH_GATE_ARM >= SEARCH_CAPTURE_END) begin
        back = SEARCH_GATE_LEAD + (!in_turn && c == last ? 1 : 0);
        hold = search_sample_for(c, init_index[c] + SEARCH_CAPTURE_END - back, target[c]);
        if (hold < 64'(source.next_sample[c])) begin
          fail($sformatf(
               "channel %0d was sent sample %0d, hold wanted at %0d", c, source.next_sample[c], hold
               ));
        end
        source.hold_from(c, 32'(hold));
        armed[c] = 1'b1;
      end
      if (!armed[c] || pick_count[c] != target[c] || in_flight[c]
          || source.next_sample[c] != source.limit[c]) begin
        stopped = 1'b0;
      end
    end
    if (waits > SEARCH_GATE_TIMEOUT) begin
      fail("the group never reached its hold");
    end
  end while (!stopped);
  search_show("held");

  // Credits withheld and the consumers stopped, then the samples sent
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      sink.withhold[c] = 1'b1;
      sink.stall[c] = '1;
    end
  end
  wait_cycles(SEARCH_GATE_SETTLE);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      hold = search_sample_for(
          c,
          init_index[c] + SEARCH_CAPTURE_END + 1 +
                               (c == lead_channel ? lead : search_stop_at_s[c] ? 0 : SEARCH_AFTER_END),
          reached
      );
      source.burst_to(c, 32'(hold));
      source.hold_from(c, 32'(hold));
    end
  end
  search_wait_still("on its held credits");
  search_show("credits");

  // Single credits up to the furthest member
  common = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c] && pick_count[c] > common) begin
      common = pick_count[c];
    end
    if (search_member[c] && pick_count[c] > init_index[c] + SEARCH_CAPTURE_END) begin
      fail($sformatf(
           "channel %0d picked its symbol S on its held credits, at symbol %0d", c, pick_count[c]));
    end
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      if (sink.granted[c] != 0) begin
        fail($sformatf("channel %0d stopped with %0d credits", c, sink.granted[c]));
      end
      if (common - pick_count[c] > 64'(sink.occupied[c])) begin
        fail($sformatf(
             "channel %0d at symbol %0d, too far behind the group at %0d", c, pick_count[c], common
             ));
      end
      sink.withhold[c] = 1'b0;
      if (in_turn || c != last) begin
        repeat (int'(common - pick_count[c])) search_free_place(c);
      end
    end
  end
  search_wait_still("on single credits");
  if (!in_turn) begin
    repeat (int'(common - pick_count[last])) search_free_place(last);
    search_wait_still("after the last member's single credit");
  end
  search_show("single");
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c] && pick_count[c] != common) begin
      fail($sformatf("channel %0d at symbol %0d, the group at %0d", c, pick_count[c], common));
    end
  end

  // Release with the sink's random gaps turned off
  ready_percent = sink.ready_percent;
  credit_gap_percent = sink.credit_gap_percent;
  sink.ready_percent = 100;
  sink.credit_gap_percent = 0;
  sink.pointer = 0;
  search_seen = 0;
  $display("ALIGN %0d channels released at symbol %0d in cycle %0d, in turn %0d", members, common,
           cycle, in_turn);
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (!search_member[c]) begin
      continue;
    end
    search_free_place(c);
    sink.stall[c] = 0;
    if (!search_stop_at_s[c]) begin
      source.hold_from(c, '1);
    end
    waits = 0;
    while (in_turn && search_s_pick[c] == 0) begin
      @(tick);
      search_note_s();
      waits++;
      if (waits > SEARCH_RELEASE_TIMEOUT) begin
        fail($sformatf("channel %0d never picked its S after its release", c));
      end
    end
  end

  // Picks and retires of each member's symbol S
  waits = 0;
  while (search_seen < 2 * members) begin
    @(tick);
    search_note_s();
    waits++;
    if (waits > SEARCH_RELEASE_TIMEOUT) begin
      fail("the group's symbols S were not all retired");
    end
  end
  sink.ready_percent = ready_percent;
  sink.credit_gap_percent = credit_gap_percent;

  // Queue position from the order of the retires
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (!search_member[c]) begin
      continue;
    end
    search_position[c] = 0;
    for (int unsigned d = 0; d < NUM_CHANNELS; d++) begin
      if (search_member[d] && search_s_retire[d] < search_s_retire[c]) begin
        search_position[c]++;
      end
    end
    $display("ALIGN ch%02d S pick %0d retire %0d position %0d", c, search_s_pick[c],
             search_s_retire[c], search_position[c]);
  end
  apb_write(REG_BLOCK_TIMEOUT, SEARCH_BLOCK_TIMEOUT_RESET);

  // The queue must hold the members' requests in channel order
  members = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      if (search_position[c] != members) begin
        acq_fail($sformatf(
                 "channel %0d request at queue position %0d, %0d in channel order",
                 c,
                 search_position[c],
                 members
                 ));
      end
      members++;
    end
  end
endtask

function automatic longint unsigned search_first_retire();
  longint unsigned first;
  first = '1;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c] && search_s_retire[c] < first) begin
      first = search_s_retire[c];
    end
  end
  return first;
endfunction

// Stops every stream where it stands, so the run drains
function automatic void search_stop_sources();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      source.hold_from(c, source.next_sample[c]);
    end
  end
endfunction

// ==========================================================================
// Registers
// ==========================================================================
// The timing of the tests rests on the reset values of SEARCH and LOCK_MISC
task automatic search_check_reset_registers();
  apb_expect(REG_SEARCH, {6'd0, 10'(SEARCH_START_RESET), 15'd0, 1'b1}, "SEARCH");
  apb_expect(REG_LOCK_MISC, 32'h0000_4004, "LOCK_MISC");
endtask

// SEED against the model's state once the block is idle
task automatic search_check_seed_registers();
  logic [31:0] data;
  chan_state_t state;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    state = board.model[c].state();
    apb_read(seed_reg(c), data);
    $display("MEASURE ch%02d seed_register 0x%03h model seeded %0d bin %0d", c, data[8:0],
             state.seeded, search_bin(state.seed_bin));
    if (data[8] !== state.seeded || data[7:0] !== 8'(state.seed_bin)) begin
      acq_fail($sformatf(
               "SEED of channel %0d reads 0x%03h, model seeded %0d bin %0d",
               c,
               data[8:0],
               state.seeded,
               state.seed_bin
               ));
    end
  end
endtask

// Signed value of a bin, read through an 8-bit variable so that no upper
// bits reach the display
function automatic int search_bin(input bin_t bin);
  logic [7:0] raw;
  raw = 8'(bin);
  return raw[7] ? int'(raw) - 256 : int'(raw);
endfunction

// Position in the trace of the last initialization, or -1
function automatic longint search_last_init(input int unsigned channel);
  for (longint k = longint'(board.trace[channel].size()) - 1; k >= 0; k--) begin
    if (board.trace[channel][k].init != INIT_NONE) begin
      return k;
    end
  end
  return -1;
endfunction

// The seed symbol of the last initialization must set seeded exactly when
// the channel was unlocked at its start, and the flag must be clear before
// it. The bin itself is the model's, which the symbols and SEED compare.
function automatic void search_check_seeded(input int unsigned channel);
  longint first;
  longint at;
  bit unlocked;
  first = search_last_init(channel);
  if (first < 0) begin
    acq_fail($sformatf("channel %0d: no initialization in the trace", channel));
    return;
  end
  at = first + longint'(SEARCH_SEED_AGE);
  if (at >= longint'(board.trace[channel].size())) begin
    acq_fail($sformatf("channel %0d: the run ends before the seed symbol %0d", channel, at));
    return;
  end
  unlocked = !board.trace[channel][at-1].state.locked;
  if (board.trace[channel][at].state.seeded != unlocked || board.trace[channel][at-1].state.seeded)
      begin
    acq_fail($sformatf(
             "channel %0d: seeded %0d at the seed symbol %0d with locked %0d before it",
             channel,
             board.trace[channel][at].state.seeded,
             at - first,
             !unlocked
             ));
  end
  $display(
      "MEASURE ch%02d seed symbol %0d after initialization at %0d, locked before %0d, seeded %0d, bin %0d",
      channel, at - first, first, !unlocked, board.trace[channel][at].state.seeded, search_bin(
      board.trace[channel][at].state.seed_bin));
endfunction

// A restarted channel must hold no seed from the search it gave up
function automatic void search_check_restarted(input int unsigned channel);
  if (board.model[channel].state().seeded) begin
    acq_fail($sformatf("channel %0d seeded although its search restarted", channel));
  end
endfunction

// ==========================================================================
// Samples accepted
// ==========================================================================
// The models are fed every sample that s_axis transfers, so each of them
// must also have reached its partition. CNT_DISCARD may count only the
// samples sent to a channel in its reset cycle or while it was disabled.
// The overflow interrupt is enabled beside the declaration one. irq rising
// while neither the block's retires nor the models have declared can only
// be an overflow, and the test stops there rather than at the symbols that
// the dropped sample spoils.
function automatic longint unsigned search_model_declares();
  longint unsigned total;
  total = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      total += acq_declares(c) + declare_count[c];
    end
  end
  return total;
endfunction

task automatic search_watch_irq();
  apb_write(REG_IRQ_ENABLE, (32'(1) << IRQ_DECLARE) | (32'(1) << IRQ_OVERFLOW));
  search_irq_cycle = -1;
  fork
    begin
      while (search_irq_cycle < 0) begin
        @(tick);
        if (harness.irq === 1'b1) begin
          search_irq_cycle = longint'(cycle);
          $display("IRQ first raised in cycle %0d, %0d declarations retired or modelled", cycle,
                   search_model_declares());
          if (search_model_declares() == 0) begin
            for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
              if (stim[c] != null) begin
                $display("IRQ ch%02d samples sent %0d, model symbols %0d, symbols received %0d", c,
                         board.samples[c], board.model[c].symbols, board.received[c]);
              end
            end
            fail($sformatf(
                 "a sample was dropped on a full partition, irq raised in cycle %0d", cycle));
          end
        end
      end
    end
  join_none
endtask

task automatic search_check_no_drops(input bit all_counters);
  logic [31:0] data;
  apb_read(REG_OVF_FLAGS, data);
  if (data[15:0] != 0) begin
    acq_fail($sformatf(
             "OVF_FLAGS reads 0x%04h, first interrupt in cycle %0d", data[15:0], search_irq_cycle));
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    apb_read(chan_reg(c, REG_CNT_OVERFLOW), data);
    if (data != 0) begin
      acq_fail($sformatf("CNT_OVERFLOW of channel %0d reads %0d", c, data));
    end
    if (all_counters) begin
      apb_read(chan_reg(c, REG_CNT_DISCARD), data);
      if (64'(data) != reset_samples[c] + board.ignored_samples[c]) begin
        acq_fail($sformatf(
                 "CNT_DISCARD of channel %0d reads %0d, %0d samples sent in a reset cycle or while disabled",
                 c,
                 data,
                 reset_samples[c] + board.ignored_samples[c]
                 ));
      end
      apb_read(chan_reg(c, REG_CNT_DROP), data);
      if (data != 0) begin
        acq_fail($sformatf("CNT_DROP of channel %0d reads %0d", c, data));
      end
    end
  end
endtask

task automatic search_begin();
  search_check_reset_registers();
  acq_start();
  search_watch_irq();
endtask

// ==========================================================================
// Seed latency under a full queue
// ==========================================================================
// Sixteen captures end in sixteen consecutive slots, channel 15 last,
// backlogged at 8 Msym/s. Channel 0 is reacquired while its request is in
// service, so its result is stale and the request of channel 15 waits
// behind it and fourteen more. Every symbol is checked against the model,
// which applies each seed exactly at S + L, and no sample may be dropped.
task automatic test_search_backlog();
  longint unsigned applied;
  longint unsigned first;
  longint unsigned last;
  longint unsigned seed_pick;
  longint unsigned waits;
  longint unsigned low;
  longint unsigned high;
  longint landed;
  string how;
  real per_symbol;

  search_begin();
  search_align(BACKLOG_CHANNEL, BACKLOG_LEAD, 1'b0);

  // The first request is in service, then made stale
  if (cycle < search_s_retire[BACKLOG_STALE] + BACKLOG_REACQ_AT) begin
    wait_cycle(search_s_retire[BACKLOG_STALE] + BACKLOG_REACQ_AT);
  end
  reacq_tracked(BACKLOG_STALE, applied);
  search_landed[BACKLOG_STALE] = longint'(reacq_pick_cycle[BACKLOG_STALE]);
  low = search_s_retire[BACKLOG_STALE] + SEARCH_PATH_MAX;
  high = search_s_retire[BACKLOG_STALE] + SEARCH_SERVICE_MIN;
  landed = search_landed[BACKLOG_STALE] - longint'(search_s_retire[BACKLOG_STALE]);
  how = "exact";
  if (search_position[BACKLOG_STALE] != 0 || search_landed[BACKLOG_STALE] <= longint'(low)
      || search_landed[BACKLOG_STALE] >= longint'(high)) begin
    how = "outside the in-service window";
    acq_fail($sformatf(
             "channel %0d reacquire not placed while its request is in service", BACKLOG_STALE));
  end
  $display(
      "PLACE ch%02d REACQ STALE_IN_SERVICE: position %0d, landed %0d cycles after its S retired (symbol %0d), window %0d to %0d, %s",
      BACKLOG_STALE, search_position[BACKLOG_STALE], landed, applied, SEARCH_PATH_MAX,
      SEARCH_SERVICE_MIN, how);

  // Seed symbol of the backlogged channel
  waits = 0;
  seed_pick = 0;
  while (seed_pick == 0) begin
    @(tick);
    waits++;
    if (waits > 2000000) begin
      fail("the backlogged channel never reached its seed symbol");
    end
    if (last_pick[BACKLOG_CHANNEL] == cycle && search_age(
            BACKLOG_CHANNEL
        ) - 1 == SEARCH_SEED_AGE) begin
      seed_pick = cycle;
    end
  end
  acq_finish();

  // Placement: sixteen consecutive slots, the backlogged channel last
  first = '1;
  last  = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c]) begin
      first = search_s_pick[c] < first ? search_s_pick[c] : first;
      last  = search_s_pick[c] > last ? search_s_pick[c] : last;
    end
  end
  $display("MEASURE group S picks span %0d cycles (%0d slots)", last - first,
           (last - first) / 64'(SLOT_CYCLES) + 1);
  if (last - first > 64'(GROUP_SPAN) * 64'(SLOT_CYCLES)
      || search_position[BACKLOG_CHANNEL] != NUM_CHANNELS - 1) begin
    acq_fail("the sixteen symbols S did not fall in sixteen consecutive slots, channel 15 last");
  end
  per_symbol = real'(seed_pick - search_s_pick[BACKLOG_CHANNEL]) / real'(SEED_LATENCY);
  $display(
      "MEASURE ch%02d S retire to seed pick %0d cycles, %0.1f cycles per symbol, queue bound %0d cycles",
      BACKLOG_CHANNEL, seed_pick - search_s_retire[BACKLOG_CHANNEL], per_symbol,
      NUM_CHANNELS * SEARCH_SERVICE_MAX);

  search_check_no_drops(1'b1);
  search_check_seed_registers();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null && c != BACKLOG_STALE) begin
      search_check_seeded(c);
    end
  end
  search_check_restarted(BACKLOG_STALE);
endtask

// ==========================================================================
// Initializations landing on a search
// ==========================================================================
function automatic longint unsigned stale_lead(input stale_kind_e kind);
  return kind inside {STALE_ENABLE, STALE_RESET} ? STALE_RESET_LEAD : STALE_PICK_LEAD;
endfunction

// Both step sizes at their largest, or back to the channel's own
task automatic stale_diverge(input int unsigned channel, input bit on);
  logic [31:0] cfg1;
  longint unsigned applied;
  cfg1 = stim[channel].cfg1;
  if (on) begin
    cfg1[4:0]  = MU_DIVERGE;
    cfg1[12:8] = MU_DIVERGE;
  end else begin
    cfg1[4:0]  = stim[channel].case_cfg1[4:0];
    cfg1[12:8] = stim[channel].case_cfg1[12:8];
  end
  if (on) begin
    stale_declare_base[channel] = declare_count[channel];
  end
  acq_commit(channel, stim[channel].cfg0, cfg1, stim[channel].cfg2, applied);
  $display("COMMIT channel %0d step sizes %0d and %0d at symbol %0d", channel, cfg1[4:0],
           cfg1[12:8], applied);
endtask

// Waits for the declaration that the divergence forces, then restores the
// step sizes before the hold after the reacquire ends. The declaration
// lands at the pick after the declaring symbol.
task automatic stale_await_declare(input int unsigned channel, output longint unsigned landed,
                                   output longint unsigned age);
  longint unsigned waits;
  waits = 0;
  while (declare_count[channel] == stale_declare_base[channel] || declare_open[channel]) begin
    @(tick);
    waits++;
    if (waits > STALE_DECLARE_TIMEOUT) begin
      fail($sformatf("channel %0d was not declared after its step sizes diverged", channel));
    end
  end
  landed = declare_pick_cycle[channel];
  age = declare_pick_index[channel] - init_index[channel];
  init_index[channel] = declare_pick_index[channel];
  stale_diverge(channel, 1'b0);
endtask

// Applies one initialization of the kind and returns the cycle of the pick
// that applies it and the age it lands at
task automatic stale_apply(input int unsigned channel, input stale_kind_e kind,
                           input stale_when_e when, output longint unsigned landed);
  longint unsigned applied;
  longint unsigned waits;
  longint unsigned age;
  longint unsigned previous;
  logic [31:0] cfg0;
  stale_case_t record;

  age = search_age(channel);
  case (kind)
    STALE_ENABLE, STALE_RESET: begin
      if (kind == STALE_ENABLE) begin
        apb_write(REG_ENABLE, 32'(enabled_model) & ~(32'(1) << channel));
        apb_write(REG_ENABLE, 32'(enabled_model) | (32'(1) << channel));
      end else begin
        apb_write(REG_CHAN_RESET, 32'(1) << channel);
      end

      // The reset cycle follows the completion cycle
      wait_cycles(2);
      waits = 0;
      while (pick_count[channel] == 0) begin
        @(tick);
        waits++;
        if (waits > 20000) begin
          fail($sformatf("channel %0d not picked after its %s", channel, kind.name()));
        end
      end
      landed = last_pick[channel];
    end
    STALE_REACQ: begin
      previous = init_index[channel];
      reacq_tracked(channel, applied);
      age = applied - previous;
      landed = reacq_pick_cycle[channel];
    end
    STALE_MODE: begin
      cfg0 = stim[channel].cfg0;
      cfg0[21:20] = 2'(LOOP_AUTO_GAIN1);
      acq_commit(channel, cfg0, stim[channel].cfg1, stim[channel].cfg2, applied);
      age = applied - init_index[channel];
      init_index[channel] = applied;
      landed = commit_pick_cycle[channel];
    end
    STALE_QAM: begin
      cfg0 = stim[channel].cfg0;
      cfg0[18:16] = 3'(QAM64);
      acq_commit(channel, cfg0, stim[channel].cfg1, stim[channel].cfg2, applied);
      age = applied - init_index[channel];
      landed = commit_pick_cycle[channel];
      cfg0[18:16] = 3'(stim[channel].qam_code());
      acq_commit(channel, cfg0, stim[channel].cfg1, stim[channel].cfg2, applied);
      init_index[channel] = applied;
    end
    default: begin
      if (when == STALE_IN_CAPTURE) begin
        stale_diverge(channel, 1'b1);
      end
      stale_await_declare(channel, landed, age);
    end
  endcase
  record.channel = channel;
  record.kind = kind;
  record.when = when;
  record.landed = longint'(landed);
  record.age = age;
  stale_cases.push_back(record);
  $display("STALE ch%02d %s %s landed at cycle %0d", channel, kind.name(), when.name(), landed);
endtask

// Applies the case of each channel in order at its cycle in at, earliest
// first
task automatic stale_land_in_order(input longint unsigned at[NUM_CHANNELS], input int order[$]);
  longint unsigned landed;
  order.sort() with (at[item]);
  foreach (order[k]) begin
    if (cycle < at[order[k]]) begin
      wait_cycle(at[order[k]]);
    end
    stale_apply(order[k], stale_kind[order[k]], stale_when[order[k]], landed);
  end
endtask

// Landing of one case against its window, in cycles after the first S
// except for a case during the capture, whose window is in symbols of age
function automatic void stale_show_place(input stale_case_t record, input longint unsigned t0,
                                         input longint unsigned low, input longint unsigned high,
                                         input string how);
  $display(
      "PLACE ch%02d %s %s: position %0d, landed %0d cycles after the first S (age %0d), window %0d to %0d, %s",
      record.channel, record.kind.name(), record.when.name(), search_position[record.channel],
      record.landed - longint'(t0), record.age, record.when == STALE_IN_CAPTURE ? low : low - t0,
      record.when == STALE_IN_CAPTURE ? high : high - t0, how);
endfunction

// A channel is settled once it has shown lock for STALE_HELD symbols past
// its seed symbol, or once its model has run ACQ_LOCK_LIMIT symbols past its
// last initialization with no lock, which no later symbol can mend.
function automatic bit stale_settled(input int unsigned channel);
  longint first;
  first = search_last_init(channel);
  if (acq_lock_shown[channel] && acq_beats[channel] - acq_lock_since[channel] >= STALE_HELD
      && search_age(
          channel
      ) > SEARCH_SEED_AGE) begin
    return 1'b1;
  end
  if (first < 0 || longint'(board.trace[channel].size()) - first <= longint'(ACQ_LOCK_LIMIT)) begin
    return 1'b0;
  end
  for (longint k = first; k <= first + longint'(ACQ_LOCK_LIMIT); k++) begin
    if (board.trace[channel][k].symbol.lock) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Every initialization in the model's trace, with the seed symbol that
// follows it and the first lock after it
function automatic void stale_print_inits(input int unsigned channel);
  longint lock_at;
  longint at;
  for (longint k = 0; k < longint'(board.trace[channel].size()); k++) begin
    if (board.trace[channel][k].init == INIT_NONE) begin
      continue;
    end
    lock_at = -1;
    for (longint j = k; j < longint'(board.trace[channel].size()); j++) begin
      if (j > k && board.trace[channel][j].init != INIT_NONE) begin
        break;
      end
      if (board.trace[channel][j].symbol.lock) begin
        lock_at = j - k;
        break;
      end
    end
    at = k + longint'(SEARCH_SEED_AGE);
    if (at < longint'(board.trace[channel].size())) begin
      $display("INIT ch%02d %s at %0d, seed symbol seeded %0d bin %0d, lock %0d symbols after it",
               channel, board.trace[channel][k].init.name(), k,
               board.trace[channel][at].state.seeded, search_bin(
               board.trace[channel][at].state.seed_bin), lock_at);
    end else begin
      $display("INIT ch%02d %s at %0d, run ends before its seed symbol, lock %0d symbols after it",
               channel, board.trace[channel][k].init.name(), k, lock_at);
    end
  end
endfunction

task automatic test_search_stale();
  bit done[NUM_CHANNELS];
  bit second_done[NUM_CHANNELS];
  bit settled[NUM_CHANNELS];
  bit pending;
  longint unsigned t0;
  longint unsigned at[NUM_CHANNELS];
  longint unsigned landed;
  longint unsigned low;
  longint unsigned high;
  int unsigned placed;
  longint first_init;
  longint lock_at;
  int order[$];
  string how;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = stale_when[c] != STALE_IN_CAPTURE
        && !(search_member[c] && stale_kind[c] == STALE_DECLARE);
    second_done[c] = !stale_has_second[c];
    settled[c] = stim[c] == null;
  end
  search_begin();

  // During the capture, and the divergence of the declaring group members
  // just past the window start before S
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (search_member[c] && stale_kind[c] == STALE_DECLARE && !done[c]) begin
        pending = 1'b1;
        if (search_age(c) >= STALE_DIVERGE_LAST) begin
          stale_diverge(c, 1'b1);
          done[c] = 1'b1;
        end
        continue;
      end
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (search_age(c) >= STALE_CAPTURE_AGE) begin
        stale_apply(c, stale_kind[c], STALE_IN_CAPTURE, landed);
        done[c] = 1'b1;
      end
    end
  end while (pending);

  // Queued and in service, against the first retire of the group
  search_align(NUM_CHANNELS, 0, 1'b1);
  t0 = search_first_retire();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stale_when[c] == STALE_IN_SERVICE && stale_kind[c] != STALE_DECLARE) begin
      low   = SEARCH_PATH_MAX + 64'(search_position[c]) * SEARCH_SERVICE_MAX;
      high  = 64'(search_position[c] + 1) * SEARCH_SERVICE_MIN;
      at[c] = t0 + (low + high) / 2 - stale_lead(stale_kind[c]);
      if (low >= high) begin
        at[c] = t0 + low + 8 - stale_lead(stale_kind[c]);
      end
      order.push_back(c);
    end else if (stale_when[c] == STALE_IN_QUEUE && stale_kind[c] != STALE_DECLARE) begin
      at[c] = t0 + STALE_QUEUED_AT + STALE_QUEUED_STEP * 64'(c % 5) - stale_lead(stale_kind[c]);
      order.push_back(c);
    end
  end

  // The declarations of S itself: queued at once, and in service once the
  // held channel gets its samples again
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_member[c] && stale_kind[c] == STALE_DECLARE && stale_when[c] == STALE_IN_QUEUE) begin
      stale_apply(c, STALE_DECLARE, STALE_IN_QUEUE, landed);
    end
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (search_stop_at_s[c]) begin
      if (cycle < t0 + STALE_DECLARE_AT) begin
        wait_cycle(t0 + STALE_DECLARE_AT);
      end
      source.hold_from(c, '1);
      stale_apply(c, STALE_DECLARE, STALE_IN_SERVICE, landed);
    end
  end
  stale_land_in_order(at, order);

  // Second cases during the capture, and every channel settled
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (!second_done[c]) begin
        pending = 1'b1;
        if (stale_second[c] == STALE_DECLARE && search_age(
                c
            ) >= STALE_DIVERGE_AGE || stale_second[c] != STALE_DECLARE && search_age(
                c
            ) >= STALE_CAPTURE_AGE) begin
          stale_apply(c, stale_second[c], STALE_IN_CAPTURE, landed);
          second_done[c] = 1'b1;
        end
      end else if (stim[c] != null && !settled[c]) begin
        pending = 1'b1;
      end
    end
    if (cycle % STALE_SETTLE_CHECK == 0) begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        settled[c] = stim[c] == null || stale_settled(c);
      end
    end
  end while (pending && !source.done());
  if (pending) begin
    $display("STALE the stimulus ran out before every channel settled");
  end
  search_stop_sources();
  acq_finish();
  search_check_no_drops(1'b0);

  // Placement of each case. The in-service and queued windows rest on the
  // bounds of the service time, so a case outside them is reported, and a
  // case outside the capture fails.
  placed = 0;
  foreach (stale_cases[k]) begin
    how = "exact";
    case (stale_cases[k].when)
      STALE_IN_SERVICE: begin
        low = search_s_retire[stale_cases[k].channel] + SEARCH_PATH_MAX;
        if (search_position[stale_cases[k].channel] != 0) begin
          low = t0 + SEARCH_PATH_MAX + 64'(search_position[stale_cases[k].channel]) * SEARCH_SERVICE_MAX;
        end
        high = t0 + 64'(search_position[stale_cases[k].channel] + 1) * SEARCH_SERVICE_MIN;
        if (stale_cases[k].landed <= longint'(low) || stale_cases[k].landed >= longint'(high)) begin
          how = "outside the in-service window";
        end
      end
      STALE_IN_QUEUE: begin
        low  = search_s_retire[stale_cases[k].channel];
        high = t0 + 64'(search_position[stale_cases[k].channel]) * SEARCH_SERVICE_MIN;
        if (stale_cases[k].landed <= longint'(low) || stale_cases[k].landed >= longint'(high)) begin
          how = "outside the queued time";
        end
      end
      default: begin
        low  = SEARCH_START_RESET;
        high = SEARCH_CAPTURE_END;
        if (stale_cases[k].age < low || stale_cases[k].age > high) begin
          how = "outside the capture";
        end
      end
    endcase
    stale_show_place(stale_cases[k], t0, low, high, how);
    placed += how == "exact" ? 1 : 0;
    if (how == "outside the capture") begin
      acq_fail($sformatf(
               "channel %0d %s landed %s", stale_cases[k].channel, stale_cases[k].kind.name(), how
               ));
    end
  end
  $display("MEASURE stale_cases_placed_exactly %0d of %0d", placed, stale_cases.size());

  // Acquisition after the last initialization
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    first_init = search_last_init(c);
    lock_at = -1;
    for (longint k = first_init; k >= 0 && k < longint'(board.trace[c].size()); k++) begin
      if (board.trace[c][k].symbol.lock) begin
        lock_at = k;
        break;
      end
    end
    stale_print_inits(c);
    $display(
        "OUTCOME ch%02d %s %s, lock %0d symbols after the last initialization at %0d, run %0d symbols past it, declarations %0d",
        c, stale_kind[c].name(), stale_when[c].name(), lock_at < 0 ? -1 : lock_at - first_init,
        first_init, longint'(board.trace[c].size()) - first_init, acq_declares(c));
    if (lock_at < 0 || lock_at - first_init > longint'(ACQ_LOCK_LIMIT)) begin
      acq_fail($sformatf(
               "channel %0d did not lock within %0d symbols of its last initialization",
               c,
               ACQ_LOCK_LIMIT
               ));
    end
  end
  search_check_seed_registers();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      search_check_seeded(c);
    end
  end
endtask

// ==========================================================================
// Restarts landing on queued and served requests
// ==========================================================================
// From its restart until its new capture ends, the seed-table entry of a
// restarted channel may be cleared but never written. The entries are
// taken at the first S retire, when no request has yet been served. The
// engine's skipped and given-up requests are counted.
bit restart_watching;
seed_entry_t restart_entry[NUM_CHANNELS];
longint unsigned restart_skipped;
longint unsigned restart_given_up;

task automatic restart_watch();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    restart_entry[c] = harness.dut.seed_table[c];
  end
  restart_skipped  = 0;
  restart_given_up = 0;
  restart_watching = 1'b1;
  fork
    begin
      while (restart_watching) begin
        @(tick);
        restart_skipped += harness.dut.u_freq_search.request_drop === 1'b1 ? 1 : 0;
        restart_given_up += harness.dut.u_freq_search.fft_abort === 1'b1 ? 1 : 0;
        for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
          if (stale_when[c] == STALE_NONE || search_age(c) > SEARCH_CAPTURE_END) begin
            continue;
          end
          if (harness.dut.seed_table[c] !== restart_entry[c] && harness.dut.seed_table[c].valid !== 1'b0)
              begin
            acq_fail($sformatf(
                     "channel %0d seed-table entry written in cycle %0d, its request was made stale",
                     c,
                     cycle
                     ));
          end
          restart_entry[c] = harness.dut.seed_table[c];
        end
      end
    end
  join_none
endtask

// A restart in service must land between the capture read and the last
// stage of the first request. A queued one must land after its request is
// queued and before the full services ahead of it can have ended.
function automatic void restart_check_places(input longint unsigned t0);
  longint unsigned low;
  longint unsigned high;
  longint unsigned retire;
  int unsigned served;
  int unsigned channel;
  string how;

  foreach (stale_cases[k]) begin
    channel = stale_cases[k].channel;
    retire  = search_s_retire[channel];
    if (stale_cases[k].when == STALE_IN_SERVICE) begin
      low  = retire + SEARCH_PATH_MAX + SEARCH_READ_MAX;
      high = search_position[channel] == 0 ? retire + SEARCH_LAST_STAGE_MIN : low;
    end else begin
      served = 0;
      for (int unsigned d = 0; d < NUM_CHANNELS; d++) begin
        if (search_member[d] && stale_when[d] == STALE_NONE
            && search_position[d] < search_position[channel]) begin
          served++;
        end
      end
      low  = retire + SEARCH_PATH_MAX;
      high = t0 + 64'(served) * SEARCH_SERVICE_MIN;
    end
    how = "exact";
    if (stale_cases[k].landed <= longint'(low) || stale_cases[k].landed >= longint'(high)) begin
      how = "outside its window";
      acq_fail($sformatf(
               "channel %0d %s landed outside its window while %s",
               channel,
               stale_cases[k].kind.name(),
               stale_cases[k].when.name()
               ));
    end
    stale_show_place(stale_cases[k], t0, low, high, how);
  end
endfunction

// Five captures end in consecutive slots in channel order. Channel 0 is
// reacquired while its request is between FFT stages, and channels 2 and 3
// are reacquired and reset while their requests wait behind channel 1. The
// run ends once channels 1 and 4 have picked their seed symbols. Every
// symbol is checked against the model, and lock is not required.
task automatic test_search_restart();
  longint unsigned t0;
  longint unsigned at[NUM_CHANNELS];
  longint unsigned waits;
  int unsigned queued;
  int order[$];
  bit pending;

  search_begin();
  search_align(NUM_CHANNELS, 0, 1'b1);
  t0 = search_first_retire();
  restart_watch();

  // Restarts, queued ones first
  queued = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    at[c] = 0;
    if (stale_when[c] == STALE_IN_SERVICE) begin
      at[c] = search_s_retire[c] + (SEARCH_PATH_MAX + SEARCH_READ_MAX + SEARCH_LAST_STAGE_MIN) / 2
          - stale_lead(stale_kind[c]);
      order.push_back(c);
    end else if (stale_when[c] == STALE_IN_QUEUE) begin
      at[c] = t0 + RESTART_QUEUED_AT + RESTART_QUEUED_STEP * 64'(queued) -
          stale_lead(stale_kind[c]);
      queued++;
      order.push_back(c);
    end
  end
  stale_land_in_order(at, order);

  // Seed symbols of the served channels
  waits = 0;
  do begin
    @(tick);
    waits++;
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (search_member[c] && stale_when[c] == STALE_NONE && search_age(c) <= SEARCH_SEED_AGE) begin
        pending = 1'b1;
      end
    end
    if (waits > SEARCH_GATE_TIMEOUT) begin
      fail("the served channels never reached their seed symbols");
    end
  end while (pending);
  search_stop_sources();
  acq_finish();
  restart_watching = 1'b0;
  search_check_no_drops(1'b1);

  restart_check_places(t0);
  $display("MEASURE search requests skipped %0d, given up %0d, restarts queued %0d, in service %0d",
           restart_skipped, restart_given_up, queued, order.size() - queued);
  search_check_seed_registers();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    if (stale_when[c] == STALE_NONE) begin
      search_check_seeded(c);
    end else begin
      search_check_restarted(c);
    end
  end
endtask

task automatic search_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "search_backlog": test_search_backlog();
    "search_stale": test_search_stale();
    "search_restart": test_search_restart();
    default: handled = 1'b0;
  endcase
  if (handled && acq_failures != 0) begin
    fail($sformatf("%0d search checks failed", acq_failures));
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
