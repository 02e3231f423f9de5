module ok_timing
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_cfg_if.reader cfg,
    ok_corr_if.sink corr,
    ok_timing_if.source timing,
    ok_tap_if.source sync_taps
);

  localparam int TAPS = LTS_REF_TAPS;
  localparam int LAG_W = $clog2(TAPS);
  localparam int TERM_W = DERO_W + 1;
  localparam int ACC_W = SYNC_CORR_W;
  localparam int SQUARE_IN_W = DERO_W;
  localparam int MAG_SHIFT = ACC_W - SQUARE_IN_W;
  localparam int SQUARE_W = 2 * SQUARE_IN_W;
  localparam int MAG_W = 32;
  localparam int LTS_MAG_W = 31;
  localparam int SUM_W = MAG_W + LOG2N_MAX;
  localparam int CAND_W = LOG2N_MAX + 1;
  localparam int BEAT_W = CAND_W + 1;
  localparam int QUALITY_W = 16;
  localparam int RATIO_W = 8;
  localparam int QUALITY_FRAC = 8;
  localparam int RATIO_FRAC = 8;
  localparam int PRODUCT_W = MAG_W + QUALITY_W;
  localparam int RATIO_PRODUCT_W = MAG_W + RATIO_W;
  localparam int STEP_W = $clog2(QUALITY_W + 2);
  localparam int TURN_W = LAG_W + 1;
  localparam int TAP_W = $clog2(CIR_TAPS);
  localparam int NOMINAL_LAG = 16;

  typedef enum logic [2:0] {
    IDLE,
    BEATS,
    READOUT,
    QUALITY,
    PATH,
    LAGS,
    SEND,
    REPORT
  } state_e;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  state_e state;

  // the end fields of the header do not steer the unit
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t header;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header = corr.header;

  // input stage
  logic beat_sync;
  logic in_valid;
  logic in_first;
  logic in_last;
  logic [BEAT_W-1:0] beat;
  logic [BEAT_W-1:0] chip_index;
  logic [SYNC_LEN_MAX:0] chips;
  logic chip_enable;
  logic chip_negative;
  term_t [NANT-1:0] part_a;
  term_t [NANT-1:0] part_b;

  assign beat_sync = header.job_type == JOB_SYNC_CORR;
  assign chip_index = corr.first ? '0 : beat;
  assign chips = {1'b0, cfg.mode[header.bank].sync_chips};
  assign chip_enable = chip_index < BEAT_W'(cfg.mode[header.bank].sync_len);
  assign chip_negative = chip_enable && chips[chip_index[SYNC_LEN_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_first <= 1'b0;
      in_last <= 1'b0;
      beat <= '0;
    end else begin
      in_valid <= corr.valid;
      in_first <= corr.valid && corr.first;
      in_last  <= corr.valid && corr.last;
      if (corr.valid) begin
        beat <= chip_index + 1'b1;
      end
    end
  end

  // LTS terms use u = re + im and v = re - im, sync terms re and im
  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      if (corr.valid && (a == 0 || header.two_ant)) begin
        if (beat_sync) begin
          part_a[a] <= TERM_W'(corr.sample[a].re);
          part_b[a] <= TERM_W'(corr.sample[a].im);
        end else begin
          part_a[a] <= TERM_W'(corr.sample[a].re) + TERM_W'(corr.sample[a].im);
          part_b[a] <= TERM_W'(corr.sample[a].re) - TERM_W'(corr.sample[a].im);
        end
      end else begin
        part_a[a] <= '0;
        part_b[a] <= '0;
      end
    end
  end

  // job settings
  logic job_poison;
  logic sync_job;
  job_header_t job_header;
  logic [LOG2N_W-1:0] job_log2n;
  index_t job_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_poison <= 1'b0;
      sync_job   <= 1'b0;
    end else if (corr.valid) begin
      job_poison <= (corr.first ? 1'b0 : job_poison) || corr.poison || header.poison;
      if (corr.first) begin
        sync_job <= beat_sync;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (corr.valid && corr.first) begin
      job_header <= header;
      job_log2n  <= header.log2n;
      job_start  <= corr.index;
    end
  end

  // shared cells
  logic rotate;
  acc_t [NANT-1:0] tail_re;
  acc_t [NANT-1:0] tail_im;

  ok_timing_bank #(
      .TERM_W(TERM_W),
      .ACC_W (ACC_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .sync_mode(sync_job),
      .beat_valid(corr.valid),
      .beat_first(corr.first),
      .beat_sync(beat_sync),
      .lts_ref(cfg.mode[header.bank].lts_ref),
      .chip_enable(chip_enable),
      .chip_negative(chip_negative),
      .part_a(part_a),
      .part_b(part_b),
      .rotate(rotate),
      .tail_re(tail_re),
      .tail_im(tail_im)
  );

  // lags leave the bank in increasing order while it rotates
  logic [TURN_W-1:0] turn;
  logic lag_pass;
  logic search_valid;
  logic search_last;
  logic tail_valid;
  logic tail_last;

  assign lag_pass   = (state == READOUT || state == LAGS) && !turn[LAG_W];
  assign tail_valid = search_valid || lag_pass;
  assign tail_last  = search_last || (lag_pass && turn[LAG_W-1:0] == LAG_W'(TAPS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_valid <= 1'b0;
      search_last  <= 1'b0;
    end else begin
      search_valid <= in_valid && beat >= BEAT_W'(TAPS) && state == BEATS && !sync_job;
      search_last  <= in_last && state == BEATS && !sync_job;
    end
  end

  // combined magnitude
  logic [NANT-1:0][1:0][SQUARE_W-1:0] squares;
  logic square_valid;
  logic square_last;
  logic [MAG_W-1:0] magnitude;
  logic magnitude_valid;
  logic magnitude_last;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      squares[a][0] <= SQUARE_W'($signed(
          tail_re[a][ACC_W-1:MAG_SHIFT]
      ) * $signed(
          tail_re[a][ACC_W-1:MAG_SHIFT]
      ));
      squares[a][1] <= SQUARE_W'($signed(
          tail_im[a][ACC_W-1:MAG_SHIFT]
      ) * $signed(
          tail_im[a][ACC_W-1:MAG_SHIFT]
      ));
    end
    magnitude <= MAG_W'(squares[0][0]) + MAG_W'(squares[0][1]) + MAG_W'(squares[1][0]) +
        MAG_W'(squares[1][1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      square_valid <= 1'b0;
      square_last <= 1'b0;
      magnitude_valid <= 1'b0;
      magnitude_last <= 1'b0;
    end else begin
      square_valid <= tail_valid;
      square_last <= tail_valid && tail_last;
      magnitude_valid <= square_valid;
      magnitude_last <= square_last;
    end
  end

  // peak and sum over the candidates or lags
  logic peak_pass;
  logic [CAND_W-1:0] candidate;
  logic [CAND_W-1:0] peak_candidate;
  logic [MAG_W-1:0] peak;
  logic [SUM_W-1:0] total;

  assign peak_pass = state == BEATS || state == READOUT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate <= '0;
    end else if (state == IDLE || state == QUALITY) begin
      candidate <= '0;
    end else if (magnitude_valid) begin
      candidate <= candidate + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == IDLE) begin
      peak <= '0;
      peak_candidate <= '0;
      total <= '0;
    end else if (magnitude_valid && peak_pass) begin
      total <= total + SUM_W'(magnitude);
      if (candidate == '0 || magnitude > peak) begin
        peak <= magnitude;
        peak_candidate <= candidate;
      end
    end
  end

  // quality and first-path threshold, one bit per cycle
  logic [STEP_W-1:0] step;
  logic quality_done;
  logic [PRODUCT_W-1:0] quality_product;
  logic [RATIO_PRODUCT_W-1:0] ratio_product;
  logic [PRODUCT_W-1:0] mean_addend;
  logic [RATIO_PRODUCT_W-1:0] peak_addend;
  logic [QUALITY_W-1:0] quality_bits;
  logic [RATIO_W-1:0] ratio_bits;
  logic [QUALITY_W-1:0] quality_setting;
  logic [RATIO_W-1:0] ratio_setting;
  logic [GUARD_W-1:0] span_setting;
  logic [SUM_W-1:0] mean;
  logic [MAG_W-1:0] threshold;
  logic accepted;

  assign quality_setting = sync_job ? cfg.mode[job_header.bank].sync_quality :
      cfg.mode[job_header.bank].peak_quality;
  assign ratio_setting = cfg.mode[job_header.bank].first_path_ratio;
  assign span_setting = cfg.mode[job_header.bank].first_path_span;
  assign mean = sync_job ? total >> LAG_W : total >> job_log2n;
  assign quality_done = state == QUALITY && step == STEP_W'(QUALITY_W + 1);

  always_ff @(posedge clk) begin
    if (state == QUALITY) begin
      if (step == '0) begin
        quality_product <= '0;
        ratio_product <= '0;
        mean_addend <= PRODUCT_W'(mean);
        peak_addend <= RATIO_PRODUCT_W'(peak);
        quality_bits <= quality_setting;
        ratio_bits <= ratio_setting;
      end else begin
        if (quality_bits[0]) begin
          quality_product <= quality_product + mean_addend;
        end
        if (ratio_bits[0]) begin
          ratio_product <= ratio_product + peak_addend;
        end
        mean_addend  <= mean_addend << 1;
        peak_addend  <= peak_addend << 1;
        quality_bits <= quality_bits >> 1;
        ratio_bits   <= ratio_bits >> 1;
      end
    end
  end

  // 256 M >= R P holds exactly when M >= ceil(R P / 256)
  assign threshold = MAG_W'((ratio_product + RATIO_PRODUCT_W'((1 << RATIO_FRAC) - 1)) >> RATIO_FRAC);
  assign accepted = !job_poison && peak != '0 &&
      (PRODUCT_W'(peak) << QUALITY_FRAC) >= quality_product;

  // LTS first path in a fixed number of cycles
  logic path_done;
  logic path_hit;
  logic [LOG2N_MAX-1:0] path_candidate;
  logic decision;

  ok_timing_path #(
      .MAG_W(LTS_MAG_W)
  ) u_path (
      .clk(clk),
      .rst_n(rst_n),
      .write(magnitude_valid && state == BEATS),
      .candidate(candidate[LOG2N_MAX-1:0]),
      .magnitude(magnitude[LTS_MAG_W-1:0]),
      .start(quality_done && !sync_job),
      .threshold(threshold[LTS_MAG_W-1:0]),
      .peak_candidate(peak_candidate[LOG2N_MAX-1:0]),
      .span(span_setting),
      .done(path_done),
      .hit(path_hit),
      .first_candidate(path_candidate)
  );

  always_ff @(posedge clk) begin
    if (quality_done) begin
      decision <= accepted;
    end
  end

  // sync first path on the second pass over the lags
  logic [MAG_W-1:0] lag_limit;
  logic [LAG_W-1:0] lag_start;
  logic lag_hit;
  logic [LAG_W-1:0] first_lag;

  always_ff @(posedge clk) begin
    if (quality_done) begin
      lag_limit <= threshold;
      lag_start <= peak_candidate > CAND_W'(span_setting) ?
          LAG_W'(peak_candidate - CAND_W'(span_setting)) : '0;
      lag_hit <= 1'b0;
      first_lag <= LAG_W'(peak_candidate);
    end else if (state == LAGS && magnitude_valid && !lag_hit && magnitude >= lag_limit &&
                 LAG_W'(candidate) >= lag_start && LAG_W'(candidate) <= LAG_W'(peak_candidate)) begin
      lag_hit   <= 1'b1;
      first_lag <= LAG_W'(candidate);
    end
  end

  // third pass: taps from the first path on
  logic send_valid;
  logic [TURN_W-1:0] send_offset;
  logic send_done;

  assign send_valid = state == SEND && turn >= {1'b0, first_lag};
  assign send_offset = turn - {1'b0, first_lag};
  assign send_done = send_valid && sync_taps.ready && send_offset == TURN_W'(CIR_TAPS - 1);
  assign rotate = lag_pass || (state == SEND && (!send_valid || sync_taps.ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      turn <= '0;
    end else if (!(state == READOUT || state == LAGS || state == SEND) || magnitude_last) begin
      turn <= '0;
    end else if (rotate) begin
      turn <= turn + 1'b1;
    end
  end

  assign sync_taps.valid = send_valid;
  assign sync_taps.header = job_header;
  assign sync_taps.tap = TAP_W'(send_offset);
  assign sync_taps.last = send_offset == TURN_W'(CIR_TAPS - 1);

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      sync_taps.value[a][0] = turn[LAG_W] ? '0 : tail_re[a];
      sync_taps.value[a][1] = turn[LAG_W] ? '0 : tail_im[a];
    end
  end

  // sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      step  <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (in_valid && in_first) begin
            state <= BEATS;
          end
        end
        BEATS: begin
          step <= '0;
          if (sync_job ? in_last : magnitude_last) begin
            state <= sync_job ? READOUT : QUALITY;
          end
        end
        READOUT: begin
          step <= '0;
          if (magnitude_last) begin
            state <= QUALITY;
          end
        end
        QUALITY: begin
          step <= step + 1'b1;
          if (quality_done) begin
            if (!sync_job) begin
              state <= PATH;
            end else begin
              state <= accepted ? LAGS : IDLE;
            end
          end
        end
        PATH: begin
          if (path_done) begin
            state <= REPORT;
          end
        end
        LAGS: begin
          if (magnitude_last) begin
            state <= SEND;
          end
        end
        SEND: begin
          if (send_done) begin
            state <= IDLE;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // LTS result
  logic [CAND_W-1:0] report_candidate;

  assign report_candidate = decision && path_hit ? {1'b0, path_candidate} : peak_candidate;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing.lts_valid <= 1'b0;
    end else begin
      timing.lts_valid <= state == REPORT;
    end
  end

  always_ff @(posedge clk) begin
    if (state == REPORT) begin
      timing.accept <= decision;
      timing.first_path <= job_start + index_t'(report_candidate);
      timing.peak_index <= job_start + index_t'(peak_candidate);
      timing.peak_magnitude <= peak;
    end
  end

  // sync result
  logic sync_report;

  assign sync_report = send_done || (quality_done && sync_job && !accepted);

  always_ff @(posedge clk) begin
    if (state == REPORT || sync_report) begin
      timing.burst_id <= job_header.burst_id;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing.sync_valid <= 1'b0;
    end else begin
      timing.sync_valid <= sync_report;
    end
  end

  always_ff @(posedge clk) begin
    if (sync_report) begin
      timing.sync_word  <= job_header.symbol;
      timing.sync_found <= send_done;
      timing.sync_shift <= send_done ? 8'($signed({1'b0, first_lag}) - NOMINAL_LAG) : '0;
    end
  end

endmodule
