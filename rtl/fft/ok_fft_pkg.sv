package ok_fft_pkg;

  import ok_pkg::*;

  // block position counters saturate at POSITION_IDLE between jobs
  localparam int POSITION_W = 12;
  localparam logic [POSITION_W-1:0] POSITION_IDLE = '1;

  // RAM delay lines and their read-ahead
  // used by the checker only
  /* verilator lint_off UNUSEDPARAM */
  localparam int RAM_LINES = 4;
  /* verilator lint_on UNUSEDPARAM */
  localparam int READ_AHEAD = 4;
  localparam int READ_AHEAD_W = $clog2(READ_AHEAD + 1);

  // engine widths
  localparam int ENGINE_IN_W = DERO_W;
  localparam int TWIDDLE_W = 16;
  localparam int TWIDDLE_FRAC = 14;
  localparam int TWIDDLE_INDEX_W = LOG2N_MAX;

  // twiddles reach the multipliers as radix-4 digits from -2 to 2
  localparam int TWIDDLE_DIGITS = TWIDDLE_W / 2;

  typedef struct packed {
    logic [TWIDDLE_DIGITS-1:0] negative;
    logic [TWIDDLE_DIGITS-1:0] one;
    logic [TWIDDLE_DIGITS-1:0] two;
  } twiddle_digits_t;

  function automatic twiddle_digits_t booth_digits(logic signed [TWIDDLE_W-1:0] value);
    twiddle_digits_t digits;
    logic [TWIDDLE_W:0] bits;
    logic [2:0] triple;
    bits = {value, 1'b0};
    for (int i = 0; i < TWIDDLE_DIGITS; i++) begin
      triple = bits[2*i+:3];
      {digits.negative[i], digits.one[i], digits.two[i]} = booth_digit(triple);
    end
    return digits;
  endfunction

  // every digit negated, a zero digit included, which still adds zero
  function automatic twiddle_digits_t negate_digits(twiddle_digits_t digits);
    twiddle_digits_t result;
    result = digits;
    result.negative = ~digits.negative;
    return result;
  endfunction

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_WRITING,
    SLOT_FULL
  } slot_state_e;

  function automatic logic [BIN_IDX_W-1:0] bit_reverse(logic [BIN_IDX_W-1:0] value,
                                                       logic [LOG2N_W-1:0] log2n);
    logic [BIN_IDX_W-1:0] mirrored;
    for (int i = 0; i < BIN_IDX_W; i++) begin
      mirrored[i] = value[BIN_IDX_W-1-i];
    end
    return mirrored >> (LOG2N_W'(LOG2N_MAX) - log2n);
  endfunction

endpackage
