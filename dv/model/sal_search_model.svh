// ============================================================================
// sal_search_model.svh: frequency search model, fourth power to seed
// ============================================================================

// Weighted fourth power, one bit wider than FOURTH_W for a negated -32768
typedef struct packed {
  logic signed [FOURTH_W:0] q;
  logic signed [FOURTH_W:0] i;
} search_fourth_t;

typedef cplx_t search_vector_t[SEARCH_N];
typedef capture_entry_t search_capture_t[SEARCH_N];

class sal_search_model;

  // ==========================================================================
  // Fourth power and ring weight
  // ==========================================================================
  static function longint ring_weight(input int unsigned code, input longint ring);
    if (ring < longint'(NUM_RINGS)) begin
      case (QAM_RING_SIGN[code][ring])
        2'b01:   return 1;
        2'b11:   return -1;
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  static function search_fourth_t fourth_power(input cplx_t z, input qam_e qam);
    search_fourth_t value;
    int unsigned code;
    longint z_i;
    longint z_q;
    longint s_i;
    longint s_q;
    longint ring;
    longint weight;
    code = qam_code(qam);
    z_i = sext(64'(z.i), Z_W);
    z_q = sext(64'(z.q), Z_W);
    s_i = sat(round_sh(z_i * z_i - z_q * z_q, 13), 18);
    s_q = sat(round_sh(2 * z_i * z_q, 13), 18);
    ring = clamp(
        ((((z_i * z_i + z_q * z_q) >>> 12) * zext(
            64'(QAM_RING_K[code]), RING_K_W
        )) + (ONE <<< 18)) >>> 20,
        0,
        longint'(NUM_RINGS) - 1
    );
    weight = ring_weight(code, ring);
    value.i = (FOURTH_W + 1)'(weight * sat(round_sh(s_i * s_i - s_q * s_q, 18), FOURTH_W));
    value.q = (FOURTH_W + 1)'(weight * sat(round_sh(2 * s_i * s_q, 18), FOURTH_W));
    return value;
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================
  static function capture_sum_t accumulate(input capture_sum_t sum, input search_fourth_t value);
    capture_sum_t total;
    total.i = CAPTURE_SUM_W'(sext(64'(sum.i), CAPTURE_SUM_W) + sext(64'(value.i), FOURTH_W + 1));
    total.q = CAPTURE_SUM_W'(sext(64'(sum.q), CAPTURE_SUM_W) + sext(64'(value.q), FOURTH_W + 1));
    return total;
  endfunction

  static function capture_entry_t entry(input capture_sum_t sum);
    capture_entry_t value;
    value.i = CAPTURE_W'(sat(round_sh(sext(64'(sum.i), CAPTURE_SUM_W), CAPTURE_SHIFT), CAPTURE_W));
    value.q = CAPTURE_W'(sat(round_sh(sext(64'(sum.q), CAPTURE_SUM_W), CAPTURE_SHIFT), CAPTURE_W));
    return value;
  endfunction

  // ==========================================================================
  // FFT
  // ==========================================================================
  static function void fft(inout search_vector_t x);
    real    angle;
    longint twiddle_re;
    longint twiddle_im;
    longint a_i;
    longint a_q;
    longint b_i;
    longint b_q;
    int unsigned span;
    int unsigned p;
    int unsigned k;
    for (int unsigned stage = 0; stage < 8; stage++) begin
      span = (SEARCH_N / 2) >> stage;
      for (int unsigned j = 0; j < SEARCH_N / 2; j++) begin
        p = ((j >> (7 - stage)) << (8 - stage)) | (j & (span - 1));
        k = (j & (span - 1)) << stage;
        angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(SEARCH_N);
        twiddle_re = longint'(16384.0 * $cos(angle));
        twiddle_im = longint'(-16384.0 * $sin(angle));
        a_i = sext(64'(x[p].i), FFT_W);
        a_q = sext(64'(x[p].q), FFT_W);
        b_i = sext(64'(x[p+span].i), FFT_W);
        b_q = sext(64'(x[p+span].q), FFT_W);
        x[p].i = FFT_W'((a_i + b_i + 1) >>> 1);
        x[p].q = FFT_W'((a_q + b_q + 1) >>> 1);
        x[p+span].i =
            FFT_W'(sat(round_sh((a_i - b_i) * twiddle_re - (a_q - b_q) * twiddle_im, 15), FFT_W));
        x[p+span].q =
            FFT_W'(sat(round_sh((a_i - b_i) * twiddle_im + (a_q - b_q) * twiddle_re, 15), FFT_W));
      end
    end
  endfunction

  // ==========================================================================
  // Peak and seed
  // ==========================================================================
  static function bin_t peak(input search_capture_t entries, output longint unsigned peak_power);
    search_vector_t x;
    longint unsigned power[SEARCH_N];
    logic [7:0] index;
    bin_t best;
    for (int n = 0; n < SEARCH_N; n++) begin
      x[n].i = FFT_W'(sext(64'(entries[n].i), CAPTURE_W) <<< FFT_IN_SHIFT);
      x[n].q = FFT_W'(sext(64'(entries[n].q), CAPTURE_W) <<< FFT_IN_SHIFT);
    end
    fft(x);
    for (int n = 0; n < SEARCH_N; n++) begin
      index = {<<{8'(n)}};
      power[index] = longint'(sext(64'(x[n].i), FFT_W) * sext(64'(x[n].i), FFT_W) +
                              sext(64'(x[n].q), FFT_W) * sext(64'(x[n].q), FFT_W));
    end
    best = bin_t'(-128);
    peak_power = power[128];
    for (int b = -127; b < 128; b++) begin
      if (power[8'(b)] > peak_power) begin
        best = bin_t'(b);
        peak_power = power[8'(b)];
      end
    end
    return best;
  endfunction

  static function logic [PHASE_W-1:0] seed(input bin_t bin);
    return PHASE_W'(wrap_u(sext(64'(bin), SEARCH_N_W) <<< SEED_SHIFT, PHASE_W));
  endfunction

endclass
