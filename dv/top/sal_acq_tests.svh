// ============================================================================
// sal_acq_tests.svh: acquisition, false-lock and mode-change tests
// ============================================================================

`ifndef SAL_ASAP7
`define SAL_BEHAVIOURAL_CONTEXT
`endif

// Channel numbers are passed as int and register words are read by field.
/* verilator lint_off UNUSEDSIGNAL */

// ==========================================================================
// Limits
// ==========================================================================
localparam longint unsigned ACQ_LOCK_LIMIT = 6500;
localparam longint unsigned DECLARE_LIMIT = 2000;
localparam longint unsigned LOCK_SETTLE = 512;
localparam int ALIGN_LAG_MAX = 64;
localparam real FORCE_DEGREES = 72.0;
localparam longint unsigned COUNTER_MAX = 65535;
localparam logic [11:0] ACQ_REG_CNT_SAT = 12'h30;
localparam longint unsigned QUIET_SPAN = 1200;

// A gain-one loop at 130 kHz stands up to pi/18 off the grid and a
// 72-degree state is 18 degrees from the nearest quarter turn. Windows are
// checked only under a PI loop or at 0 Hz, so half of that gap separates them.
localparam real ROTATION_TOLERANCE = 9.0;

// Correlation below which a 64-symbol part mixes two quarter turns: a mix
// of two turns stays within 7 degrees of one of them at this strength
localparam real SLIP_STRENGTH = 0.9;

// Tap saturation: the largest step size
localparam logic [4:0] MU_DIVERGE = 5'd2;

// ==========================================================================
// Scenario roles
// ==========================================================================
typedef enum int unsigned {
  ROLE_NONE,
  ROLE_BYSTANDER,
  ROLE_NOISE,
  ROLE_QAM_SPLICE,
  ROLE_ROTATE_LOCKED,
  ROLE_ROTATE_ACQ,
  ROLE_SAT_LOCKED,
  ROLE_SAT_UNLOCKED,
  ROLE_MODE_PATH,
  ROLE_QAM_COMMIT,
  ROLE_RATE_COMMIT,
  ROLE_MU_COMMIT,
  ROLE_GAIN_COMMIT,
  ROLE_NOISE_BURST
} acq_role_e;

acq_role_e       acq_role                         [NUM_CHANNELS];
loop_mode_e      acq_start_mode                   [NUM_CHANNELS];
loop_mode_e      acq_path                         [NUM_CHANNELS] [$];
longint          acq_onset                        [NUM_CHANNELS];
longint unsigned acq_commit_at                    [NUM_CHANNELS] [$];
sal_stim_channel acq_alt                          [NUM_CHANNELS];
int              acq_tx_i                         [NUM_CHANNELS] [$];
int              acq_tx_q                         [NUM_CHANNELS] [$];
int unsigned     acq_failures;
real             acq_turn_degrees = FORCE_DEGREES;

// Output stream, per channel
longint unsigned acq_beats                        [NUM_CHANNELS];
longint          acq_first_lock                   [NUM_CHANNELS];
bit              acq_lock_shown                   [NUM_CHANNELS];
longint unsigned acq_lock_since                   [NUM_CHANNELS];
longint unsigned acq_rises                        [NUM_CHANNELS] [$];
longint unsigned acq_falls                        [NUM_CHANNELS] [$];

// RTL retire records of the traced channels
retire_t         acq_retired                      [NUM_CHANNELS] [$];

always @(posedge harness.clk) begin
  if (env_ready && harness.rst_n === 1'b1 && harness.dut.retire.valid === 1'b1
      && board.trace_on[harness.dut.retire.channel]) begin
    acq_retired[harness.dut.retire.channel].push_back(harness.dut.retire);
  end
end

function automatic bit acq_is_test();
  return test_name inside {"acquire", "acquire16", "false_lock", "false_acq", "mode_change", "paper", "ser",
                       "edge", "qam", "qam_set", "false_hiqam"} || lock_is_test() || search_is_test();
endfunction

function automatic bit acq_profile();
  case (test_name)
    "acquire": case_name = "acq_short";
    "acquire16": case_name = "acq16";
    "false_lock": case_name = "false_lock";
    "false_acq": case_name = "false_acq";
    "mode_change": case_name = "mode_change";
    "paper": case_name = "paper";
    "ser": case_name = "ser16";
    "edge": case_name = "acq_edge8";
    "qam": case_name = "acq_qam";
    "qam_set": case_name = "qam_set";
    "false_hiqam": case_name = "false_hiqam";
    "noise_hiqam", "declare_gain1", "acq_lag72", "false_conv", "search_backlog", "search_stale",
        "search_restart":
    case_name = test_name;
    default: return 1'b0;
  endcase
  sink.consume_percent = 25;
  sink.stall_permille = 0;
  sink.credit_gap_percent = 20;
  return 1'b1;
endfunction

// ==========================================================================
// Output monitor
// ==========================================================================
always @(posedge harness.clk) begin
  if (env_ready && harness.rst_n === 1'b1 && harness.m_axis_tvalid === 1'b1
      && harness.m_axis_tready === 1'b1) begin
    acq_take_beat(int'(harness.m_axis_tdest), harness.m_axis_tuser);
  end
end

function automatic void acq_take_beat(input int unsigned channel, input logic lock);
  if (lock && !acq_lock_shown[channel]) begin
    acq_rises[channel].push_back(acq_beats[channel]);
    acq_lock_since[channel] = acq_beats[channel];
    if (acq_first_lock[channel] < 0) begin
      acq_first_lock[channel] = longint'(acq_beats[channel]);
    end
  end
  if (!lock && acq_lock_shown[channel]) begin
    acq_falls[channel].push_back(acq_beats[channel]);
  end
  acq_lock_shown[channel] = lock;
  acq_beats[channel]++;
endfunction

function automatic bit acq_settled(input int unsigned channel);
  return acq_lock_shown[channel] && acq_beats[channel] - acq_lock_since[channel] >= LOCK_SETTLE;
endfunction

function automatic void acq_fail(input string message);
  $display("ACQFAIL test %s seed %0d: %s", test_name, seed, message);
  acq_failures++;
endfunction

// ==========================================================================
// Configuration
// ==========================================================================
// Runs after the stimulus is loaded. Channels start from the block's reset
// configuration with their own rate and constellation, and a channel whose
// start differs gets a new model.
function automatic void acq_configure();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    acq_beats[c] = 0;
    acq_first_lock[c] = -1;
    acq_lock_shown[c] = 1'b0;
    acq_lock_since[c] = 0;
    acq_role[c] = ROLE_NONE;
    acq_start_mode[c] = LOOP_AUTO;
    acq_onset[c] = -1;
  end
  acq_failures = 0;
  if (!acq_is_test()) begin
    return;
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      acq_role[c] = ROLE_BYSTANDER;
      board.trace_on[c] = 1'b1;
    end
  end

  case (test_name)
    "false_lock": begin
      acq_role[0] = ROLE_NOISE;
      acq_role[1] = ROLE_QAM_SPLICE;
      acq_role[2] = ROLE_ROTATE_LOCKED;
      acq_role[3] = ROLE_ROTATE_LOCKED;
      acq_start_mode[3] = LOOP_AUTO_GAIN1;
      acq_role[4] = ROLE_SAT_LOCKED;
      acq_role[5] = ROLE_SAT_UNLOCKED;
    end
    "false_acq": begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stim[c] != null) begin
          acq_role[c] = ROLE_ROTATE_ACQ;
          acq_start_mode[c] = c % 2 == 0 ? LOOP_AUTO : LOOP_AUTO_GAIN1;
        end
      end
    end
    "mode_change": acq_mode_plan();
    // 256-QAM stays in AUTO, because its gain-one lock is not a working one
    "false_hiqam": begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (stim[c] != null) begin
          acq_role[c] = c % 3 == 2 ? ROLE_SAT_LOCKED : ROLE_ROTATE_LOCKED;
          acq_start_mode[c] = c % 3 == 1 && stim[c].constellation < 256 ? LOOP_AUTO_GAIN1 : LOOP_AUTO;
        end
      end
    end
    "noise_hiqam", "declare_gain1", "acq_lag72", "false_conv": lock_configure();
    "search_backlog", "search_stale", "search_restart": search_configure();
    "edge": begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        acq_start_mode[c] = acq_edge_mode();
      end
    end
    "paper": begin
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        acq_start_mode[c] = LOOP_ACQ;
      end
    end
    default: ;
  endcase

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    if (acq_role[c] != ROLE_BYSTANDER) begin
      board.lazy[c] = 1'b1;
    end
    stim[c].cfg0[21:20] = 2'(acq_start_mode[c]);
    if (acq_role[c] == ROLE_SAT_UNLOCKED) begin
      stim[c].cfg1[4:0] = MU_DIVERGE;
    end
    board.add_channel(stim[c], global_reset());
  end
endfunction

// Every ordered pair of loop modes is committed at 0 Hz along four paths
// (channels 0 to 3) and once more at each sign of offset. A committed change
// reacquires, and ACQ and TRK acquire only inside the gain-one loop's
// operating range, so the pairs of those modes run at 20 kHz (4, 7, 9 and 10,
// where TRK locks) and 80 to 90 kHz (5 and 11), and the AUTO and AUTO_GAIN1
// pairs at 130 kHz (6 and 8). A constellation, rate, step size and gain
// commit follow on four more channels at 0 Hz.
function automatic void acq_mode_plan();
  localparam int unsigned PATH_CHANNELS = 12;
  localparam int unsigned PATH_LENGTH = 5;
  loop_mode_e paths[PATH_CHANNELS][PATH_LENGTH] = '{
      '{LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO_GAIN1, LOOP_AUTO_GAIN1},
      '{LOOP_TRK, LOOP_AUTO_GAIN1, LOOP_ACQ, LOOP_AUTO, LOOP_AUTO},
      '{LOOP_AUTO, LOOP_ACQ, LOOP_AUTO_GAIN1, LOOP_TRK, LOOP_TRK},
      '{LOOP_AUTO_GAIN1, LOOP_AUTO, LOOP_TRK, LOOP_ACQ, LOOP_ACQ},
      '{LOOP_AUTO, LOOP_TRK, LOOP_AUTO_GAIN1, LOOP_TRK, LOOP_ACQ},
      '{LOOP_AUTO, LOOP_ACQ, LOOP_AUTO_GAIN1, LOOP_ACQ, LOOP_AUTO},
      '{LOOP_AUTO, LOOP_AUTO_GAIN1, LOOP_AUTO, LOOP_AUTO, LOOP_AUTO},
      '{LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO, LOOP_AUTO},
      '{LOOP_AUTO_GAIN1, LOOP_AUTO, LOOP_AUTO_GAIN1, LOOP_AUTO_GAIN1, LOOP_AUTO_GAIN1},
      '{LOOP_AUTO, LOOP_TRK, LOOP_AUTO_GAIN1, LOOP_TRK, LOOP_ACQ},
      '{LOOP_ACQ, LOOP_TRK, LOOP_AUTO, LOOP_AUTO, LOOP_AUTO},
      '{LOOP_AUTO, LOOP_ACQ, LOOP_AUTO_GAIN1, LOOP_ACQ, LOOP_AUTO}
  };

  // A path ends at its first repeated mode
  for (int unsigned c = 0; c < PATH_CHANNELS; c++) begin
    acq_role[c] = ROLE_MODE_PATH;
    acq_start_mode[c] = paths[c][0];
    for (int unsigned k = 1; k < PATH_LENGTH && paths[c][k] != paths[c][k-1]; k++) begin
      acq_path[c].push_back(paths[c][k]);
    end
  end
  acq_role[12] = ROLE_QAM_COMMIT;
  acq_role[13] = ROLE_RATE_COMMIT;
  acq_role[14] = ROLE_MU_COMMIT;
  acq_role[15] = ROLE_GAIN_COMMIT;
endfunction

// ==========================================================================
// Stimulus helpers
// ==========================================================================
function automatic void acq_load_tx(input int unsigned channel);
  int handle;
  string line;
  int index_i;
  int index_q;
  int levels;
  handle = $fopen($sformatf("%s/ch%02d_symbols.txt", stim_dir, channel), "r");
  if (handle == 0) begin
    fail($sformatf("no transmitted symbols for channel %0d", channel));
  end
  case (stim[channel].constellation)
    16: levels = 4;
    32: levels = 6;
    64: levels = 8;
    128: levels = 12;
    256: levels = 16;
    default: fail($sformatf("no levels for %0d-QAM", stim[channel].constellation));
  endcase
  while ($fgets(
      line, handle
  ) != 0) begin
    if (line.len() == 0 || line[0] == "#") begin
      continue;
    end
    if ($sscanf(line, "%d %d", index_i, index_q) == 2) begin
      acq_tx_i[channel].push_back(2 * index_i - levels + 1);
      acq_tx_q[channel].push_back(2 * index_q - levels + 1);
    end
  end
  $fclose(handle);
endfunction

// Replaces the channel's samples from the next one not yet presented, and
// returns the first symbol they reach
function automatic longint unsigned acq_splice(input int unsigned channel);
  int unsigned first;
  first = source.next_sample[channel];
  for (int unsigned k = first; k < stim[channel].samples.size(); k++) begin
    if (k < acq_alt[channel].samples.size()) begin
      stim[channel].samples[k] = acq_alt[channel].samples[k];
    end
  end
  return 64'(first / 2);
endfunction

// ==========================================================================
// Rotated-tap deposit
// ==========================================================================
// The deposit is made in the tick after the channel's retire and before its
// next pick, into the behavioural context RAM and into the model at the same
// symbol. The model is first fed exactly to that symbol, and its taps must
// equal the RAM's, which also checks that the rows were written back.
function automatic tap_t acq_turn(input tap_t tap, input real degrees);
  real  c;
  real  s;
  real  turned_i;
  real  turned_q;
  tap_t result;
  c = $cos(degrees * 3.14159265358979 / 180.0);
  s = $sin(degrees * 3.14159265358979 / 180.0);
  turned_i = real'(tap.i) * c - real'(tap.q) * s;
  turned_q = real'(tap.i) * s + real'(tap.q) * c;
  result.i = TAP_W'($rtoi($floor(turned_i + 0.5)));
  result.q = TAP_W'($rtoi($floor(turned_q + 0.5)));
  return result;
endfunction

task automatic acq_deposit_rotation(input int unsigned channel, output longint unsigned index);
  tap_t model_taps[NUM_TAPS];
  ctx_row_t row;
  longint unsigned waits;
  int unsigned address;

  // Between a retire and the next pick
  waits = 0;
  do begin
    @(tick);
    waits++;
    if (waits > 4000) begin
      fail($sformatf("channel %0d found no gap between retire and pick", channel));
    end
  end while (in_flight[channel] || !pick_known[channel]);
  index = pick_count[channel];

  while (board.model[channel].symbols < index && board.pending[channel].size() != 0) begin
    board.feed_one(chan_t'(channel));
  end
  if (board.model[channel].symbols != index) begin
    fail($sformatf(
         "channel %0d model at symbol %0d, deposit due at %0d",
         channel,
         board.model[channel].symbols,
         index
         ));
  end

  // The deposit reaches the behavioural RAM only; the macro build has no array
`ifdef SAL_ASAP7
  fail("taps deposit needs the behavioural context RAM, not the macro build");
`endif
  board.model[channel].read_taps(model_taps);
  for (int unsigned r = 0; r < NUM_ROWS; r++) begin
    address = NUM_ROWS * channel + r;
`ifdef SAL_BEHAVIOURAL_CONTEXT
    row = harness.dut.u_context.u_context_ram.memory[address];
`endif
    for (int unsigned k = 0; k < ROW_TAPS; k++) begin
      if (row.taps[k] != model_taps[ROW_TAPS*r+k]) begin
        fail($sformatf(
             "channel %0d symbol %0d tap %0d: context RAM 0x%09h, model 0x%09h",
             channel,
             index,
             ROW_TAPS * r + k,
             row.taps[k],
             model_taps[ROW_TAPS*r+k]
             ));
      end
      model_taps[ROW_TAPS*r+k] = acq_turn(model_taps[ROW_TAPS*r+k], acq_turn_degrees);
      row.taps[k] = model_taps[ROW_TAPS*r+k];
    end
`ifdef SAL_BEHAVIOURAL_CONTEXT
    harness.dut.u_context.u_context_ram.memory[address] = row;
`endif
  end
  board.model[channel].write_taps(model_taps);
  $display("DEPOSIT channel %0d taps turned by %0.0f degrees before symbol %0d, cycle %0d",
           channel, acq_turn_degrees, index, cycle);
endtask

// ==========================================================================
// Trace analysis
// ==========================================================================
// Rotation of the soft output against the transmitted symbols over
// [first, last], at output lag (output k carries transmitted k - lag)
function automatic void acq_rotation(input int unsigned channel, input longint unsigned first,
                                     input longint unsigned last, input int lag,
                                     output real degrees, output real strength);
  real sum_i;
  real sum_q;
  real power;
  real reference;
  longint source_index;
  int soft_i;
  int soft_q;
  sum_i = 0.0;
  sum_q = 0.0;
  power = 0.0;
  reference = 0.0;
  for (longint unsigned k = first; k <= last && k < 64'(board.trace[channel].size()); k++) begin
    source_index = longint'(k) - longint'(lag);
    if (source_index < 0 || source_index >= longint'(acq_tx_i[channel].size())) begin
      continue;
    end
    soft_i = int'(board.trace[channel][k].symbol.soft_i);
    soft_q = int'(board.trace[channel][k].symbol.soft_q);
    // soft times the conjugate of the transmitted level
    sum_i += real'(soft_i * acq_tx_i[channel][source_index] + soft_q * acq_tx_q[channel][source_index]);
    sum_q += real'(soft_q * acq_tx_i[channel][source_index] - soft_i * acq_tx_q[channel][source_index]);
    power += real'(soft_i * soft_i + soft_q * soft_q);
    reference += real'(acq_tx_i[channel][source_index] * acq_tx_i[channel][source_index]
                       + acq_tx_q[channel][source_index] * acq_tx_q[channel][source_index]);
  end
  degrees = $atan2(sum_q, sum_i) * 180.0 / 3.14159265358979;
  strength = power > 0.0 && reference > 0.0 ?
      $sqrt((sum_i * sum_i + sum_q * sum_q) / (power * reference)) : 0.0;
endfunction

// Rotation at the lag of strongest correlation within ALIGN_LAG_MAX, so a
// shift of the equalizer's centre does not read as a rotation
function automatic void acq_window_rotation(input int unsigned channel, input longint unsigned last,
                                            output real degrees, output real strength);
  real candidate_degrees;
  real candidate_strength;
  strength = -1.0;
  degrees  = 0.0;
  for (int lag = -ALIGN_LAG_MAX; lag <= ALIGN_LAG_MAX; lag++) begin
    acq_rotation(channel, last - 255, last, lag, candidate_degrees, candidate_strength);
    if (candidate_strength > strength) begin
      strength = candidate_strength;
      degrees  = candidate_degrees;
    end
  end
endfunction

function automatic real acq_magnitude(input real value);
  return value < 0.0 ? -value : value;
endfunction

function automatic real acq_off_grid(input real degrees);
  return degrees - 90.0 * $floor(degrees / 90.0 + 0.5);
endfunction

function automatic longint acq_next_declare(input int unsigned channel,
                                            input longint unsigned from);
  for (longint unsigned k = from; k < 64'(board.trace[channel].size()); k++) begin
    if (board.trace[channel][k].declare) begin
      return longint'(k);
    end
  end
  return -1;
endfunction

function automatic longint unsigned acq_declares(input int unsigned channel);
  longint unsigned count;
  count = 0;
  foreach (board.trace[channel][k]) begin
    count += board.trace[channel][k].declare ? 1 : 0;
  end
  return count;
endfunction

function automatic longint unsigned acq_saturations(input int unsigned channel);
  longint unsigned total;
  total = 0;
  foreach (board.trace[channel][k]) begin
    total += 64'(board.trace[channel][k].sat_count);
  end
  return total > COUNTER_MAX ? COUNTER_MAX : total;
endfunction

// The false state after a forced rotation ends at a declaration or at the
// end of a 256-symbol window back on the grid with its decision-error power
// under the lock threshold, and no later window shown locked may be off the
// grid.
function automatic void acq_check_rotation(input int unsigned channel);
  global_cfg_t glb;
  longint unsigned onset;
  longint resolved;
  longint declared;
  real degrees;
  real strength;
  bit shown;
  string how;

  glb = global_reset();
  onset = 64'(acq_onset[channel]);
  declared = acq_next_declare(channel, onset);
  resolved = declared;
  how = "declared";
  foreach (board.trace[channel][k]) begin
    if (64'(k) < onset + 255 || !board.trace[channel][k].window_end) begin
      continue;
    end
    if (declared >= 0 && longint'(k) >= declared) begin
      break;
    end
    acq_window_rotation(channel, 64'(k), degrees, strength);
    $display(
        "WINDOW ch%02d end %0d rotation %0.1f off_grid %0.1f strength %0.2f power %0d lock %0d",
        channel, k, degrees, acq_off_grid(degrees), strength, board.trace[channel][k].window_pwr,
        board.trace[channel][k].symbol.lock);
    if (acq_magnitude(
            acq_off_grid(degrees)
        ) <= ROTATION_TOLERANCE &&
            64'(board.trace[channel][k].window_pwr) <= 4 * 64'(glb.lock_pwr)) begin
      resolved = longint'(k);
      how = "back on the grid";
      break;
    end
  end

  if (resolved < 0) begin
    acq_fail($sformatf("channel %0d: rotated state from symbol %0d never resolved", channel, onset
             ));
    return;
  end
  $display("MEASURE ch%02d rotated_state onset %0d resolved %0d after %0d symbols, %s", channel,
           onset, resolved, resolved - longint'(onset), how);
  if (resolved - longint'(onset) > longint'(DECLARE_LIMIT)) begin
    acq_fail(
        $sformatf(
        "channel %0d: rotated state from symbol %0d resolved only at %0d", channel, onset, resolved
        ));
  end

  // No lock shown on a false state afterwards
  foreach (board.trace[channel][k]) begin
    if (longint'(k) <= resolved || k < 255 || !board.trace[channel][k].window_end) begin
      continue;
    end
    shown = 1'b0;
    for (int j = k - 255; j <= k; j++) begin
      shown |= board.trace[channel][j].symbol.lock;
    end
    if (!shown) begin
      continue;
    end
    acq_window_rotation(channel, 64'(k), degrees, strength);
    if (acq_magnitude(acq_off_grid(degrees)) > ROTATION_TOLERANCE) begin
      acq_fail($sformatf(
               "channel %0d shows lock in the window ending at symbol %0d, %0.1f degrees off the grid",
               channel,
               k,
               acq_off_grid(
                   degrees
               )
               ));
    end
  end
endfunction

// ==========================================================================
// Counters
// ==========================================================================
// CNT_DECLARE, CNT_SAT, DECLARED, LOCK, STATUS and the declaration interrupt
// against the model's own counts, read once the block is idle
task automatic acq_check_registers();
  logic [31:0] data;
  logic [15:0] declared_mask;
  logic [15:0] lock_mask;
  chan_state_t state;
  longint unsigned declares;
  longint unsigned saturations;

  declared_mask = '0;
  lock_mask = '0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    declares = acq_declares(c);
    saturations = acq_saturations(c);
    declared_mask[c] = declares != 0;
    state = board.model[c].state();
    lock_mask[c] = state.locked;
    apb_read(chan_reg(c, REG_CNT_DECLARE), data);
    if (64'(data) != (declares > COUNTER_MAX ? COUNTER_MAX : declares)) begin
      acq_fail($sformatf("CNT_DECLARE of channel %0d reads %0d, model %0d", c, data, declares));
    end
    apb_read(chan_reg(c, ACQ_REG_CNT_SAT), data);
    if (64'(data) != saturations) begin
      acq_fail($sformatf("CNT_SAT of channel %0d reads %0d, model %0d", c, data, saturations));
    end
    apb_read(chan_reg(c, REG_STATUS), data);
    if (data[STATUS_LOCKED] != state.locked || data[STATUS_TRACKING] != state.tracking) begin
      acq_fail($sformatf(
               "STATUS of channel %0d reads 0x%02h, model locked %0d tracking %0d",
               c,
               data,
               state.locked,
               state.tracking
               ));
    end
    $display("MEASURE ch%02d declarations %0d saturated_components %0d", c, declares, saturations);
  end
  apb_read(REG_DECLARED, data);
  if (data[15:0] != declared_mask) begin
    acq_fail($sformatf("DECLARED reads 0x%04h, model 0x%04h", data[15:0], declared_mask));
  end
  apb_read(REG_LOCK, data);
  if (data[15:0] != lock_mask) begin
    acq_fail($sformatf("LOCK reads 0x%04h, model 0x%04h", data[15:0], lock_mask));
  end
  apb_read(REG_IRQ_STATUS, data);
  if (data[IRQ_DECLARE] != (declared_mask != '0)) begin
    acq_fail($sformatf("IRQ_STATUS reads 0x%02h with DECLARED 0x%04h", data, declared_mask));
  end
  if (harness.irq !== (declared_mask != '0)) begin
    acq_fail($sformatf("irq is %b with only the declaration interrupt enabled", harness.irq));
  end
endtask

// ==========================================================================
// Lock times
// ==========================================================================
function automatic void acq_print_locks(output int unsigned locked, output longint worst,
                                        output longint median);
  longint times[$];
  locked = 0;
  worst  = -1;
  median = -1;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    if (acq_first_lock[c] >= 0 && acq_first_lock[c] < longint'(ACQ_LOCK_LIMIT)) begin
      locked++;
      $display("MEASURE ch%02d lock_symbol %0d cfo_hz %s declarations %0d", c, acq_first_lock[c],
               acq_header(c, "cfo_hz"), acq_declares(c));
    end else begin
      $display(
          "MEASURE ch%02d lock_symbol miss (first lock %0d, %0d symbols) cfo_hz %s declarations %0d",
          c, acq_first_lock[c], acq_beats[c], acq_header(c, "cfo_hz"), acq_declares(c));
    end
    times.push_back(
        acq_first_lock[c] >= 0 && acq_first_lock[c] < longint'(ACQ_LOCK_LIMIT) ?
                    acq_first_lock[c] : -1);
  end

  // A miss sorts after every lock, so the median is a miss when half missed
  times.sort() with (item < 0 ? longint'(ACQ_LOCK_LIMIT) : item);
  foreach (times[k]) begin
    if (times[k] > worst) begin
      worst = times[k];
    end
  end
  if (times.size() != 0) begin
    median = times[times.size()/2];
  end
endfunction

function automatic string acq_header(input int unsigned channel, input string key);
  int handle;
  string line;
  string name;
  string text;
  string value;
  handle = $fopen($sformatf("%s/ch%02d_samples.hex", stim_dir, channel), "r");
  value  = "?";
  if (handle == 0) begin
    return value;
  end
  while ($fgets(
      line, handle
  ) != 0 && line.len() > 0 && line[0] == "#") begin
    if ($sscanf(line, "# %s %s", name, text) == 2 && name == key) begin
      value = text;
      break;
    end
  end
  $fclose(handle);
  return value;
endfunction

// ==========================================================================
// Sequences
// ==========================================================================
task automatic acq_start();
  apb_write(REG_IRQ_ENABLE, 32'(1) << IRQ_DECLARE);
  source.start();
endtask

task automatic acq_finish();
  drain_quiet();
  board.close_dumps();
  acq_check_registers();
  print_measurements();
endtask

// Every channel must lock within ACQ_LOCK_LIMIT symbols. The streams stop
// once every channel has shown lock, since nothing later is measured.
task automatic test_acquire();
  int unsigned locked;
  longint worst;
  longint median;
  int unsigned channels;
  bit unlocked;

  acq_start();
  do begin
    @(tick);
    unlocked = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] != null && acq_first_lock[c] < 0) begin
        unlocked = 1'b1;
      end
    end
  end while (unlocked && !source.done());
  search_stop_sources();
  acq_finish();
  search_check_seed_registers();
  acq_print_locks(locked, worst, median);
  channels = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    channels += stim[c] != null ? 1 : 0;
  end
  $display("MEASURE locked_within_%0d %0d of %0d", ACQ_LOCK_LIMIT, locked, channels);
  $display("MEASURE lock_symbol_worst_of_locked %0d", worst);
  if (median < 0) begin
    $display("MEASURE lock_symbol_median miss");
  end else begin
    $display("MEASURE lock_symbol_median %0d", median);
  end
  if (locked < channels) begin
    $display("MISS %0d of %0d channels did not lock within %0d symbols", channels - locked,
             channels, ACQ_LOCK_LIMIT);
    acq_fail($sformatf(
             "only %0d of %0d channels locked within %0d symbols", locked, channels, ACQ_LOCK_LIMIT
             ));
  end
endtask

// Commits one changed shadow set for a channel and returns the symbol that
// applies it
task automatic acq_commit(input int unsigned channel, input logic [31:0] cfg0,
                          input logic [31:0] cfg1, input logic [31:0] cfg2,
                          output longint unsigned applied);
  logic [31:0] words[3];
  words = '{cfg0, cfg1, cfg2};
  apb_write(chan_reg(channel, REG_CFG0), cfg0);
  apb_write(chan_reg(channel, REG_CFG1), cfg1);
  apb_write(chan_reg(channel, REG_CFG2), cfg2);
  @(tick);
  commit_tracked(channel, words, 1'b0, applied);
  stim[channel].cfg0 = cfg0;
  stim[channel].cfg1 = cfg1;
  stim[channel].cfg2 = cfg2;
  acq_commit_at[channel].push_back(applied);
endtask

task automatic test_false_lock();
  bit done[NUM_CHANNELS];
  bit pending;
  longint unsigned index;
  longint unsigned applied;
  string alt_dir;
  logic [31:0] cfg1;

  if (!$value$plusargs("stim_alt=%s", alt_dir)) begin
    fail("false_lock needs +stim_alt with the spliced streams");
  end
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = 1'b1;
    if (acq_role[c] inside {ROLE_NOISE, ROLE_QAM_SPLICE}) begin
      acq_alt[c] = new(c);
      if (!acq_alt[c].load($sformatf("%s/ch%02d_samples.hex", alt_dir, c))) begin
        fail($sformatf("no spliced stream for channel %0d", c));
      end
    end
    if (acq_role[c] inside {ROLE_NOISE, ROLE_QAM_SPLICE, ROLE_ROTATE_LOCKED, ROLE_SAT_LOCKED}) begin
      done[c] = 1'b0;
    end
    if (acq_role[c] == ROLE_ROTATE_LOCKED) begin
      acq_load_tx(c);
    end
    if (acq_role[c] == ROLE_SAT_UNLOCKED) begin
      acq_onset[c] = longint'(global_reset().eq_hold);
    end
  end

  // Each event once its channel has shown lock for a while
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (!source.remaining(c)) begin
        acq_fail(
            $sformatf(
            "channel %0d (%s) never held lock for %0d symbols", c, acq_role[c].name(), LOCK_SETTLE
            ));
        done[c] = 1'b1;
        continue;
      end
      if (!acq_settled(c)) begin
        continue;
      end
      case (acq_role[c])
        ROLE_NOISE, ROLE_QAM_SPLICE: begin
          acq_onset[c] = longint'(acq_splice(c));
          $display("SPLICE channel %0d %s from symbol %0d", c, acq_role[c].name(), acq_onset[c]);
        end
        ROLE_ROTATE_LOCKED: begin
          acq_deposit_rotation(c, index);
          acq_onset[c] = longint'(index);
        end
        default: begin
          cfg1 = stim[c].cfg1;
          cfg1[12:8] = MU_DIVERGE;
          acq_commit(c, stim[c].cfg0, cfg1, stim[c].cfg2, applied);
          acq_onset[c] = longint'(applied);
          $display("COMMIT channel %0d mu_trk %0d at symbol %0d", c, MU_DIVERGE, applied);
        end
      endcase
      done[c] = 1'b1;
    end
  end while (pending);
  acq_finish();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    case (acq_role[c])
      ROLE_NOISE, ROLE_QAM_SPLICE, ROLE_SAT_LOCKED, ROLE_SAT_UNLOCKED: acq_check_declared(c);
      ROLE_ROTATE_LOCKED: acq_check_rotation(c);
      default: ;
    endcase
  end
endtask

function automatic void acq_check_declared(input int unsigned channel);
  longint declared;
  if (acq_onset[channel] < 0) begin
    return;
  end
  declared = acq_next_declare(channel, 64'(acq_onset[channel]));
  if (declared < 0) begin
    acq_fail($sformatf(
             "channel %0d (%s): no declaration after symbol %0d",
             channel,
             acq_role[channel].name(),
             acq_onset[channel]
             ));
    return;
  end
  $display("MEASURE ch%02d %s onset %0d declared %0d after %0d symbols", channel,
           acq_role[channel].name(), acq_onset[channel], declared, declared - acq_onset[channel]);
  if (declared - acq_onset[channel] > longint'(DECLARE_LIMIT)) begin
    acq_fail($sformatf(
             "channel %0d (%s): declared %0d symbols after onset",
             channel,
             acq_role[channel].name(),
             declared - acq_onset[channel]
             ));
  end
endfunction

// 64- and 256-QAM: a 72-degree taps state on a locked channel must be
// declared or back on the grid within DECLARE_LIMIT symbols and never show
// lock off the grid, as in false_lock, and tap saturation must be declared
// within DECLARE_LIMIT symbols. The streams stop once every event has been
// resolved.
task automatic test_false_hiqam();
  bit done[NUM_CHANNELS];
  bit pending;
  bit unlocked;
  longint unsigned index;
  longint unsigned applied;
  logic [31:0] cfg1;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = !(acq_role[c] inside {ROLE_ROTATE_LOCKED, ROLE_SAT_LOCKED});
    if (acq_role[c] == ROLE_ROTATE_LOCKED) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (!source.remaining(c)) begin
        acq_fail($sformatf(
                 "channel %0d (%0d-QAM, %s) never held lock for %0d symbols",
                 c,
                 stim[c].constellation,
                 acq_role[c].name(),
                 LOCK_SETTLE
                 ));
        done[c] = 1'b1;
        continue;
      end
      if (!acq_settled(c)) begin
        continue;
      end
      if (acq_role[c] == ROLE_ROTATE_LOCKED) begin
        acq_deposit_rotation(c, index);
        acq_onset[c] = longint'(index);
      end else begin
        cfg1 = stim[c].cfg1;
        cfg1[12:8] = MU_DIVERGE;
        acq_commit(c, stim[c].cfg0, cfg1, stim[c].cfg2, applied);
        acq_onset[c] = longint'(applied);
        $display("COMMIT channel %0d mu_trk %0d at symbol %0d", c, MU_DIVERGE, applied);
      end
      done[c] = 1'b1;
    end
  end while (pending);

  // Until each event is declared or its limit has passed
  do begin
    @(tick);
    unlocked = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (acq_onset[c] >= 0 && acq_beats[c] <= 64'(acq_onset[c]) + DECLARE_LIMIT + 64) begin
        unlocked = 1'b1;
      end
    end
  end while (unlocked && !source.done());
  search_stop_sources();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] inside {ROLE_ROTATE_LOCKED, ROLE_SAT_LOCKED}) begin
      $display("OUTCOME ch%02d qam %0d %s %s first_lock %0d onset %0d declarations at%s", c,
               stim[c].constellation, acq_start_mode[c].name(), acq_role[c].name(),
               acq_first_lock[c], acq_onset[c], acq_declare_list(c));
      acq_print_history(c);
      if (acq_onset[c] < 0) begin
        continue;
      end
      if (acq_role[c] == ROLE_ROTATE_LOCKED) begin
        acq_check_rotation(c);
      end else begin
        acq_check_declared(c);
      end
    end
  end
endtask

// A 72-degree taps state before the equalizer has converged must never be
// shown locked off the grid, and the channel must lock on the grid within
// ACQ_LOCK_LIMIT symbols. The streams stop once every channel has held lock
// for LOCK_SETTLE symbols after the state.
//
// The state is given at the first symbol after the search capture. A turn of
// the taps inside the capture puts a step of 288 degrees into the fourth
// power and moves the peak, so the run would measure the search on a jump
// that no converging equalizer makes.
task automatic test_false_acq();
  bit done[NUM_CHANNELS];
  bit pending;
  longint unsigned index;
  longint unsigned force_symbol;

  // A study run may move the state (+force_symbol=N) or turn it by another
  // angle (+force_degrees=0 gives the same run without the state)
  if (!$value$plusargs("force_symbol=%d", force_symbol)) begin
    force_symbol = 64'(global_reset().search_start) + 64'(SEARCH_SYMBOLS);
  end
  void'($value$plusargs("force_degrees=%f", acq_turn_degrees));

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = acq_role[c] != ROLE_ROTATE_ACQ;
    if (!done[c]) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (!source.remaining(c)) begin
        acq_fail($sformatf("channel %0d ended before symbol %0d", c, force_symbol));
        done[c] = 1'b1;
        continue;
      end
      if (pick_count[c] >= force_symbol) begin
        acq_deposit_rotation(c, index);
        acq_onset[c] = longint'(index);
        if (acq_first_lock[c] >= 0) begin
          $display("NOTE channel %0d had locked at symbol %0d, before the forced state", c,
                   acq_first_lock[c]);
        end
        done[c] = 1'b1;
      end
    end
  end while (pending);
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (acq_role[c] == ROLE_ROTATE_ACQ && !acq_settled(c)) begin
        pending = 1'b1;
      end
    end
  end while (pending && !source.done());
  search_stop_sources();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (acq_role[c] == ROLE_ROTATE_ACQ) begin
      $display("OUTCOME channel %0d %s: forced at %0d, first lock %0d, declarations at %s", c,
               acq_start_mode[c].name(), acq_onset[c], acq_first_lock[c], acq_declare_list(c));
      acq_print_history(c);
      if (acq_first_lock[c] < 0 || acq_first_lock[c] > longint'(ACQ_LOCK_LIMIT)) begin
        acq_fail($sformatf(
                 "channel %0d: first lock %0d, within %0d symbols required",
                 c,
                 acq_first_lock[c],
                 ACQ_LOCK_LIMIT
                 ));
      end
      acq_check_locked_on_grid(c, 64'(acq_onset[c]));
    end
  end
endtask

// Every 256-symbol window from symbol from on that shows lock must sit on
// the grid. A window with a gain-one symbol away from 0 Hz is left out,
// because the loop's standing lag there reaches the tolerance.
function automatic void acq_check_locked_on_grid(input int unsigned channel,
                                                 input longint unsigned from);
  real degrees;
  real strength;
  bit shown;
  bit lagging;
  bit offset;
  int unsigned judged;
  judged = 0;
  offset = acq_header(channel, "cfo_hz") != "0";
  foreach (board.trace[channel][k]) begin
    if (64'(k) < from + 255 || !board.trace[channel][k].window_end) begin
      continue;
    end
    shown   = 1'b0;
    lagging = 1'b0;
    for (int j = k - 255; j <= k; j++) begin
      shown |= board.trace[channel][j].symbol.lock;
      lagging |= offset && !board.trace[channel][j].pi_loop;
    end
    if (!shown) begin
      continue;
    end
    if (lagging) begin
      acq_window_rotation(channel, 64'(k), degrees, strength);
      $display(
          "WINDOW ch%02d end %0d rotation %0.1f off_grid %0.1f strength %0.2f lock shown, gain-one",
          channel, k, degrees, acq_off_grid(degrees), strength);
      continue;
    end
    judged++;
    acq_window_rotation(channel, 64'(k), degrees, strength);
    $display("WINDOW ch%02d end %0d rotation %0.1f off_grid %0.1f strength %0.2f lock shown",
             channel, k, degrees, acq_off_grid(degrees), strength);
    if (acq_magnitude(acq_off_grid(degrees)) > ROTATION_TOLERANCE) begin
      acq_fail($sformatf(
               "channel %0d shows lock in the window ending at symbol %0d, %0.1f degrees off the grid",
               channel,
               k,
               acq_off_grid(
                   degrees
               )
               ));
    end
  end
  $display("MEASURE ch%02d locked_windows_judged %0d", channel, judged);
endfunction

function automatic string acq_declare_list(input int unsigned channel);
  string text;
  text = "";
  foreach (board.trace[channel][k]) begin
    if (board.trace[channel][k].declare) begin
      text = {text, $sformatf(" %0d", k)};
    end
  end
  return text.len() == 0 ? " none" : text;
endfunction

// Initializations, searches, locks and declarations of a channel, for the log
function automatic void acq_print_history(input int unsigned channel);
  string text;
  text = "";
  foreach (board.trace[channel][k]) begin
    if (board.trace[channel][k].init != INIT_NONE) begin
      text = {text, $sformatf(" init_%s@%0d", board.trace[channel][k].init.name(), k)};
    end
    if (board.trace[channel][k].capture_done) begin
      text = {text, $sformatf(" capture_bin_%0d@%0d", board.trace[channel][k].search_bin, k)};
    end
    if (board.trace[channel][k].seed_applied) begin
      text = {text, $sformatf(" seed@%0d", k)};
    end
    if (board.trace[channel][k].lock_now && !board.trace[channel][k].declare) begin
      text = {text, $sformatf(" lock@%0d", k)};
    end
    if (board.trace[channel][k].declare) begin
      text = {text, $sformatf(" declare_%s@%0d", lock_rule(channel, 64'(k)), k)};
    end
  end
  $display("HISTORY ch%02d%s", channel, text);
endfunction

// ==========================================================================
// Mode changes
// ==========================================================================
// A channel steps through its path once it has held lock in its present
// mode. Every commit must give one reacquire at its pick, or none for a
// commit that changes neither loop mode nor constellation, and no
// declaration before the channel locks again or QUIET_SPAN symbols pass. A
// relock off the grid may be declared, and the lock after it is checked.
task automatic test_mode_change();
  bit done[NUM_CHANNELS];
  bit pending;
  longint unsigned applied;
  logic [31:0] cfg0;
  logic [31:0] cfg1;
  logic [31:0] cfg2;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    done[c] = acq_role[c] inside {ROLE_NONE, ROLE_BYSTANDER};
    if (!done[c]) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (done[c]) begin
        continue;
      end
      pending = 1'b1;
      if (!source.remaining(c)) begin
        acq_fail($sformatf(
                 "channel %0d (%s) in %s did not hold lock for %0d symbols",
                 c,
                 acq_role[c].name(),
                 loop_mode_e'(stim[c].cfg0[21:20]),
                 LOCK_SETTLE
                 ));
        done[c] = 1'b1;
        continue;
      end
      if (!acq_settled(c)) begin
        continue;
      end
      if (acq_commit_at[c].size() != 0
            && acq_beats[c] < acq_commit_at[c][acq_commit_at[c].size()-1] + LOCK_SETTLE) begin
        continue;
      end
      cfg0 = stim[c].cfg0;
      cfg1 = stim[c].cfg1;
      cfg2 = stim[c].cfg2;
      case (acq_role[c])
        ROLE_MODE_PATH:   cfg0[21:20] = 2'(acq_path[c].pop_front());
        ROLE_QAM_COMMIT:  cfg0[18:16] = 3'(QAM64);
        ROLE_RATE_COMMIT: cfg0[15:0] = rate_code_of(5.2e6);
        ROLE_MU_COMMIT: begin
          cfg1[4:0]  = cfg1[4:0] + 5'd1;
          cfg1[12:8] = cfg1[12:8] - 5'd1;
        end
        default: begin
          cfg2[3:0]   = cfg2[3:0] + 4'd1;
          cfg2[12:8]  = cfg2[12:8] + 5'd1;
          cfg2[19:16] = cfg2[19:16] + 4'd1;
          cfg2[28:24] = cfg2[28:24] + 5'd1;
        end
      endcase
      acq_commit(c, cfg0, cfg1, cfg2, applied);
      $display("COMMIT channel %0d %s CFG 0x%08h 0x%08h 0x%08h at symbol %0d", c,
               acq_role[c].name(), cfg0, cfg1, cfg2, applied);
      if (acq_role[c] != ROLE_MODE_PATH || acq_path[c].size() == 0) begin
        done[c] = 1'b1;
      end
    end
  end while (pending);

  // Until every channel has held lock since its last commit
  do begin
    @(tick);
    pending = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (acq_commit_at[c].size() != 0 && !(acq_settled(
              c
          ) && acq_lock_since[c] > acq_commit_at[c][acq_commit_at[c].size()-1])) begin
        pending = 1'b1;
      end
    end
  end while (pending && !source.done());
  search_stop_sources();
  acq_finish();

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    acq_print_history(c);
    foreach (acq_commit_at[c][k]) begin
      acq_check_commit(
          c, acq_commit_at[c][k],
          k + 1 < acq_commit_at[c].size() ? acq_commit_at[c][k+1] : 64'(board.trace[c].size()));
    end
  end
endtask

// The second 256-symbol window after a lock must sit on the grid. A quarter
// turn slip inside the window reads as a rotation of the whole window with a
// weak correlation (three quarters on one turn give 18 degrees at 0.79), so
// each 64-symbol part is judged on its own, and a part whose correlation is
// below SLIP_STRENGTH holds the slip and is not judged.
function automatic void acq_check_true_lock(input int unsigned channel, input longint unsigned last,
                                            input string name);
  real degrees;
  real strength;
  real part_degrees;
  real part_strength;
  real candidate_degrees;
  real candidate_strength;
  int unsigned judged;
  acq_window_rotation(channel, last, degrees, strength);
  $display("MEASURE ch%02d window_end %0d rotation %0.1f off_grid %0.1f strength %0.2f", channel,
           last, degrees, acq_off_grid(degrees), strength);
  judged = 0;
  for (longint unsigned part_last = last - 192; part_last <= last; part_last += 64) begin
    part_strength = -1.0;
    part_degrees  = 0.0;
    for (int lag = -ALIGN_LAG_MAX; lag <= ALIGN_LAG_MAX; lag++) begin
      acq_rotation(channel, part_last - 63, part_last, lag, candidate_degrees, candidate_strength);
      if (candidate_strength > part_strength) begin
        part_strength = candidate_strength;
        part_degrees  = candidate_degrees;
      end
    end
    $display("MEASURE ch%02d part_end %0d rotation %0.1f off_grid %0.1f strength %0.2f", channel,
             part_last, part_degrees, acq_off_grid(part_degrees), part_strength);
    if (part_strength < SLIP_STRENGTH) begin
      continue;
    end
    judged++;
    if (acq_magnitude(acq_off_grid(part_degrees)) > ROTATION_TOLERANCE) begin
      acq_fail($sformatf(
               "%s: locked %0.1f degrees off the grid at symbol %0d",
               name,
               acq_off_grid(
                   part_degrees
               ),
               part_last
               ));
    end
  end
  if (judged == 0) begin
    acq_fail($sformatf(
             "%s: no part of the window ending at symbol %0d correlates with the input", name, last
             ));
  end
endfunction

function automatic void acq_check_commit(input int unsigned channel, input longint unsigned applied,
                                         input longint unsigned next);
  bit reacquire;
  bit reacquire_due;
  longint unsigned inits;
  longint unsigned relock;
  longint unsigned settled;
  longint unsigned span_end;
  longint unsigned redeclared;
  longint declared;
  string name;

  // A declaration after the quiet span may restart the channel again
  reacquire_due = acq_role[channel] inside {ROLE_MODE_PATH, ROLE_QAM_COMMIT};
  relock = 0;
  for (longint unsigned k = applied + 1; k < next && relock == 0; k++) begin
    if (board.trace[channel][k].symbol.lock) begin
      relock = k;
    end
  end
  declared = acq_next_declare(channel, applied);
  span_end = next;
  if (declared >= 0 && 64'(declared) < span_end) begin
    span_end = 64'(declared) + 1;
  end
  inits = 0;
  reacquire = 1'b0;
  for (longint unsigned k = applied; k < span_end; k++) begin
    if (board.trace[channel][k].init != INIT_NONE) begin
      inits++;
      reacquire |= board.trace[channel][k].init == INIT_REACQ && k == applied;
    end
  end

  name = $sformatf("channel %0d (%s) commit at symbol %0d", channel, acq_role[channel].name(),
                   applied);
  if (reacquire_due && (inits != 1 || !reacquire)) begin
    acq_fail($sformatf("%s: %0d initializations, one reacquire at the pick expected", name, inits));
  end
  if (!reacquire_due && inits != 0) begin
    acq_fail($sformatf("%s: %0d initializations, none expected", name, inits));
  end
  if (!reacquire_due) begin
    for (longint unsigned k = applied; k < next; k++) begin
      if (!board.trace[channel][k].symbol.lock) begin
        acq_fail($sformatf("%s: lock lost at symbol %0d", name, k));
        break;
      end
    end
  end
  if (declared >= 0 && 64'(declared) < next
      && 64'(declared) < (relock != 0 ? relock : applied + QUIET_SPAN)) begin
    acq_fail($sformatf("%s: declaration at symbol %0d", name, declared));
  end
  // A relock off the grid is declared by the rotated-grid rule, and the lock
  // that follows the last declaration is the one that must sit on the grid
  settled = relock;
  redeclared = 0;
  for (longint unsigned k = relock; relock != 0 && k < next; k++) begin
    if (board.trace[channel][k].declare) begin
      settled = 0;
      redeclared++;
    end else if (settled == 0 && board.trace[channel][k].symbol.lock) begin
      settled = k;
    end
  end
  $display(
      "MEASURE ch%02d commit %0d initializations %0d relock %0d next_declaration %0d declarations_after_relock %0d settled %0d",
      channel, applied, inits, relock, declared, redeclared, settled);
  if (relock != 0 && settled == 0) begin
    acq_fail($sformatf(
             "%s: declared after the relock at symbol %0d and not locked again", name, relock));
  end
  if (settled != 0 && settled + 511 < next) begin
    acq_check_true_lock(channel, settled + 511, name);
  end
endfunction

// ==========================================================================
// Paper mode
// ==========================================================================
// In ACQ the phase accumulator is the running sum of detector outputs, so
// every symbol's theta must be the previous one plus eps as a 24-bit angle,
// from zero at every initialization. Each symbol's flags, eps and theta are
// written to paper_chNN.txt for comparison with the floating-point model.
task automatic test_paper();
  int handle;
  logic [PHASE_W-1:0] sum;
  longint unsigned breaks;
  longint unsigned retire_differ;
  sal_model_pkg::sal_eng_result_t result;

  acq_start();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    handle = $fopen($sformatf("%s/paper_ch%02d.txt", out_dir, c), "w");
    if (handle == 0) begin
      fail("cannot write the paper-mode trace");
    end
    $fdisplay(handle, "# symbol flag_i flag_q eps theta lock");
    breaks = 0;
    retire_differ = 0;
    sum = '0;
    foreach (board.trace[c][k]) begin
      result = board.trace[c][k];
      if (k >= acq_retired[c].size() || acq_retired[c][k].flags != result.flags
          || acq_retired[c][k].state != result.state) begin
        if (retire_differ < 5) begin
          acq_fail($sformatf(
                   "channel %0d symbol %0d: RTL flags or state differ from the model", c, k));
        end
        retire_differ++;
      end
      if (result.init != INIT_NONE) begin
        sum = '0;
      end
      if (result.theta_before != sum) begin
        if (breaks < 5) begin
          acq_fail($sformatf(
                   "channel %0d symbol %0d: theta 0x%06h, running sum of eps 0x%06h",
                   c,
                   k,
                   result.theta_before,
                   sum
                   ));
        end
        breaks++;
      end
      sum = PHASE_W'(sum + PHASE_W'(longint'(result.eps) * 256));
      if (result.theta_after != sum) begin
        acq_fail($sformatf(
                 "channel %0d symbol %0d: theta after 0x%06h, expected 0x%06h",
                 c,
                 k,
                 result.theta_after,
                 sum
                 ));
        sum = result.theta_after;
      end
      $fdisplay(handle, "%0d %0d %0d %0d %0d %0d", k, result.flags[0], result.flags[1], result.eps,
                result.theta_before, result.symbol.lock);
    end
    $fclose(handle);
    if (acq_retired[c].size() != board.trace[c].size()) begin
      acq_fail($sformatf(
               "channel %0d: %0d symbols retired by the RTL, %0d by the model",
               c,
               acq_retired[c].size(),
               board.trace[c].size()
               ));
    end
    $display(
        "MEASURE ch%02d paper_symbols %0d running_sum_breaks %0d retire_differ %0d first_lock %0d",
        c, board.trace[c].size(), breaks, retire_differ, acq_first_lock[c]);
  end
endtask

// ==========================================================================
// Symbol error rate
// ==========================================================================
// Errors are counted from SER_SKIP symbols after the last lock that no loss
// follows, on decisions sliced from the soft output, with the output lag
// and quarter turn found by correlation over the first 1,024 of them.
localparam longint unsigned SER_SKIP = 256;
localparam longint unsigned SER_ALIGN = 1024;
localparam real SOFT_SCALE = 16.0;

function automatic int acq_level(input int value, input int levels, input real grid);
  int level;
  level = 2 * $rtoi($floor(real'(value) * SOFT_SCALE / (2.0 * grid))) + 1;
  if (level > levels - 1) begin
    level = levels - 1;
  end
  if (level < 1 - levels) begin
    level = 1 - levels;
  end
  return level;
endfunction

function automatic void acq_count_errors(
    input int unsigned channel, output longint unsigned symbols, output longint unsigned errors);
  longint unsigned start;
  longint source_index;
  int best_lag;
  int quarter;
  int level_i;
  int level_q;
  int turned_i;
  int turned_q;
  real degrees;
  real strength;
  real best;

  symbols = 0;
  errors  = 0;
  if (acq_rises[channel].size() == 0 || acq_falls[channel].size() != 0
      && acq_falls[channel][acq_falls[channel].size()-1] > acq_rises[channel][acq_rises[channel].size()-1]) begin
    $display("MEASURE ch%02d ser no final lock", channel);
    return;
  end
  start = acq_rises[channel][acq_rises[channel].size()-1] + SER_SKIP;
  if (start + SER_ALIGN > 64'(board.trace[channel].size())) begin
    $display("MEASURE ch%02d ser final lock too late", channel);
    return;
  end

  best = -1.0;
  best_lag = 0;
  quarter = 0;
  for (int lag = -ALIGN_LAG_MAX; lag <= ALIGN_LAG_MAX; lag++) begin
    acq_rotation(channel, start, start + SER_ALIGN - 1, lag, degrees, strength);
    if (strength > best) begin
      best = strength;
      best_lag = lag;
      quarter = $rtoi($floor(degrees / 90.0 + 0.5));
    end
  end
  quarter = ((quarter % 4) + 4) % 4;

  for (longint unsigned k = start; k < 64'(board.trace[channel].size()); k++) begin
    source_index = longint'(k) - longint'(best_lag);
    if (source_index < 0 || source_index >= longint'(acq_tx_i[channel].size())) begin
      continue;
    end
    level_i = acq_level(int'(board.trace[channel][k].symbol.soft_i), 6, 2024.0);
    level_q = acq_level(int'(board.trace[channel][k].symbol.soft_q), 6, 2024.0);
    case (quarter)
      1: begin
        turned_i = level_q;
        turned_q = -level_i;
      end
      2: begin
        turned_i = -level_i;
        turned_q = -level_q;
      end
      3: begin
        turned_i = -level_q;
        turned_q = level_i;
      end
      default: begin
        turned_i = level_i;
        turned_q = level_q;
      end
    endcase
    symbols++;
    if (turned_i != acq_tx_i[channel][source_index] || turned_q != acq_tx_q[channel][source_index]) begin
      errors++;
    end
  end
  $display("MEASURE ch%02d ser_from %0d lag %0d quarter %0d symbols %0d errors %0d", channel,
           start, best_lag, quarter, symbols, errors);
endfunction

task automatic test_ser();
  longint unsigned symbols;
  longint unsigned errors;
  longint unsigned total_symbols;
  longint unsigned total_errors;

  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      acq_load_tx(c);
    end
  end
  acq_start();
  acq_finish();
  total_symbols = 0;
  total_errors  = 0;
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] != null) begin
      acq_count_errors(c, symbols, errors);
      total_symbols += symbols;
      total_errors += errors;
    end
  end
  $display("MEASURE ser_symbols %0d ser_errors %0d ser %0.6f", total_symbols, total_errors,
           total_symbols != 0 ? real'(total_errors) / real'(total_symbols) : 1.0);
endtask

// ==========================================================================
// Capture edge and other constellations
// ==========================================================================
// The capture-edge case runs once per loop mode, chosen with +loop=acq,
// +loop=auto or +loop=auto_gain1, because its eight 8 Msym/s channels twice
// over would exceed the admission cap.
function automatic loop_mode_e acq_edge_mode();
  string mode;
  if (!$value$plusargs("loop=%s", mode)) begin
    mode = "auto";
  end
  case (mode)
    "acq":        return LOOP_ACQ;
    "auto":       return LOOP_AUTO;
    "auto_gain1": return LOOP_AUTO_GAIN1;
    default:      fail($sformatf("+loop=%s, acq, auto or auto_gain1 expected", mode));
  endcase
  return LOOP_AUTO;
endfunction

// Search bin of a channel's offset, a fraction of the bin spacing of the
// fourth power (rate / (4 N D))
function automatic real acq_true_bin(input int unsigned channel);
  return acq_header(channel, "cfo_hz").atoreal() / stim[channel].symbol_rate_hz *
      real'(4 * SEARCH_N * SEARCH_D);
endfunction

// Seeds applied to a channel, as "symbol:bin" pairs
function automatic string acq_seed_list(input int unsigned channel);
  string text;
  int bin;
  text = "";
  foreach (board.trace[channel][k]) begin
    if (board.trace[channel][k].state.seeded && (k == 0 || !board.trace[channel][k-1].state.seeded))
        begin
      bin  = int'($signed(board.trace[channel][k].state.seed_bin));
      text = {text, $sformatf(" %0d:%0d", k, bin)};
    end
  end
  return text.len() == 0 ? " none" : text;
endfunction

// Every symbol is checked against the model; lock is reported, not required
task automatic test_acq_outcome();
  acq_start();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    $display(
        "OUTCOME ch%02d cfo_hz %s echoes %0d qam %0d qam_field %0d mode %s symbols %0d first_lock %s locks %0d losses %0d locked_at_end %0d declarations %0d",
        c, acq_header(c, "cfo_hz"), acq_header(c, "multipath") != "[]", stim[c].constellation,
        stim[c].cfg0[18:16], loop_mode_e'(stim[c].cfg0[21:20]), acq_beats[c],
        acq_first_lock[c] < 0 ? "none" : $sformatf("%0d", acq_first_lock[c]), acq_rises[c].size(),
        acq_falls[c].size(), acq_lock_shown[c], acq_declares(c));
  end
endtask

// Outcome of a capture-edge channel at the end of its stream, as stated in
// the algorithm specification: locked in AUTO and AUTO_GAIN1, whose
// integrators take up the offset, and not locked in ACQ, whose standing
// rotation is the whole offset
function automatic string acq_edge_expected(input int unsigned channel);
  return acq_start_mode[channel] == LOOP_ACQ ? "unlocked" : "locked";
endfunction

task automatic test_edge();
  string cfo;
  string seeds;
  string expected;
  string outcome;

  acq_start();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    seeds    = acq_seed_list(c);
    expected = acq_edge_expected(c);
    outcome  = acq_lock_shown[c] ? "locked" : "unlocked";
    $display(
        "OUTCOME ch%02d cfo_hz %s echoes %0d mode %s first_lock %s locks %0d declarations %0d true_bin %0.1f seeds%s expected %s outcome %s",
        c, acq_header(c, "cfo_hz"), acq_header(c, "multipath") != "[]", acq_start_mode[c].name(),
        acq_first_lock[c] < 0 ? "none" : $sformatf("%0d", acq_first_lock[c]), acq_rises[c].size(),
        acq_declares(c), acq_true_bin(c), seeds, expected, outcome);
    if (expected != outcome) begin
      cfo = acq_header(c, "cfo_hz");
      acq_fail($sformatf(
               "channel %0d (%s, %s Hz): %s at the end, %s expected",
               c,
               acq_start_mode[c].name(),
               cfo,
               outcome,
               expected
               ));
    end
  end
endtask

// Lock budget of a constellation: 16- to 64-QAM within ACQ_LOCK_LIMIT
// symbols, 128- and 256-QAM within twice that
function automatic longint unsigned acq_qam_budget(input int unsigned constellation);
  return constellation > 64 ? 2 * ACQ_LOCK_LIMIT : ACQ_LOCK_LIMIT;
endfunction

// Every channel must lock within its budget, and no plateau or timeout
// declaration may restart it before that lock. Declarations are counted.
task automatic test_qam_set();
  bit unlocked;
  longint declared;
  longint unsigned early;
  string rule;

  acq_start();
  do begin
    @(tick);
    unlocked = 1'b0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (stim[c] != null && acq_first_lock[c] < 0) begin
        unlocked = 1'b1;
      end
    end
  end while (unlocked && !source.done());
  search_stop_sources();
  acq_finish();
  for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
    if (stim[c] == null) begin
      continue;
    end
    early = 0;
    declared = acq_next_declare(c, 0);
    while (declared >= 0 && (acq_first_lock[c] < 0 || declared < acq_first_lock[c])) begin
      early++;
      rule = lock_rule(c, 64'(declared));
      $display("MEASURE ch%02d declaration before lock at %0d by %s", c, declared, rule);
      if (rule inside {"plateau", "saturation_or_timeout"}) begin
        acq_fail($sformatf(
                 "channel %0d (%0d-QAM) restarted at symbol %0d by %s",
                 c,
                 stim[c].constellation,
                 declared,
                 rule
                 ));
      end
      declared = acq_next_declare(c, 64'(declared) + 1);
    end
    $display(
        "OUTCOME ch%02d qam %0d cfo_hz %s first_lock %0d budget %0d declarations %0d before_lock %0d",
        c, stim[c].constellation, acq_header(c, "cfo_hz"), acq_first_lock[c], acq_qam_budget(
        stim[c].constellation), acq_declares(c), early);
    if (acq_first_lock[c] < 0 || acq_first_lock[c] > longint'(acq_qam_budget(
            stim[c].constellation
        ))) begin
      acq_fail($sformatf(
               "channel %0d (%0d-QAM) did not lock within %0d symbols",
               c,
               stim[c].constellation,
               acq_qam_budget(
                   stim[c].constellation
               )
               ));
    end
  end
endtask

task automatic acq_test(output bit handled);
  handled = 1'b1;
  case (test_name)
    "acquire", "acquire16": test_acquire();
    "false_lock": test_false_lock();
    "false_acq": test_false_acq();
    "mode_change": test_mode_change();
    "paper": test_paper();
    "ser": test_ser();
    "edge": test_edge();
    "qam": test_acq_outcome();
    "qam_set": test_qam_set();
    "false_hiqam": test_false_hiqam();
    default: lock_test(handled);
  endcase
  if (handled && acq_failures != 0) begin
    fail($sformatf("%0d acquisition checks failed", acq_failures));
  end
endtask
/* verilator lint_on UNUSEDSIGNAL */
