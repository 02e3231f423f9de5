module ok_regs_bank
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    reg_write,
    input  logic [WORD_INDEX_W-1:0] reg_index,
    input  logic [            31:0] reg_wdata,
    input  logic [             3:0] reg_strobe,
    output logic [            31:0] reg_rdata,

    input logic               recip_load,
    input logic [RECIP_W-1:0] repeat_recip,
    input logic [RECIP_W-1:0] lts_used_recip,

    output mode_t mode,

    input  logic                       table_en,
    input  logic                       table_write,
    input  logic                       table_merge,
    input  table_e                     table_select,
    input  logic   [TABLE_INDEX_W-1:0] table_index,
    input  logic   [ TABLE_DATA_W-1:0] table_wdata,
    output logic   [ TABLE_DATA_W-1:0] table_rdata,

    input  logic                            lts_en,
    input  logic [BIN_IDX_W-LTS_PACK_W-1:0] lts_word_addr,
    output logic [          LTS_WORD_W-1:0] lts_word,
    input  logic                            data_en,
    input  logic [           BIN_IDX_W-1:0] data_addr,
    output logic [        DATA_ENTRY_W-1:0] data_data,
    input  logic                            pilot_en,
    input  logic [ $clog2(PILOT_DEPTH)-1:0] pilot_addr,
    output logic [       PILOT_ENTRY_W-1:0] pilot_data,
    input  logic                            sync_en,
    input  logic [  $clog2(SYNC_DEPTH)-1:0] sync_addr,
    output logic [         SYNC_WORD_W-1:0] sync_data
);

  localparam int unsigned PILOT_ADDR_W = $clog2(PILOT_DEPTH);
  localparam int unsigned SYNC_ADDR_W = $clog2(SYNC_DEPTH);

  logic [31:0] words[BANK_WORDS];
  logic [RECIP_W-1:0] repeat_recip_q;
  logic [RECIP_W-1:0] lts_used_recip_q;
  logic [LTS_REF_WORDS*32-1:0] lts_ref_bits;
  logic [SYNC_LEN_MAX-1:0] chip_bits;
  logic [3:0] apb_table;
  logic apb_lts;
  logic [LTS_PACK_W-1:0] lts_lane;
  logic [LTS_WORD_W-1:0] lts_merged;
  logic [SYNC_ADDR_W-1:0] sync_apb_addr;
  logic [SYNC_LANES-1:0] sync_apb_lane;
  logic [SYNC_ENTRY_W-1:0] sync_apb_rdata;

  // register words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < BANK_WORDS; w++) begin
        words[w] <= w == int'(B_AVG_WEIGHT) ? AVG_WEIGHT_RESET : '0;
      end
    end else if (reg_write) begin
      for (int w = 0; w < BANK_WORDS; w++) begin
        if (reg_index == WORD_INDEX_W'(w)) begin
          words[w] <= lane_write(words[w], reg_wdata, reg_strobe, BANK_RW_MASK[w]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repeat_recip_q   <= '0;
      lts_used_recip_q <= '0;
    end else if (recip_load) begin
      repeat_recip_q   <= repeat_recip;
      lts_used_recip_q <= lts_used_recip;
    end
  end

  always_comb begin
    if (reg_index == B_REPEAT_RECIP) begin
      reg_rdata = 32'(repeat_recip_q);
    end else if (reg_index == B_LTS_USED_RECIP) begin
      reg_rdata = 32'(lts_used_recip_q);
    end else if (reg_index < WORD_INDEX_W'(BANK_WORDS)) begin
      reg_rdata = words[reg_index];
    end else begin
      reg_rdata = '0;
    end
  end

  // fields as the datapath sees them
  always_comb begin
    for (int w = 0; w < LTS_REF_WORDS; w++) begin
      lts_ref_bits[w*32+:32] = words[int'(B_LTS_REF)+w];
    end
    for (int k = 0; k < SYNC_LEN_MAX; k++) begin
      chip_bits[k] = words[int'(B_SYNC_CHIPS)+k/32][k%32];
    end
  end

  always_comb begin
    mode = '0;
    mode.log2n = words[B_MODE][3:0];
    mode.two_ant = words[B_MODE][4];
    mode.constellation = const_e'(words[B_MODE][10:8]);
    mode.smooth_en = words[B_MODE][12];
    mode.freq_loop_en = words[B_MODE][13];
    mode.time_loop_en = words[B_MODE][14];
    mode.guard = words[B_GUARD][GUARD_W-1:0];
    mode.repeat_len = words[B_REPEAT][REPEAT_W-1:0];
    mode.nsym = words[B_NSYM][NSYM_W-1:0];
    mode.ndata = words[B_NDATA][NDATA_W-1:0];
    mode.npilot = words[B_NPILOT][NPILOT_W-1:0];
    mode.lts_used = words[B_LTS_USED][NDATA_W-1:0];
    mode.sync_len = words[B_SYNC][7:0];
    mode.sync_period = words[B_SYNC][14:8];
    mode.refresh_period = words[B_SYNC][20:16];
    mode.sync_quality = words[B_SYNC_QUALITY][15:0];
    mode.backoff = words[B_BACKOFF][GUARD_W-1:0];
    mode.det_threshold = words[B_DET_THRESHOLD][FP16_W-1:0];
    mode.rise_dwell = words[B_DET_DWELL][9:0];
    mode.fall_dwell = words[B_DET_DWELL][25:16];
    mode.min_power = words[B_DET_MIN_POWER];
    mode.fall_timeout = words[B_DET_TIMEOUT][15:0];
    mode.peak_quality = words[B_PEAK_QUALITY][15:0];
    mode.first_path_ratio = words[B_FIRST_PATH][7:0];
    mode.first_path_span = words[B_FIRST_PATH][25:16];
    mode.smooth_coef = words[B_SMOOTH_COEF];
    mode.avg_weight = words[B_AVG_WEIGHT][AVG_WEIGHT_W-1:0];
    mode.sync_change_shift = words[B_AVG_WEIGHT][4+:SYNC_CHANGE_W];
    mode.llr_scale = words[B_LLR_SCALE][15:0];
    mode.freq_kp_shift = words[B_LOOP_GAIN][3:0];
    mode.freq_ki_shift = words[B_LOOP_GAIN][7:4];
    mode.time_kp_shift = words[B_LOOP_GAIN][11:8];
    mode.time_ki_shift = words[B_LOOP_GAIN][15:12];
    mode.lts_ref = lts_ref_bits;
    mode.sync_chips = chip_bits;
    mode.repeat_recip = repeat_recip_q;
    mode.lts_used_recip = lts_used_recip_q;
  end

  // tables: the APB reaches a bank only while it is writable and the datapath only while it is locked
  always_comb begin
    apb_table = '0;
    apb_table[table_select] = table_en;
  end

  assign apb_lts  = apb_table[TABLE_LTS] || table_merge;
  assign lts_lane = table_index[LTS_PACK_W-1:0];

  // four LTS values a word, so an APB write reads the word first and merges its entry two cycles later
  always_comb begin
    lts_merged = lts_word;
    lts_merged[lts_lane*LTS_ENTRY_W+:LTS_ENTRY_W] = table_wdata[LTS_ENTRY_W-1:0];
  end

  ok_ram_sp #(
      .DEPTH(LTS_DEPTH),
      .WIDTH(LTS_WORD_W)
  ) u_lts_values (
      .clk(clk),
      .en(apb_table[TABLE_LTS] || table_merge || lts_en),
      .we(table_merge),
      .addr(apb_lts ? table_index[BIN_IDX_W-1:LTS_PACK_W] : lts_word_addr),
      .wdata(lts_merged),
      .rdata(lts_word)
  );

  ok_ram_sp #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(DATA_ENTRY_W)
  ) u_data_list (
      .clk(clk),
      .en(apb_table[TABLE_DATA] || data_en),
      .we(apb_table[TABLE_DATA] && table_write),
      .addr(apb_table[TABLE_DATA] ? table_index : data_addr),
      .wdata(table_wdata[DATA_ENTRY_W-1:0]),
      .rdata(data_data)
  );

  ok_ram_sp #(
      .DEPTH(PILOT_DEPTH),
      .WIDTH(PILOT_ENTRY_W)
  ) u_pilot_list (
      .clk(clk),
      .en(apb_table[TABLE_PILOT] || pilot_en),
      .we(apb_table[TABLE_PILOT] && table_write),
      .addr(apb_table[TABLE_PILOT] ? table_index[PILOT_ADDR_W-1:0] : pilot_addr),
      .wdata(table_wdata[PILOT_ENTRY_W-1:0]),
      .rdata(pilot_data)
  );

  // SYNC_LANES matrix entries a word, an APB write enables the lane of its entry alone
  assign sync_apb_addr = SYNC_ADDR_W'(table_index >> SYNC_LANE_W);
  assign sync_apb_lane = SYNC_LANES'(1) << (table_index & TABLE_INDEX_W'(SYNC_LANES - 1));

  ok_ram_sp #(
      .DEPTH(SYNC_DEPTH),
      .WIDTH(SYNC_WORD_W),
      .LANES(SYNC_LANES)
  ) u_sync_matrix (
      .clk(clk),
      .en(apb_table[TABLE_SYNC] || sync_en),
      .we(apb_table[TABLE_SYNC] && table_write),
      .lane_we(sync_apb_lane),
      .addr(apb_table[TABLE_SYNC] ? sync_apb_addr : sync_addr),
      .wdata({SYNC_LANES{table_wdata[SYNC_ENTRY_W-1:0]}}),
      .rdata(sync_data)
  );

  always_comb begin
    sync_apb_rdata = '0;
    for (int l = 0; l < SYNC_LANES; l++) begin
      if (sync_apb_lane[l]) begin
        sync_apb_rdata = sync_data[l*SYNC_ENTRY_W+:SYNC_ENTRY_W];
      end
    end
  end

  // APB read-back, table_select is held for the whole transfer
  always_comb begin
    case (table_select)
      TABLE_LTS: table_rdata = TABLE_DATA_W'(lts_word[lts_lane*LTS_ENTRY_W+:LTS_ENTRY_W]);
      TABLE_DATA: table_rdata = TABLE_DATA_W'(data_data);
      TABLE_PILOT: table_rdata = TABLE_DATA_W'(pilot_data);
      default: table_rdata = TABLE_DATA_W'(sync_apb_rdata);
    endcase
  end

endmodule
