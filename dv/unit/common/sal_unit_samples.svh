// ============================================================================
// sal_unit_samples.svh: two-samples-per-symbol QAM source for unit testbenches
// ============================================================================

// Included after the including module imports sal_pkg and declares
// SOURCE_CHANNELS. The including module sets the shape of each channel.
typedef logic [$clog2(SOURCE_CHANNELS)-1:0] source_channel_t;

real amplitude[SOURCE_CHANNELS];
real noise[SOURCE_CHANNELS];
int unsigned levels[SOURCE_CHANNELS];
int symbol_i[SOURCE_CHANNELS];
int symbol_q[SOURCE_CHANNELS];
bit on_time_next[SOURCE_CHANNELS];

function automatic real gaussian();
  real sum;
  sum = 0.0;
  for (int k = 0; k < 12; k++) begin
    sum += real'($urandom_range(65535)) / 65536.0;
  end
  return sum - 6.0;
endfunction

function automatic int clip16(input real value);
  if (value > 32767.0) begin
    return 32767;
  end
  if (value < -32768.0) begin
    return -32768;
  end
  return $rtoi(value);
endfunction

function automatic int random_level(input int unsigned count);
  return 2 * int'($urandom_range(count - 1)) - int'(count) + 1;
endfunction

// Two samples per symbol: the symbol itself, then halfway to the next one.
// One sample in a thousand is replaced by a random value on I.
function automatic sample_t next_sample(input source_channel_t channel);
  real     value_i;
  real     value_q;
  int      next_i;
  int      next_q;
  real     unit;
  sample_t sample;
  unit = amplitude[channel] / real'(levels[channel]);
  if (on_time_next[channel]) begin
    value_i = unit * real'(symbol_i[channel]);
    value_q = unit * real'(symbol_q[channel]);
  end else begin
    next_i = random_level(levels[channel]);
    next_q = random_level(levels[channel]);
    value_i = unit * real'(symbol_i[channel] + next_i) / 2.0;
    value_q = unit * real'(symbol_q[channel] + next_q) / 2.0;
    symbol_i[channel] = next_i;
    symbol_q[channel] = next_q;
  end
  on_time_next[channel] = !on_time_next[channel];
  value_i += noise[channel] * gaussian();
  value_q += noise[channel] * gaussian();
  if ($urandom_range(999) == 0) begin
    value_i = real'($urandom_range(65535)) - 32768.0;
  end
  sample.i = SAMPLE_W'(clip16(value_i));
  sample.q = SAMPLE_W'(clip16(value_q));
  return sample;
endfunction
