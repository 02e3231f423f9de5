package ok_regs_pkg;
  import ok_pkg::*;

  localparam int unsigned WORD_INDEX_W = 6;
  localparam int unsigned BANK_WORDS = 48;
  localparam int unsigned COMMIT_RULES = 17;
  localparam int unsigned IRQ_BITS = 8;
  localparam int unsigned TABLE_INDEX_W = BIN_IDX_W;
  localparam int unsigned TABLE_DATA_W = 16;
  localparam int unsigned WAIT_W = 2;
  localparam int unsigned REG_READ_WAIT = 1;
  localparam int unsigned LTS_WRITE_WAIT = 2;
  localparam int unsigned TABLE_READ_WAIT = 3;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned BURST_COUNT_W = 16;

  localparam logic [31:0] BLOCK_ID = 32'h4F4B_0100;

  // address map
  localparam logic [1:0] REGION_GLOBAL = 2'd0;
  localparam logic [1:0] REGION_BANK0 = 2'd1;
  localparam logic [1:0] REGION_BANK1 = 2'd2;

  // global register word indices
  localparam logic [WORD_INDEX_W-1:0] G_ID = 6'd0;
  localparam logic [WORD_INDEX_W-1:0] G_CTRL = 6'd1;
  localparam logic [WORD_INDEX_W-1:0] G_COMMIT = 6'd2;
  localparam logic [WORD_INDEX_W-1:0] G_BANK_STATUS = 6'd3;
  localparam logic [WORD_INDEX_W-1:0] G_CFG_ERROR = 6'd4;
  localparam logic [WORD_INDEX_W-1:0] G_IRQ_STATUS = 6'd5;
  localparam logic [WORD_INDEX_W-1:0] G_IRQ_ENABLE = 6'd6;
  localparam logic [WORD_INDEX_W-1:0] G_DC_CFG = 6'd7;
  localparam logic [WORD_INDEX_W-1:0] G_AGC_CFG = 6'd8;
  localparam logic [WORD_INDEX_W-1:0] G_AGC_TARGET = 6'd9;
  localparam logic [WORD_INDEX_W-1:0] G_AGC_GAIN = 6'd10;
  localparam logic [WORD_INDEX_W-1:0] G_CLIP_CFG = 6'd11;
  localparam logic [WORD_INDEX_W-1:0] G_IRQ_MASKED = 6'd12;
  localparam logic [WORD_INDEX_W-1:0] G_DETECT_COUNT = 6'd16;
  localparam logic [WORD_INDEX_W-1:0] G_REJECT_COUNT = 6'd17;
  localparam logic [WORD_INDEX_W-1:0] G_DONE_COUNT = 6'd18;
  localparam logic [WORD_INDEX_W-1:0] G_ABORT_COUNT = 6'd19;
  localparam logic [WORD_INDEX_W-1:0] G_INPUT_ERROR_COUNT = 6'd20;
  localparam logic [WORD_INDEX_W-1:0] G_CLIP_EVENTS = 6'd21;
  localparam logic [WORD_INDEX_W-1:0] G_OVERRUN_COUNT = 6'd22;
  localparam logic [WORD_INDEX_W-1:0] G_COARSE_CFO = 6'd24;
  localparam logic [WORD_INDEX_W-1:0] G_FINE_CFO = 6'd25;
  localparam logic [WORD_INDEX_W-1:0] G_FIRST_PATH = 6'd26;
  localparam logic [WORD_INDEX_W-1:0] G_SNR = 6'd27;
  localparam logic [WORD_INDEX_W-1:0] G_NOISE_VAR = 6'd28;
  localparam logic [WORD_INDEX_W-1:0] G_LAST_BURST = 6'd29;
  localparam logic [WORD_INDEX_W-1:0] G_ABORT_INFO = 6'd30;
  localparam logic [WORD_INDEX_W-1:0] G_GAIN = 6'd31;
  localparam logic [WORD_INDEX_W-1:0] G_POWER0 = 6'd32;
  localparam logic [WORD_INDEX_W-1:0] G_POWER1 = 6'd33;
  localparam logic [WORD_INDEX_W-1:0] G_PEAK_INDEX = 6'd34;
  localparam logic [WORD_INDEX_W-1:0] G_PEAK_MAGNITUDE = 6'd35;
  localparam logic [WORD_INDEX_W-1:0] G_LOOP_FREQ = 6'd36;
  localparam logic [WORD_INDEX_W-1:0] G_BURST_SLIPS = 6'd37;
  localparam logic [WORD_INDEX_W-1:0] G_BURST_SYNC = 6'd38;
  localparam logic [WORD_INDEX_W-1:0] G_SYNC_LAST = 6'd39;
  localparam logic [WORD_INDEX_W-1:0] G_SLIP_LATE_COUNT = 6'd40;
  localparam logic [WORD_INDEX_W-1:0] G_SLIP_EARLY_COUNT = 6'd41;
  localparam logic [WORD_INDEX_W-1:0] G_SYNC_FOUND_COUNT = 6'd42;
  localparam logic [WORD_INDEX_W-1:0] G_SYNC_MISSED_COUNT = 6'd43;

  localparam logic [63:0] GLOBAL_MAPPED = 64'h0000_0FFF_FF7F_1FFF;

  // stored bits of the read-write global registers
  localparam logic [31:0] CTRL_MASK = 32'h0000_0001;
  localparam int unsigned CTRL_COUNTER_CLEAR = 1;
  localparam logic [31:0] IRQ_ENABLE_MASK = 32'h0000_00FF;
  localparam logic [31:0] DC_CFG_MASK = 32'h0000_00F1;
  localparam logic [31:0] AGC_CFG_MASK = 32'hFFFF_FFF1;
  localparam logic [31:0] AGC_TARGET_MASK = 32'h0000_FFFF;
  localparam logic [31:0] AGC_GAIN_MASK = 32'h007F_7F7F;
  localparam logic [31:0] CLIP_CFG_MASK = 32'h0F0F_07FF;

  // front-end reset values
  localparam logic [31:0] DC_CFG_RESET = 32'h0000_0080;
  localparam logic [31:0] AGC_CFG_RESET = 32'h200C_F340;
  localparam logic [31:0] AGC_TARGET_RESET = 32'h0000_691B;
  localparam logic [31:0] AGC_GAIN_RESET = 32'h007F_0000;
  localparam logic [31:0] CLIP_CFG_RESET = 32'h0F0C_07D0;

  // bank register reset values other than zero
  localparam logic [31:0] AVG_WEIGHT_RESET = 32'h0000_0023;

  // bank register word indices
  localparam logic [WORD_INDEX_W-1:0] B_MODE = 6'd0;
  localparam logic [WORD_INDEX_W-1:0] B_GUARD = 6'd1;
  localparam logic [WORD_INDEX_W-1:0] B_REPEAT = 6'd2;
  localparam logic [WORD_INDEX_W-1:0] B_NSYM = 6'd3;
  localparam logic [WORD_INDEX_W-1:0] B_NDATA = 6'd4;
  localparam logic [WORD_INDEX_W-1:0] B_NPILOT = 6'd5;
  localparam logic [WORD_INDEX_W-1:0] B_LTS_USED = 6'd6;
  localparam logic [WORD_INDEX_W-1:0] B_SYNC = 6'd7;
  localparam logic [WORD_INDEX_W-1:0] B_BACKOFF = 6'd8;
  localparam logic [WORD_INDEX_W-1:0] B_DET_THRESHOLD = 6'd9;
  localparam logic [WORD_INDEX_W-1:0] B_DET_DWELL = 6'd10;
  localparam logic [WORD_INDEX_W-1:0] B_DET_MIN_POWER = 6'd11;
  localparam logic [WORD_INDEX_W-1:0] B_DET_TIMEOUT = 6'd12;
  localparam logic [WORD_INDEX_W-1:0] B_PEAK_QUALITY = 6'd13;
  localparam logic [WORD_INDEX_W-1:0] B_FIRST_PATH = 6'd14;
  localparam logic [WORD_INDEX_W-1:0] B_SMOOTH_COEF = 6'd15;
  localparam logic [WORD_INDEX_W-1:0] B_AVG_WEIGHT = 6'd16;
  localparam logic [WORD_INDEX_W-1:0] B_LLR_SCALE = 6'd17;
  localparam logic [WORD_INDEX_W-1:0] B_LOOP_GAIN = 6'd18;
  localparam logic [WORD_INDEX_W-1:0] B_REPEAT_RECIP = 6'd19;
  localparam logic [WORD_INDEX_W-1:0] B_LTS_USED_RECIP = 6'd20;
  localparam logic [WORD_INDEX_W-1:0] B_SYNC_QUALITY = 6'd21;
  localparam logic [WORD_INDEX_W-1:0] B_LTS_REF = 6'd32;
  localparam logic [WORD_INDEX_W-1:0] B_SYNC_CHIPS = 6'd40;

  localparam int unsigned LTS_REF_WORDS = 4;

  localparam logic [63:0] BANK_MAPPED = 64'h0000_FF0F_003F_FFFF;

  // stored bits of the bank registers, zero for read-only and unmapped words
  localparam logic [31:0] BANK_RW_MASK[BANK_WORDS] = '{
      32'h0000_771F,
      32'h0000_03FF,
      32'h0000_03FF,
      32'h0000_FFFF,
      32'h0000_0FFF,
      32'h0000_01FF,
      32'h0000_0FFF,
      32'h001F_7FFF,
      32'h0000_03FF,
      32'h0000_FFFF,
      32'h03FF_03FF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h03FF_00FF,
      32'hFFFF_FFFF,
      32'h0000_00F7,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF
  };

  // table regions of a bank
  typedef enum logic [1:0] {
    TABLE_LTS   = 2'd0,
    TABLE_DATA  = 2'd1,
    TABLE_PILOT = 2'd2,
    TABLE_SYNC  = 2'd3
  } table_e;

  localparam int unsigned LTS_ENTRY_W = 4;
  localparam int unsigned DATA_ENTRY_W = BIN_IDX_W;
  localparam int unsigned PILOT_ENTRY_W = BIN_IDX_W + 1;
  localparam int unsigned SYNC_ENTRY_W = FP16_W;
  localparam int unsigned LTS_PACK = 4;
  localparam int unsigned LTS_PACK_W = $clog2(LTS_PACK);
  localparam int unsigned LTS_WORD_W = LTS_ENTRY_W * LTS_PACK;
  localparam int unsigned LTS_DEPTH = NMAX / LTS_PACK;
  localparam int unsigned DATA_DEPTH = NMAX;
  localparam int unsigned PILOT_DEPTH = PILOT_MAX;
  localparam int unsigned SYNC_DEPTH = SYNC_WORDS;
  localparam int unsigned SYNC_LANE_W = $clog2(SYNC_LANES);
  localparam int unsigned SYNC_WORD_W = SYNC_LANES * SYNC_ENTRY_W;

  typedef enum logic [1:0] {
    ACCESS_GLOBAL = 2'd0,
    ACCESS_BANK   = 2'd1,
    ACCESS_TABLE  = 2'd2
  } access_e;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_COMMIT_APPLIED = 0;
  localparam int unsigned IRQ_COMMIT_REFUSED = 1;
  localparam int unsigned IRQ_BURST_DONE = 2;
  localparam int unsigned IRQ_BURST_ABORTED = 3;
  localparam int unsigned IRQ_BURST_REJECTED = 4;
  localparam int unsigned IRQ_INPUT_ERROR = 5;
  localparam int unsigned IRQ_SYNC_MISSED = 6;
  localparam int unsigned IRQ_OVERRUN = 7;

  function automatic logic [31:0] strobe_mask(logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  // byte-lane write of the stored bits of a register
  function automatic logic [31:0] lane_write(logic [31:0] old, logic [31:0] data,
                                             logic [3:0] strobe, logic [31:0] stored);
    return (old & ~strobe_mask(strobe) | data & strobe_mask(strobe)) & stored;
  endfunction

  function automatic logic bank_stageable(bank_state_e state);
    return state == BANK_FREE || state == BANK_STAGED;
  endfunction

endpackage
