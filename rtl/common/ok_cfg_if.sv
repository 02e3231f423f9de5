interface ok_cfg_if;
  import ok_pkg::*;

  // register state
  mode_t [1:0] mode;
  logic active_valid;
  logic active_bank;
  logic bank_activate;
  // open count of the ACTIVE bank at OPEN_BURSTS_MAX
  logic active_full;
  global_t global_cfg;
  logic soft_reset;

  // LTS frequency values, CFG_RD_LATENCY cycles, bits [1:0] real and [3:2] imaginary code
  logic lts_rd_en;
  logic lts_rd_bank;
  logic [BIN_IDX_W-1:0] lts_rd_addr;
  logic [3:0] lts_rd_data;

  // pilot list (bin, bit BIN_IDX_W set for a negative pilot) and data list (bin)
  logic list_rd_en;
  logic list_rd_bank;
  logic list_rd_pilot;
  logic [BIN_IDX_W-1:0] list_rd_addr;
  logic [BIN_IDX_W:0] list_rd_data;

  // sync-word inverse autocorrelation matrix, binary16, row-major, SYNC_LANES elements a word
  logic sync_rd_en;
  logic sync_rd_bank;
  logic [$clog2(SYNC_WORDS)-1:0] sync_rd_addr;
  logic [SYNC_LANES*FP16_W-1:0] sync_rd_data;

  modport regs(
      output mode, active_valid, active_bank, bank_activate, active_full, global_cfg, soft_reset,
      input lts_rd_en, lts_rd_bank, lts_rd_addr,
      output lts_rd_data,
      input list_rd_en, list_rd_bank, list_rd_pilot, list_rd_addr,
      output list_rd_data,
      input sync_rd_en, sync_rd_bank, sync_rd_addr,
      output sync_rd_data
  );
  modport reader(
      input mode, active_valid, active_bank, bank_activate, active_full, global_cfg, soft_reset
  );
  modport fft(
      input mode, active_valid, active_bank, bank_activate, global_cfg, soft_reset,
      output list_rd_en, list_rd_bank, list_rd_pilot, list_rd_addr,
      input list_rd_data
  );
  modport chest(
      input mode, active_valid, active_bank, bank_activate, global_cfg, soft_reset,
      output lts_rd_en, lts_rd_bank, lts_rd_addr,
      input lts_rd_data,
      output sync_rd_en, sync_rd_bank, sync_rd_addr,
      input sync_rd_data
  );
endinterface
