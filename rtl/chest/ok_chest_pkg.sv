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
  localparam int SUM_W = 28;

  // smoothing
  localparam int COEF_W = 8;
  localparam int FIR_TAPS = 2 * SMOOTH_TAPS - 1;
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
