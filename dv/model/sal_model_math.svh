// ============================================================================
// sal_model_math.svh: integer helpers and constants of the model
// ============================================================================

// Every model value is a longint, so no operand width or signedness leaks in
// from the design package.
localparam longint ONE = 64'sd1;

// ============================================================================
// Rounding, saturation and wrap
// ============================================================================
function automatic longint round_sh(input longint value, input int unsigned shift);
  if (shift == 0) begin
    return value;
  end
  return (value + (ONE <<< (shift - 1))) >>> shift;
endfunction

function automatic longint clamp(input longint value, input longint low, input longint high);
  if (value < low) begin
    return low;
  end
  if (value > high) begin
    return high;
  end
  return value;
endfunction

function automatic longint sat(input longint value, input int unsigned width);
  return clamp(value, -(ONE <<< (width - 1)), (ONE <<< (width - 1)) - 1);
endfunction

function automatic bit is_clamped(input longint value, input int unsigned width);
  return sat(value, width) != value;
endfunction

function automatic longint wrap_u(input longint value, input int unsigned width);
  return value & ((ONE <<< width) - 1);
endfunction

function automatic longint wrap_s(input longint value, input int unsigned width);
  longint low_bits;
  low_bits = wrap_u(value, width);
  if (low_bits >= (ONE <<< (width - 1))) begin
    low_bits -= ONE <<< width;
  end
  return low_bits;
endfunction

function automatic longint sext(input logic [63:0] bits, input int unsigned width);
  return wrap_s(longint'(bits), width);
endfunction

function automatic longint zext(input logic [63:0] bits, input int unsigned width);
  return wrap_u(longint'(bits), width);
endfunction

// ============================================================================
// Algorithm constants
// ============================================================================
localparam int unsigned MODEL_TAPS = 48;
localparam int unsigned MODEL_STAGES = 14;
localparam longint CORDIC_START = 64'sd39797;
localparam longint FARROW_DIVIDE = 64'sd10923;
localparam longint TAP_UNITY = 64'sd65536;
localparam longint GAIN_UNITY = 64'sd16384;
localparam longint TR_INTEG_LIMIT_MODEL = ONE <<< 24;
localparam longint TR_STEP_LIMIT_MODEL = ONE <<< 28;

localparam longint ATAN_TABLE[MODEL_STAGES] = '{
    8192,
    4836,
    2555,
    1297,
    651,
    326,
    163,
    81,
    41,
    20,
    10,
    5,
    3,
    1
};

// Levels, grid unit, beta, first missing level (0 for none) and fold level,
// indexed by constellation code
localparam longint QAM_L[5] = '{4, 6, 8, 12, 16};
localparam longint QAM_G[5] = '{2862, 2024, 1397, 1000, 694};
localparam longint QAM_B[5] = '{7155, 8096, 7334, 7455, 7374};
localparam longint QAM_CORNER[5] = '{0, 5, 0, 9, 0};
localparam longint QAM_FOLD[5] = '{0, 3, 0, 7, 0};

localparam longint QAM_PWR_SHIFT_MODEL[5] = '{11, 10, 9, 8, 7};
localparam longint QAM_VAR_SHIFT_MODEL[5] = '{0, 0, 1, 2, 3};

// Trial sine and cosine times pi, for the turn by the gain-one lag
localparam longint TRIAL_KS = 64'sd31812;
localparam longint TRIAL_KC = 64'sd97905;

// Reserved constellation codes slice as 16-QAM
function automatic int unsigned qam_code(input qam_e qam);
  return int'(qam) < 5 ? int'(qam) : 0;
endfunction
