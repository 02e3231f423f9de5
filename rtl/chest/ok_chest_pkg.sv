package ok_chest_pkg;
  import ok_pkg::*;

  // phasors
  localparam int PHASE_BITS = 11;
  localparam int PHASOR_W = 16;
  localparam int PHASOR_FRAC = 14;

  // least squares and combining
  localparam int V_W = BIN_W + 2;
  localparam int ROT_W = 26;
  localparam int COPY_FRAC = 7;
  localparam int COPY_W = 24;
  // |H1| < 2^23 and |H2| <= 2^24 in 7 fraction bits, so their sum and difference fit 26 bits
  localparam int SUM_W = 26;

  // smoothing
  localparam int COEF_W = 8;
  localparam int FIR_TAPS = 2 * SMOOTH_TAPS - 1;
  // a turned sum stays below 2^26, so its 28-bit saturation never acts
  localparam int FLAT_W = 27;
  localparam int SMOOTH_W = 28;
  localparam int STORE_FRAC = 8;

  // noise and SNR
  localparam int STAT_W = 18;
  localparam int ACC_W = 50;
  localparam int MANT_W = 16;
  localparam int SEED_BITS = 7;

  // sync-word taps
  localparam int CIR_FRAC = 8;
  localparam int CIR_W = 32;
  localparam int REFRESH_FRAC = 8;
  localparam int REFRESH_FIX_W = 27;

  // equalizer reads for a forwarded bin arrive within this many cycles
  localparam int STORE_GUARD = 16;

  localparam int STORE_W = NANT * 2 * FP16_W;

  // binary16 converters shared by copy 1, copy 2 and the refresh
  localparam int CONVERT_PARTS = 2 * NANT;
  localparam int CONVERT_W = SMOOTH_W;

  typedef struct packed {
    logic signed [V_W-1:0] re;
    logic signed [V_W-1:0] im;
  } v_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
  } sum_t;

  typedef struct packed {
    logic signed [PHASOR_W-1:0] re;
    logic signed [PHASOR_W-1:0] im;
  } phasor_t;

  typedef struct packed {
    logic signed [STAT_W-1:0] re;
    logic signed [STAT_W-1:0] im;
  } stat_t;

endpackage
