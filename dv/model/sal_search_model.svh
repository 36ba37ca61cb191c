// ============================================================================
// sal_search_model.svh: frequency search model, fourth power to seed
// ============================================================================

// Fourth power of one symbol, one bit wider than FOURTH_W because a ring of
// weight -1 negates -32768
typedef struct packed {
  logic signed [FOURTH_W:0] q;
  logic signed [FOURTH_W:0] i;
} search_fourth_t;

typedef cplx_t search_vector_t[SEARCH_N];
typedef capture_entry_t search_capture_t[SEARCH_N];
typedef longint unsigned search_power_t[SEARCH_N];

class sal_search_model;

  // ==========================================================================
  // Constants of the algorithm specification
  // ==========================================================================
  localparam int unsigned POINTS = 256;
  localparam int unsigned STAGES = 8;
  localparam int unsigned HALF = POINTS / 2;
  localparam int unsigned CAPTURE_ROUND = 5;
  localparam int unsigned ENTRY_BITS = 8;
  localparam int unsigned SUM_BITS = 18;
  localparam int unsigned LOAD_SHIFT = 7;
  localparam int unsigned SAMPLE_BITS = 16;
  localparam int unsigned TWIDDLE_ROUND = 15;
  localparam int unsigned SEED_BIN_SHIFT = 12;
  localparam int unsigned ANGLE_BITS = 24;
  localparam longint RING_MAX = 63;
  localparam real PI = 3.14159265358979323846;

  // Ring index scale and ring weights from ring 0 upwards, indexed by code
  localparam longint RING_SCALE[5] = '{66, 131, 275, 537, 1115};
  localparam string RING_WEIGHTS[5] = '{
      "-+-",
      "-+-+-",
      "-+-+-0+-0-00-",
      "-+-+-0+-0-++--0+-0-00-",
      "-+-+-0+-0-++--0+-0-0-++0+-0-++--00-0-0-000--00000-000000-"
  };

  // ==========================================================================
  // Twiddles
  // ==========================================================================
  // Computed here from the definition, never copied from the design's table.
  static longint twiddle_re    [HALF];
  static longint twiddle_im    [HALF];
  static bit     twiddles_ready        = 1'b0;

  static function void make_twiddles();
    real angle;
    if (twiddles_ready) begin
      return;
    end
    for (int k = 0; k < HALF; k++) begin
      angle = 2.0 * PI * real'(k) / real'(POINTS);
      twiddle_re[k] = longint'(16384.0 * $cos(angle));
      twiddle_im[k] = longint'(-16384.0 * $sin(angle));
    end
    twiddles_ready = 1'b1;
  endfunction

  static function void twiddle(input int unsigned k, output longint wr, output longint wi);
    make_twiddles();
    wr = twiddle_re[k];
    wi = twiddle_im[k];
  endfunction

  // ==========================================================================
  // Fourth power and ring weight
  // ==========================================================================
  static function int ring_weight(input int unsigned code, input int unsigned ring);
    string weights;
    weights = RING_WEIGHTS[code];
    if (ring >= weights.len()) begin
      return 0;
    end
    case (weights[ring])
      "+": return 1;
      "-": return -1;
      default: return 0;
    endcase
  endfunction

  static function int unsigned ring_index(input longint magnitude, input int unsigned code);
    longint ring;
    ring = ((magnitude >> 12) * RING_SCALE[code] + (ONE <<< 18)) >> 20;
    return int'(ring > RING_MAX ? RING_MAX : ring);
  endfunction

  // Codes above 256-QAM take the 16-QAM constants. Every weight is 1 unless
  // ring is set (SEARCH_RING).
  static function search_fourth_t fourth_power(input cplx_t z, input qam_e qam, input bit ring);
    int unsigned code;
    longint zi, zq, p_i, p_q, m, si, sq, fi, fq, w;
    search_fourth_t v;
    code = qam_code(qam);
    zi = sext(64'(z.i), Z_W);
    zq = sext(64'(z.q), Z_W);

    p_i = zi * zi - zq * zq;
    p_q = 2 * zi * zq;
    m = zi * zi + zq * zq;
    si = sat(round_sh(p_i, 13), 18);
    sq = sat(round_sh(p_q, 13), 18);
    fi = sat(round_sh(si * si - sq * sq, 18), 16);
    fq = sat(round_sh(2 * si * sq, 18), 16);

    w = ring ? longint'(ring_weight(code, ring_index(m, code))) : 1;
    v.i = (FOURTH_W + 1)'(w * fi);
    v.q = (FOURTH_W + 1)'(w * fq);
    return v;
  endfunction

  // ==========================================================================
  // Capture
  // ==========================================================================
  // One of the first three symbols of an entry added to the capture sum,
  // whose 18 bits hold three weighted values
  static function capture_sum_t accumulate(input capture_sum_t sum, input search_fourth_t v);
    capture_sum_t total;
    total.i =
        SUM_BITS'(wrap_s(sext(64'(sum.i), SUM_BITS) + sext(64'(v.i), FOURTH_W + 1), SUM_BITS));
    total.q =
        SUM_BITS'(wrap_s(sext(64'(sum.q), SUM_BITS) + sext(64'(v.q), FOURTH_W + 1), SUM_BITS));
    return total;
  endfunction

  static function capture_entry_t entry(input capture_sum_t sum);
    capture_entry_t e;
    e.i = ENTRY_BITS'(sat(round_sh(sext(64'(sum.i), SUM_BITS), CAPTURE_ROUND), ENTRY_BITS));
    e.q = ENTRY_BITS'(sat(round_sh(sext(64'(sum.q), SUM_BITS), CAPTURE_ROUND), ENTRY_BITS));
    return e;
  endfunction

  // The fourth symbol's sum can reach 2^17, so it is rounded at full
  // precision rather than wrapped into the 18-bit capture sum.
  static function capture_entry_t last_entry(input capture_sum_t sum, input search_fourth_t v);
    longint         total_i;
    longint         total_q;
    capture_entry_t e;
    total_i = sext(64'(sum.i), SUM_BITS) + sext(64'(v.i), FOURTH_W + 1);
    total_q = sext(64'(sum.q), SUM_BITS) + sext(64'(v.q), FOURTH_W + 1);
    e.i = ENTRY_BITS'(sat(round_sh(total_i, CAPTURE_ROUND), ENTRY_BITS));
    e.q = ENTRY_BITS'(sat(round_sh(total_q, CAPTURE_ROUND), ENTRY_BITS));
    return e;
  endfunction

  // Entry j of a capture word sits in bits 16j + 15 : 16j.
  static function capture_entry_t word_entry(input logic [63:0] word, input int unsigned j);
    return capture_entry_t'(word[16*j+:16]);
  endfunction

  // ==========================================================================
  // FFT
  // ==========================================================================
  static function void butterfly(inout search_vector_t x, input int unsigned p,
                                 input int unsigned h, input int unsigned k);
    longint ai, aq, bi, bq, ti, tq, wr, wi;
    ai = sext(64'(x[p].i), SAMPLE_BITS);
    aq = sext(64'(x[p].q), SAMPLE_BITS);
    bi = sext(64'(x[p+h].i), SAMPLE_BITS);
    bq = sext(64'(x[p+h].q), SAMPLE_BITS);
    twiddle(k, wr, wi);

    x[p].i = SAMPLE_BITS'((ai + bi + 1) >>> 1);
    x[p].q = SAMPLE_BITS'((aq + bq + 1) >>> 1);

    ti = ai - bi;
    tq = aq - bq;
    x[p+h].i = SAMPLE_BITS'(sat(round_sh(ti * wr - tq * wi, TWIDDLE_ROUND), SAMPLE_BITS));
    x[p+h].q = SAMPLE_BITS'(sat(round_sh(ti * wi + tq * wr, TWIDDLE_ROUND), SAMPLE_BITS));
  endfunction

  // In place, stage by stage; x[i] ends holding bin bitrev8(i).
  static function void fft(inout search_vector_t x);
    int unsigned h, p, k;
    for (int unsigned st = 0; st < STAGES; st++) begin
      h = HALF >> st;
      for (int unsigned j = 0; j < HALF; j++) begin
        p = ((j >> (7 - st)) << (8 - st)) | (j & (h - 1));
        k = (j & (h - 1)) << st;
        butterfly(x, p, h, k);
      end
    end
  endfunction

  static function int unsigned bitrev8(input int unsigned index);
    logic [7:0] bits;
    logic [7:0] reversed;
    bits = 8'(index);
    for (int b = 0; b < 8; b++) begin
      reversed[b] = bits[7-b];
    end
    return int'(reversed);
  endfunction

  // ==========================================================================
  // Peak and seed
  // ==========================================================================
  static function void load(input search_capture_t entries, output search_vector_t x);
    for (int n = 0; n < POINTS; n++) begin
      x[n].i = SAMPLE_BITS'(sext(64'(entries[n].i), ENTRY_BITS) <<< LOAD_SHIFT);
      x[n].q = SAMPLE_BITS'(sext(64'(entries[n].q), ENTRY_BITS) <<< LOAD_SHIFT);
    end
  endfunction

  // Bin powers in natural order, bin b at index b mod 256
  static function void spectrum(input search_capture_t entries, output search_power_t power);
    search_vector_t x;
    longint xi, xq;
    load(entries, x);
    fft(x);
    for (int unsigned i = 0; i < POINTS; i++) begin
      xi = sext(64'(x[i].i), SAMPLE_BITS);
      xq = sext(64'(x[i].q), SAMPLE_BITS);
      power[bitrev8(i)] = longint'(xi * xi + xq * xq);
    end
  endfunction

  // Of equal powers the smaller signed bin wins, so bins are visited from
  // -128 upwards and only a strictly larger power takes over.
  static function bin_t peak(input search_capture_t entries, output longint unsigned peak_power);
    search_power_t power;
    int            best;
    int unsigned   index;
    spectrum(entries, power);
    best = -int'(HALF);
    peak_power = power[HALF];
    for (int b = -int'(HALF) + 1; b < int'(HALF); b++) begin
      index = int'(8'(b));
      if (power[index] > peak_power) begin
        best = b;
        peak_power = power[index];
      end
    end
    return bin_t'(best);
  endfunction

  static function logic [ANGLE_BITS-1:0] seed(input bin_t bin);
    return ANGLE_BITS'(wrap_u(sext(64'(bin), 8) <<< SEED_BIN_SHIFT, ANGLE_BITS));
  endfunction

endclass
