module ok_regs
  import ok_pkg::*;
  import ok_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [PADDR_W-1:0] paddr,
    input  logic               psel,
    input  logic               penable,
    input  logic               pwrite,
    input  logic [       31:0] pwdata,
    input  logic [        3:0] pstrb,
    input  logic [        2:0] pprot,
    output logic [       31:0] prdata,
    output logic               pready,
    output logic               pslverr,
    output logic               irq,

    ok_cfg_if.regs    cfg,
    ok_status_if.regs status
);

  localparam int unsigned CFG_DELAY = CFG_RD_LATENCY;

  // setup-phase decode
  logic setup;
  logic [1:0] region;
  logic [WORD_INDEX_W-1:0] word;
  logic target_bank;
  access_e decode_access;
  table_e decode_table;
  logic decode_mapped;
  logic decode_error;
  logic [1:0] writable;
  logic commit_target_stageable;
  logic [WAIT_W-1:0] decode_wait;
  logic decode_immediate;

  // transfer state
  logic in_transfer;
  access_e access_q;
  table_e table_q;
  logic bank_q;
  logic write_q;
  logic error_q;
  logic [WORD_INDEX_W-1:0] word_q;
  logic [TABLE_INDEX_W-1:0] table_index_q;
  logic [WAIT_W-1:0] wait_q;
  logic [WAIT_W-1:0] wait_target_q;
  logic transfer_next;
  logic [WAIT_W-1:0] wait_next;
  logic response_next;
  logic error_response_next;
  logic response_q;
  logic error_response_q;
  logic [31:0] read_data;
  logic [31:0] read_data_q;
  logic table_merge;
  logic done;
  logic write_done;
  logic table_en;

  // register state
  logic [31:0] ctrl;
  logic [31:0] irq_enable;
  logic [31:0] dc_cfg;
  logic [31:0] agc_cfg;
  logic [31:0] agc_target;
  logic [31:0] agc_gain;
  logic [31:0] clip_cfg;
  logic global_write;
  logic [31:0] cfg_error;
  logic [IRQ_BITS-1:0] irq_clear;
  logic [IRQ_BITS-1:0] irq_status;
  logic [31:0] global_rdata;
  logic [31:0] bank_status;
  logic [1:0] bank_write;
  logic [1:0] stage;
  logic commit_start;

  // commit and bank state
  logic commit_busy;
  logic commit_bank;
  logic commit_done;
  logic commit_passed;
  logic [COMMIT_RULES-1:0] commit_errors;
  logic [RECIP_W-1:0] repeat_recip;
  logic [RECIP_W-1:0] lts_used_recip;
  bank_state_e [1:0] state;
  logic [1:0][OPEN_COUNT_W-1:0] open_count;
  logic active_bank;
  logic active_valid;
  logic bank_activate;
  logic activate;

  // banks
  mode_t [1:0] mode;
  logic [1:0][31:0] bank_rdata;
  logic [1:0][TABLE_DATA_W-1:0] table_rdata;
  logic [1:0][LTS_WORD_W-1:0] lts_word;
  logic [1:0][DATA_ENTRY_W-1:0] data_data;
  logic [1:0][PILOT_ENTRY_W-1:0] pilot_data;
  logic [1:0][SYNC_WORD_W-1:0] sync_data;
  logic [CFG_DELAY-1:0] lts_bank_delay;
  logic [CFG_DELAY-1:0][LTS_PACK_W-1:0] lts_lane_delay;
  logic [LTS_WORD_W-1:0] lts_read_word;
  logic [CFG_DELAY-1:0] list_bank_delay;
  logic [CFG_DELAY-1:0] list_pilot_delay;
  logic [CFG_DELAY-1:0] sync_bank_delay;

  // status
  logic counter_clear;
  logic [31:0] status_rdata;

  // protection attributes and the byte offset carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{pprot, paddr[1:0]};

  // address decode
  // a transfer starts in any cycle with psel and none in progress, so an access phase held
  // across a hard reset is taken as a new setup cycle
  assign setup = psel && !in_transfer;
  assign region = paddr[16:15];
  assign word = paddr[7:2];
  assign target_bank = region == REGION_BANK1;

  always_comb begin
    decode_access = ACCESS_GLOBAL;
    decode_table  = TABLE_LTS;
    decode_mapped = 1'b0;
    case (region)
      REGION_GLOBAL: begin
        decode_mapped = paddr[14:8] == '0 && GLOBAL_MAPPED[word];
      end
      REGION_BANK0, REGION_BANK1: begin
        if (paddr[14:8] == '0) begin
          decode_access = ACCESS_BANK;
          decode_mapped = BANK_MAPPED[word];
        end else begin
          decode_access = ACCESS_TABLE;
          decode_mapped = 1'b1;
          if (paddr[14:13] == 2'b01) begin
            decode_table = TABLE_LTS;
          end else if (paddr[14:13] == 2'b10) begin
            decode_table = TABLE_DATA;
          end else if (paddr[14:10] == 5'b11000) begin
            decode_table = TABLE_PILOT;
          end else if (paddr[14:12] == 3'b111) begin
            decode_table = TABLE_SYNC;
          end else begin
            decode_mapped = 1'b0;
          end
        end
      end
      default: begin
        decode_mapped = 1'b0;
      end
    endcase
  end

  // refusals, checked against the bank state of the setup cycle
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      writable[b] = bank_stageable(state[b]) && !(commit_busy && commit_bank == 1'(b));
    end
  end

  assign commit_target_stageable = bank_stageable(state[pwdata[0]]);

  always_comb begin
    decode_error = !decode_mapped;
    if (decode_access != ACCESS_GLOBAL && pwrite && !writable[target_bank]) begin
      decode_error = 1'b1;
    end
    if (decode_access == ACCESS_TABLE && !writable[target_bank]) begin
      decode_error = 1'b1;
    end
    if (decode_access == ACCESS_TABLE && pwrite && pstrb != 4'hF) begin
      decode_error = 1'b1;
    end
    if (decode_access == ACCESS_GLOBAL && word == G_COMMIT && pwrite
        && (commit_busy || !commit_target_stageable)) begin
      decode_error = 1'b1;
    end
  end

  // wait states of the transfer, a refused one has none
  always_comb begin
    decode_wait = '0;
    if (decode_access == ACCESS_TABLE && !pwrite) begin
      decode_wait = WAIT_W'(TABLE_READ_WAIT);
    end else if (decode_access == ACCESS_TABLE && decode_table == TABLE_LTS) begin
      decode_wait = WAIT_W'(LTS_WRITE_WAIT);
    end else if (!pwrite) begin
      decode_wait = WAIT_W'(REG_READ_WAIT);
    end
    if (decode_error) begin
      decode_wait = '0;
    end
  end

  // the refusal is the deepest setup term, so the first response is formed from it directly and
  // not through the wait count
  assign decode_immediate = pwrite && !(decode_access == ACCESS_TABLE && decode_table == TABLE_LTS);

  // transfer
  always_comb begin
    transfer_next = in_transfer;
    wait_next = wait_q;
    if (setup) begin
      transfer_next = 1'b1;
      wait_next = '0;
    end else if (done) begin
      transfer_next = 1'b0;
    end else if (in_transfer && penable && wait_q != wait_target_q) begin
      wait_next = wait_q + 1'b1;
    end
  end

  // response of the next cycle
  always_comb begin
    if (setup) begin
      response_next = decode_error || decode_immediate;
      error_response_next = decode_error;
    end else begin
      response_next = transfer_next && wait_next == wait_target_q;
      error_response_next = transfer_next && error_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_transfer <= 1'b0;
      access_q <= ACCESS_GLOBAL;
      table_q <= TABLE_LTS;
      bank_q <= 1'b0;
      write_q <= 1'b0;
      error_q <= 1'b0;
      word_q <= '0;
      table_index_q <= '0;
      wait_q <= '0;
      wait_target_q <= '0;
    end else begin
      in_transfer <= transfer_next;
      wait_q <= wait_next;
      if (setup) begin
        access_q <= decode_access;
        table_q <= decode_table;
        bank_q <= target_bank;
        write_q <= pwrite;
        error_q <= decode_error;
        word_q <= word;
        table_index_q <= paddr[TABLE_INDEX_W+1:2];
        wait_target_q <= decode_wait;
      end
    end
  end

  // the read multiplexer is sampled in every cycle of a read up to the completing one, so a read
  // returns the value of the cycle before pready, and prdata stays zero outside a read
  always_comb begin
    read_data = '0;
    if (in_transfer && !done && !error_q && !write_q) begin
      case (access_q)
        ACCESS_BANK: read_data = bank_rdata[bank_q];
        ACCESS_TABLE: read_data = 32'(table_rdata[bank_q]);
        default: read_data = global_rdata;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      response_q <= 1'b0;
      error_response_q <= 1'b0;
      read_data_q <= '0;
    end else begin
      response_q <= response_next;
      error_response_q <= error_response_next;
      read_data_q <= read_data;
    end
  end

  // rst_n gates the response so that nothing completes in the first cycle of a reset
  assign pready = rst_n && response_q;
  assign pslverr = rst_n && error_response_q;
  assign prdata = read_data_q;
  // an access phase always has psel and penable high, so they are left out of the completion
  // and the late APB inputs reach no register enable
  assign done = in_transfer && pready;
  assign write_done = done && write_q && !error_q;

  // the access phase always follows the setup phase, so the table strobes leave psel and penable
  // out and the late APB inputs reach no RAM address or table read multiplexer
  assign table_en = in_transfer && access_q == ACCESS_TABLE && !error_q && wait_q == '0;
  assign table_merge = in_transfer && access_q == ACCESS_TABLE && !error_q && write_q
      && table_q == TABLE_LTS && wait_q == WAIT_W'(LTS_WRITE_WAIT);

  // global registers
  assign global_write = write_done && access_q == ACCESS_GLOBAL;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl <= '0;
      irq_enable <= '0;
      dc_cfg <= DC_CFG_RESET;
      agc_cfg <= AGC_CFG_RESET;
      agc_target <= AGC_TARGET_RESET;
      agc_gain <= AGC_GAIN_RESET;
      clip_cfg <= CLIP_CFG_RESET;
    end else if (global_write) begin
      case (word_q)
        G_CTRL: ctrl <= lane_write(ctrl, pwdata, pstrb, CTRL_MASK);
        G_IRQ_ENABLE: irq_enable <= lane_write(irq_enable, pwdata, pstrb, IRQ_ENABLE_MASK);
        G_DC_CFG: dc_cfg <= lane_write(dc_cfg, pwdata, pstrb, DC_CFG_MASK);
        G_AGC_CFG: agc_cfg <= lane_write(agc_cfg, pwdata, pstrb, AGC_CFG_MASK);
        G_AGC_TARGET: agc_target <= lane_write(agc_target, pwdata, pstrb, AGC_TARGET_MASK);
        G_AGC_GAIN: agc_gain <= lane_write(agc_gain, pwdata, pstrb, AGC_GAIN_MASK);
        G_CLIP_CFG: clip_cfg <= lane_write(clip_cfg, pwdata, pstrb, CLIP_CFG_MASK);
        default: ;
      endcase
    end
  end

  assign commit_start = global_write && word_q == G_COMMIT;
  assign counter_clear = global_write && word_q == G_CTRL && pstrb[0] && pwdata[CTRL_COUNTER_CLEAR];

  always_comb begin
    irq_clear = '0;
    if (global_write && word_q == G_IRQ_STATUS) begin
      irq_clear = IRQ_BITS'(pwdata & strobe_mask(pstrb));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_error <= '0;
    end else if (commit_done && !commit_passed) begin
      cfg_error <= {commit_bank, 31'(commit_errors)};
    end
  end

  assign bank_status = {
    7'd0,
    commit_busy,
    open_count[1],
    open_count[0],
    2'd0,
    writable[1],
    writable[0],
    2'd0,
    active_valid,
    active_bank,
    1'b0,
    state[1],
    1'b0,
    state[0]
  };

  always_comb begin
    case (word_q)
      G_ID: global_rdata = BLOCK_ID;
      G_CTRL: global_rdata = ctrl;
      G_IRQ_ENABLE: global_rdata = irq_enable;
      G_IRQ_MASKED: global_rdata = 32'(irq_status & irq_enable[IRQ_BITS-1:0]);
      G_DC_CFG: global_rdata = dc_cfg;
      G_AGC_CFG: global_rdata = agc_cfg;
      G_AGC_TARGET: global_rdata = agc_target;
      G_AGC_GAIN: global_rdata = agc_gain;
      G_CLIP_CFG: global_rdata = clip_cfg;
      G_BANK_STATUS: global_rdata = bank_status;
      G_CFG_ERROR: global_rdata = cfg_error;
      default: global_rdata = status_rdata;
    endcase
  end

  assign irq = |(irq_status & irq_enable[IRQ_BITS-1:0]);

  // global settings
  assign cfg.soft_reset = ctrl[0];
  assign cfg.global_cfg = '{
          dc_enable: dc_cfg[0],
          dc_shift: dc_cfg[7:4],
          agc_enable: agc_cfg[0],
          power_log2: agc_cfg[7:4],
          agc_target: agc_target[15:0],
          agc_deadband: agc_cfg[11:8],
          agc_hysteresis: agc_cfg[31:28],
          agc_step_max: agc_cfg[15:12],
          agc_settle: agc_cfg[27:16],
          gain_init: agc_gain[6:0],
          gain_min: agc_gain[14:8],
          gain_max: agc_gain[22:16],
          clip_level: clip_cfg[10:0],
          clip_count: clip_cfg[19:16],
          clip_step: clip_cfg[27:24]
      };

  // commit
  ok_regs_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .start(commit_start),
      .start_bank(pwdata[0]),
      .mode(mode[commit_bank]),
      .busy(commit_busy),
      .bank(commit_bank),
      .done(commit_done),
      .passed(commit_passed),
      .errors(commit_errors),
      .repeat_recip(repeat_recip),
      .lts_used_recip(lts_used_recip)
  );

  // bank states
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      bank_write[b] = write_done && access_q == ACCESS_BANK && bank_q == 1'(b);
      stage[b] = write_done && access_q != ACCESS_GLOBAL && bank_q == 1'(b)
          && !(access_q == ACCESS_BANK
               && (word_q == B_REPEAT_RECIP || word_q == B_LTS_USED_RECIP));
    end
  end

  ok_regs_state u_state (
      .clk(clk),
      .rst_n(rst_n),
      .soft_reset(cfg.soft_reset),
      .stage(stage),
      .commit_done(commit_done),
      .commit_bank(commit_bank),
      .commit_passed(commit_passed),
      .burst_open(status.burst_open),
      .burst_open_bank(status.burst_open_bank),
      .burst_close(status.burst_close),
      .burst_close_bank(status.burst_close_bank),
      .detector_busy(status.detector_busy),
      .detector_deciding(status.detector_deciding),
      .state(state),
      .open_count(open_count),
      .active_bank(active_bank),
      .active_valid(active_valid),
      .bank_activate(bank_activate),
      .activate(activate),
      .active_full(cfg.active_full)
  );

  assign cfg.active_bank   = active_bank;
  assign cfg.active_valid  = active_valid;
  assign cfg.bank_activate = bank_activate;

  // banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    ok_regs_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .reg_write(bank_write[b]),
        .reg_index(word_q),
        .reg_wdata(pwdata),
        .reg_strobe(pstrb),
        .reg_rdata(bank_rdata[b]),
        .recip_load(commit_done && commit_passed && commit_bank == 1'(b)),
        .repeat_recip(repeat_recip),
        .lts_used_recip(lts_used_recip),
        .mode(mode[b]),
        .table_en(table_en && bank_q == 1'(b)),
        .table_write(write_q),
        .table_merge(table_merge && bank_q == 1'(b)),
        .table_select(table_q),
        .table_index(table_index_q),
        .table_wdata(pwdata[TABLE_DATA_W-1:0]),
        .table_rdata(table_rdata[b]),
        .lts_en(cfg.lts_rd_en && cfg.lts_rd_bank == 1'(b)),
        .lts_word_addr(cfg.lts_rd_addr[BIN_IDX_W-1:LTS_PACK_W]),
        .lts_word(lts_word[b]),
        .data_en(cfg.list_rd_en && !cfg.list_rd_pilot && cfg.list_rd_bank == 1'(b)),
        .data_addr(cfg.list_rd_addr),
        .data_data(data_data[b]),
        .pilot_en(cfg.list_rd_en && cfg.list_rd_pilot && cfg.list_rd_bank == 1'(b)),
        .pilot_addr(cfg.list_rd_addr[$clog2(PILOT_DEPTH)-1:0]),
        .pilot_data(pilot_data[b]),
        .sync_en(cfg.sync_rd_en && cfg.sync_rd_bank == 1'(b)),
        .sync_addr(cfg.sync_rd_addr),
        .sync_data(sync_data[b])
    );
  end

  assign cfg.mode = mode;

  // datapath read ports, the bank and list choice follow the data through the RAM latency
  always_ff @(posedge clk) begin
    lts_bank_delay   <= {lts_bank_delay[CFG_DELAY-2:0], cfg.lts_rd_bank};
    lts_lane_delay   <= {lts_lane_delay[CFG_DELAY-2:0], cfg.lts_rd_addr[LTS_PACK_W-1:0]};
    list_bank_delay  <= {list_bank_delay[CFG_DELAY-2:0], cfg.list_rd_bank};
    list_pilot_delay <= {list_pilot_delay[CFG_DELAY-2:0], cfg.list_rd_pilot};
    sync_bank_delay  <= {sync_bank_delay[CFG_DELAY-2:0], cfg.sync_rd_bank};
  end

  assign lts_read_word = lts_word[lts_bank_delay[CFG_DELAY-1]];
  assign cfg.lts_rd_data = lts_read_word[lts_lane_delay[CFG_DELAY-1]*LTS_ENTRY_W+:LTS_ENTRY_W];
  assign cfg.list_rd_data = list_pilot_delay[CFG_DELAY-1]
      ? pilot_data[list_bank_delay[CFG_DELAY-1]]
      : {1'b0, data_data[list_bank_delay[CFG_DELAY-1]]};
  assign cfg.sync_rd_data = sync_data[sync_bank_delay[CFG_DELAY-1]];

  // status, counters and interrupts
  ok_regs_status u_status (
      .clk(clk),
      .rst_n(rst_n),
      .status(status),
      .commit_applied(activate),
      .commit_refused(commit_done && !commit_passed),
      .counter_clear(counter_clear),
      .irq_clear(irq_clear),
      .irq_status(irq_status),
      .read_word(word_q),
      .read_data(status_rdata)
  );

endmodule
