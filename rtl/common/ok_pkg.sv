package ok_pkg;

  // antennas and sample formats
  localparam int unsigned NANT = 2;
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned INDEX_W = 32;
  localparam int unsigned DERO_W = 16;
  localparam int unsigned BIN_W = 18;
  localparam int unsigned EQ_W = 16;
  // scale of eq_t, named by the chapters and no longer read by any unit
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned EQ_FRAC = 12;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned WEIGHT_W = 16;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned LLR_PER_BEAT = 8;
  localparam int unsigned PHASE_W = 32;
  localparam int unsigned FP16_W = 16;
  localparam int unsigned GAIN_W = 7;
  localparam int unsigned CORR_W = 36;
  localparam int unsigned SYNC_CORR_W = 24;

  // mode ranges
  localparam int unsigned LOG2N_MIN = 6;
  localparam int unsigned LOG2N_MAX = 11;
  localparam int unsigned NMAX = 1 << LOG2N_MAX;
  localparam int unsigned BIN_IDX_W = LOG2N_MAX;
  localparam int unsigned LOG2N_W = 4;
  localparam int unsigned GUARD_W = 10;
  localparam int unsigned REPEAT_W = 10;
  localparam int unsigned REPEAT_MIN = 16;
  localparam int unsigned REPEAT_MAX = 512;
  localparam int unsigned NSYM_W = 16;
  localparam int unsigned NDATA_W = 12;
  localparam int unsigned NPILOT_W = 9;
  localparam int unsigned PILOT_MAX = 256;
  localparam int unsigned SYNC_LEN_W = 8;
  localparam int unsigned SYNC_LEN_MIN = 31;
  localparam int unsigned SYNC_LEN_MAX = 255;
  localparam int unsigned SYNC_PERIOD_W = 7;
  localparam int unsigned SYNC_PERIOD_MAX = 64;
  localparam int unsigned REFRESH_W = 5;
  localparam int unsigned REFRESH_MAX = 16;
  localparam int unsigned AVG_WEIGHT_W = 3;
  localparam int unsigned AVG_WEIGHT_MAX = 5;
  localparam int unsigned SYNC_CHANGE_W = 4;
  localparam int unsigned LTS_REF_TAPS = 64;
  localparam int unsigned CIR_TAPS = 32;
  localparam int unsigned SYNC_MATRIX_SIZE = CIR_TAPS * CIR_TAPS;
  localparam int unsigned SYNC_LANES = 4;
  localparam int unsigned SYNC_WORDS = SYNC_MATRIX_SIZE / SYNC_LANES;
  localparam int unsigned SYNC_MIN_PATH_RATIO = 80;
  localparam int unsigned SYNC_MAX_PATH_RATIO = 144;
  localparam int unsigned SYNC_DEAD_ZONE = 2;
  localparam int unsigned SYNC_PRE_TAPS = 2;
  // correlation start, product and set, less the refresh job and the quarter of the word, in samples
  localparam int unsigned SYNC_SLOT_BASE = 182 + (1024 / SYNC_LANES + 110) / 4;
  localparam int unsigned SMOOTH_TAPS = 4;
  localparam int unsigned BURST_ID_W = 8;
  localparam int unsigned OPEN_COUNT_W = 4;
  localparam int unsigned OPEN_BURSTS_MAX = (1 << OPEN_COUNT_W) - 1;
  // bursts the framer keeps between the acquisition half and the plan half
  localparam int unsigned HANDOVER_DEPTH = 8;
  localparam int unsigned RECIP_W = 25;

  // ring buffer
  localparam int unsigned RING_DEPTH = 4096;
  localparam int unsigned RING_PACK = 4;
  localparam int unsigned RING_SPAN = RING_DEPTH - RING_PACK;
  localparam int unsigned RING_COUNT_W = 13;

  // sample timing
  localparam int unsigned CYCLES_PER_SAMPLE = 4;

  // register port
  localparam int unsigned PADDR_W = 17;
  localparam int unsigned CFG_RD_LATENCY = 2;
  localparam int unsigned STORE_RD_LATENCY = 3;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BURST_ID_W-1:0] burst_id_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [DERO_W-1:0] re;
    logic signed [DERO_W-1:0] im;
  } dero_t;

  typedef struct packed {
    logic signed [BIN_W-1:0] re;
    logic signed [BIN_W-1:0] im;
  } bin_t;

  typedef struct packed {
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
  } eq_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  typedef struct packed {
    logic [FP16_W-1:0] re;
    logic [FP16_W-1:0] im;
  } fp16c_t;

  typedef enum logic [2:0] {
    CONST_BPSK   = 3'd0,
    CONST_QPSK   = 3'd1,
    CONST_QAM16  = 3'd2,
    CONST_QAM64  = 3'd3,
    CONST_QAM256 = 3'd4
  } const_e;

  typedef enum logic [2:0] {
    JOB_LTS_SEARCH   = 3'd0,
    JOB_LTS1         = 3'd1,
    JOB_LTS2         = 3'd2,
    JOB_DATA         = 3'd3,
    JOB_SYNC_CORR    = 3'd4,
    JOB_SYNC_REFRESH = 3'd5,
    JOB_END          = 3'd7
  } job_type_e;

  typedef enum logic [1:0] {
    END_DONE   = 2'd0,
    END_ABORT  = 2'd1,
    END_REJECT = 2'd2
  } end_kind_e;

  typedef enum logic [2:0] {
    BANK_FREE      = 3'd0,
    BANK_STAGED    = 3'd1,
    BANK_COMMITTED = 3'd2,
    BANK_ACTIVE    = 3'd3,
    BANK_DRAINING  = 3'd4
  } bank_state_e;

  typedef enum logic [1:0] {
    BIN_ALL   = 2'd0,
    BIN_PILOT = 2'd1,
    BIN_DATA  = 2'd2
  } bin_kind_e;

  // travels with every job, bin, symbol and LLR beat
  typedef struct packed {
    burst_id_t burst_id;
    logic bank;
    job_type_e job_type;
    logic [NSYM_W-1:0] symbol;
    logic [LOG2N_W-1:0] log2n;
    logic two_ant;
    logic last;
    logic poison;
    end_kind_e end_kind;
  } job_header_t;

  // one configuration bank as the datapath sees it
  typedef struct packed {
    logic [LOG2N_W-1:0] log2n;
    logic two_ant;
    const_e constellation;
    logic [GUARD_W-1:0] guard;
    logic [REPEAT_W-1:0] repeat_len;
    logic [NSYM_W-1:0] nsym;
    logic [NDATA_W-1:0] ndata;
    logic [NPILOT_W-1:0] npilot;
    logic [NDATA_W-1:0] lts_used;
    logic [SYNC_LEN_W-1:0] sync_len;
    logic [SYNC_PERIOD_W-1:0] sync_period;
    logic [REFRESH_W-1:0] refresh_period;
    logic [15:0] sync_quality;
    logic [GUARD_W-1:0] backoff;
    logic [FP16_W-1:0] det_threshold;
    logic [9:0] rise_dwell;
    logic [9:0] fall_dwell;
    logic [31:0] min_power;
    logic [15:0] fall_timeout;
    logic [15:0] peak_quality;
    logic [7:0] first_path_ratio;
    logic [GUARD_W-1:0] first_path_span;
    logic smooth_en;
    logic [SMOOTH_TAPS-1:0][7:0] smooth_coef;
    logic [AVG_WEIGHT_W-1:0] avg_weight;
    logic [SYNC_CHANGE_W-1:0] sync_change_shift;
    logic [15:0] llr_scale;
    logic freq_loop_en;
    logic time_loop_en;
    logic [3:0] freq_kp_shift;
    logic [3:0] freq_ki_shift;
    logic [3:0] time_kp_shift;
    logic [3:0] time_ki_shift;
    logic [LTS_REF_TAPS-1:0][1:0] lts_ref;
    logic [SYNC_LEN_MAX-1:0] sync_chips;
    logic [RECIP_W-1:0] repeat_recip;
    logic [RECIP_W-1:0] lts_used_recip;
  } mode_t;

  // settings that are not banked
  typedef struct packed {
    logic dc_enable;
    logic [3:0] dc_shift;
    logic agc_enable;
    logic [3:0] power_log2;
    logic [15:0] agc_target;
    logic [3:0] agc_deadband;
    logic [3:0] agc_hysteresis;
    logic [3:0] agc_step_max;
    logic [11:0] agc_settle;
    logic [GAIN_W-1:0] gain_init;
    logic [GAIN_W-1:0] gain_min;
    logic [GAIN_W-1:0] gain_max;
    logic [SAMPLE_W-2:0] clip_level;
    logic [3:0] clip_count;
    logic [3:0] clip_step;
  } global_t;

  function automatic int unsigned const_bits(const_e c);
    case (c)
      CONST_BPSK:  return 1;
      CONST_QPSK:  return 2;
      CONST_QAM16: return 4;
      CONST_QAM64: return 6;
      default:     return 8;
    endcase
  endfunction

  // radix-4 digit of a signed operand from its bits 2i+1, 2i and 2i-1, each -2 .. 2
  typedef struct packed {
    logic negative;
    logic one;
    logic two;
  } booth_digit_t;

  function automatic booth_digit_t booth_digit(logic [2:0] triple);
    booth_digit_t digit;
    digit.negative = triple[2] && !(triple[1] && triple[0]);
    digit.one = triple[1] ^ triple[0];
    digit.two = triple == 3'b100 || triple == 3'b011;
    return digit;
  endfunction

  // signed clamp to the range of a width-bit number, on values up to SATURATE_W bits
  localparam int unsigned SATURATE_W = 64;

  function automatic logic signed [SATURATE_W-1:0] saturate(logic signed [SATURATE_W-1:0] value,
                                                            int unsigned width);
    logic signed [SATURATE_W-1:0] high;
    logic signed [SATURATE_W-1:0] above;
    high  = (SATURATE_W'(1) << (width - 1)) - 1;
    above = value >>> (width - 1);
    if (above != '0 && above != '1) begin
      return value[SATURATE_W-1] ? -high - 1 : high;
    end
    return value;
  endfunction

endpackage
