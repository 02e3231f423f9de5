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
  localparam int SUM_W = LTS_MAG_W + LOG2N_MAX;
  localparam int CAND_W = LOG2N_MAX + 1;
  localparam int BEAT_W = CAND_W + 1;
  localparam int QUALITY_W = 16;
  localparam int RATIO_W = 8;
  localparam int QUALITY_FRAC = 8;
  localparam int RATIO_FRAC = 8;
  localparam int PRODUCT_W = MAG_W + QUALITY_W;
  localparam int RATIO_PRODUCT_W = MAG_W + RATIO_W;
  localparam int PRODUCT_STEP = 2;
  localparam int PRODUCT_STEPS = QUALITY_W / PRODUCT_STEP;
  localparam int STEP_W = $clog2(PRODUCT_STEPS + 2);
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
  logic in_sync;
  logic in_chip_enable;
  logic in_chip_negative;
  term_t [NANT-1:0] part_a;
  term_t [NANT-1:0] part_b;

  // settings of the job's bank, latched at the first beat so that software rewriting the bank
  // cannot change a job in progress
  logic [SYNC_LEN_W-1:0] kept_len;
  logic [SYNC_LEN_MAX-1:0] kept_chips;
  logic [LTS_REF_TAPS-1:0][1:0] kept_lts_ref;
  logic [QUALITY_W-1:0] quality_setting;
  logic [RATIO_W-1:0] ratio_setting;
  logic [GUARD_W-1:0] span_setting;
  logic [SYNC_LEN_W-1:0] job_len;
  logic first_chip;

  assign beat_sync = header.job_type == JOB_SYNC_CORR;

  always_ff @(posedge clk) begin
    if (corr.valid && corr.first) begin
      kept_len <= cfg.mode[header.bank].sync_len;
      kept_chips <= cfg.mode[header.bank].sync_chips;
      kept_lts_ref <= cfg.mode[header.bank].lts_ref;
      quality_setting <= beat_sync ? cfg.mode[header.bank].sync_quality :
          cfg.mode[header.bank].peak_quality;
      ratio_setting <= cfg.mode[header.bank].first_path_ratio;
      span_setting <= cfg.mode[header.bank].first_path_span;
    end
  end

  // the first beat reads the bank directly, later beats the latched copy
  assign job_len = corr.first ? cfg.mode[header.bank].sync_len : kept_len;
  assign first_chip = cfg.mode[header.bank].sync_chips[0];
  assign chip_index = corr.first ? '0 : beat;
  assign chips = {1'b0, kept_chips};
  assign chip_enable = chip_index < BEAT_W'(job_len);
  assign chip_negative = chip_enable && (corr.first ? first_chip :
      chips[chip_index[SYNC_LEN_W-1:0]]);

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

  always_ff @(posedge clk) begin
    in_sync <= beat_sync;
    in_chip_enable <= chip_enable;
    in_chip_negative <= chip_negative;
  end

  // the bank works one cycle behind the input stage, so its controls are registered per cell
  logic cell_valid;
  logic cell_first;
  logic cell_last;
  logic [BEAT_W-1:0] cell_beat;
  term_t [NANT-1:0] cell_part_a;
  term_t [NANT-1:0] cell_part_b;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cell_valid <= 1'b0;
      cell_first <= 1'b0;
      cell_last  <= 1'b0;
    end else begin
      cell_valid <= in_valid;
      cell_first <= in_first;
      cell_last  <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    cell_beat   <= beat;
    cell_part_a <= part_a;
    cell_part_b <= part_b;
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
  logic rotate_next;
  logic shift_next;
  acc_t [NANT-1:0] tail_re;
  acc_t [NANT-1:0] tail_im;

  ok_timing_bank #(
      .TERM_W(TERM_W),
      .ACC_W (ACC_W)
  ) u_bank (
      .clk(clk),
      .rst_n(rst_n),
      .beat_clear(corr.valid && corr.first),
      .beat_valid(in_valid),
      .beat_first(in_first),
      .beat_sync(in_sync),
      .lts_ref(kept_lts_ref),
      .chip_enable(in_chip_enable),
      .chip_negative(in_chip_negative),
      .part_a(cell_part_a),
      .part_b(cell_part_b),
      .rotate_next(shift_next),
      .tail_re(tail_re),
      .tail_im(tail_im)
  );

  // lags leave the bank in increasing order while it rotates
  logic [TURN_W-1:0] turn;
  logic [TURN_W-1:0] turn_next;
  logic lag_pass;
  logic search_valid;
  logic search_last;
  logic tail_valid;
  logic tail_last;

  assign lag_pass   = rotate && (state == READOUT || state == LAGS);
  assign tail_valid = search_valid || lag_pass;
  assign tail_last  = search_last || (lag_pass && turn[LAG_W-1:0] == LAG_W'(TAPS - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      search_valid <= 1'b0;
      search_last  <= 1'b0;
    end else begin
      search_valid <= cell_valid && cell_beat >= BEAT_W'(TAPS) && state == BEATS && !sync_job;
      search_last  <= cell_last && state == BEATS && !sync_job;
    end
  end

  // combined magnitude, each square from its byte products
  localparam int HALF_W = SQUARE_IN_W / 2;

  logic [NANT-1:0][1:0][SQUARE_IN_W-1:0] upper_squares;
  logic signed [NANT-1:0][1:0][SQUARE_IN_W:0] cross_products;
  logic [NANT-1:0][1:0][SQUARE_IN_W-1:0] lower_squares;
  logic product_valid;
  logic product_last;
  logic [NANT-1:0][1:0][SQUARE_W-1:0] squares;
  logic square_valid;
  logic square_last;
  logic [MAG_W-1:0] magnitude;
  logic magnitude_valid;
  logic magnitude_last;

  logic [NANT-1:0][1:0][SQUARE_IN_W-1:0] square_inputs;

  for (genvar a = 0; a < NANT; a++) begin : g_square_input
    assign square_inputs[a][0] = tail_re[a][ACC_W-1:MAG_SHIFT];
    assign square_inputs[a][1] = tail_im[a][ACC_W-1:MAG_SHIFT];
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      for (int p = 0; p < 2; p++) begin
        upper_squares[a][p] <= SQUARE_IN_W'($signed(
            square_inputs[a][p][SQUARE_IN_W-1:HALF_W]
        ) * $signed(
            square_inputs[a][p][SQUARE_IN_W-1:HALF_W]
        ));
        cross_products[a][p] <= $signed(
            square_inputs[a][p][SQUARE_IN_W-1:HALF_W]
        ) * $signed(
            {1'b0, square_inputs[a][p][HALF_W-1:0]}
        );
        lower_squares[a][p] <= square_inputs[a][p][HALF_W-1:0] * square_inputs[a][p][HALF_W-1:0];
      end
    end
  end

  // x^2 = 2^16 upper^2 + 2^9 upper lower + lower^2, with a signed upper byte
  always_ff @(posedge clk) begin
    for (int a = 0; a < NANT; a++) begin
      for (int p = 0; p < 2; p++) begin
        squares[a][p] <= (SQUARE_W'(upper_squares[a][p]) << SQUARE_IN_W) +
            (SQUARE_W'($signed(cross_products[a][p])) << (HALF_W + 1)) +
            SQUARE_W'(lower_squares[a][p]);
      end
    end
    magnitude <= MAG_W'(squares[0][0]) + MAG_W'(squares[0][1]) + MAG_W'(squares[1][0]) +
        MAG_W'(squares[1][1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_valid <= 1'b0;
      product_last <= 1'b0;
      square_valid <= 1'b0;
      square_last <= 1'b0;
      magnitude_valid <= 1'b0;
      magnitude_last <= 1'b0;
    end else begin
      product_valid <= tail_valid;
      product_last <= tail_valid && tail_last;
      square_valid <= product_valid;
      square_last <= product_last;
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

  // quality and first-path threshold, two multiplier bits per cycle
  logic [STEP_W-1:0] step;
  logic quality_done;
  logic ratio_done;
  logic [PRODUCT_W-1:0] quality_product;
  logic [RATIO_PRODUCT_W-1:0] ratio_product;
  logic [PRODUCT_W-1:0] mean_addend;
  logic [RATIO_PRODUCT_W-1:0] peak_addend;
  logic [QUALITY_W-1:0] quality_bits;
  logic [RATIO_W-1:0] ratio_bits;
  logic [SUM_W-1:0] mean;
  logic [MAG_W-1:0] threshold;
  logic accepted;

  assign mean = sync_job ? total >> LAG_W : total >> job_log2n;
  assign quality_done = state == QUALITY && step == STEP_W'(PRODUCT_STEPS + 1);
  assign ratio_done = state == QUALITY && step == STEP_W'(RATIO_W / PRODUCT_STEP + 1);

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
        quality_product <= quality_product + (quality_bits[0] ? mean_addend : '0) +
            (quality_bits[1] ? mean_addend << 1 : '0);
        ratio_product <= ratio_product + (ratio_bits[0] ? peak_addend : '0) +
            (ratio_bits[1] ? peak_addend << 1 : '0);
        mean_addend <= mean_addend << PRODUCT_STEP;
        peak_addend <= peak_addend << PRODUCT_STEP;
        quality_bits <= quality_bits >> PRODUCT_STEP;
        ratio_bits <= ratio_bits >> PRODUCT_STEP;
      end
    end
  end

  // 256 M >= R P holds exactly when M >= ceil(R P / 256)
  assign threshold = MAG_W'((ratio_product + RATIO_PRODUCT_W'((1 << RATIO_FRAC) - 1)) >> RATIO_FRAC);
  assign accepted = !job_poison && peak != '0 &&
      (PRODUCT_W'(peak) << QUALITY_FRAC) >= quality_product;

  // LTS first path in a fixed number of cycles, started once R P is formed
  logic path_start;

  assign path_start = ratio_done && !sync_job;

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
      .start(path_start),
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

  logic [CAND_W-1:0] report_candidate;

  assign report_candidate = decision && path_hit ? {1'b0, path_candidate} : peak_candidate;

  // Distance from first path to peak of the latest searches, for the words of their bursts. A
  // burst's words come while it holds the framer's plan half, after at most the searches of the
  // bursts waiting behind it in the hand-over queue and the acquisition half.
  localparam int KEPT = HANDOVER_DEPTH + 2;

  logic [KEPT-1:0] kept_valid;
  burst_id_t kept_burst[KEPT];
  logic [CAND_W-1:0] kept_distance[KEPT];
  logic [CAND_W-1:0] distance;
  localparam int NEAR_W = LAG_W + 2;

  logic signed [  CAND_W:0] anchor_full;
  logic signed [NEAR_W-1:0] anchor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_valid <= '0;
    end else if (state == REPORT) begin
      kept_valid <= {kept_valid[KEPT-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (state == REPORT) begin
      for (int slot = KEPT - 1; slot > 0; slot--) begin
        kept_burst[slot] <= kept_burst[slot-1];
        kept_distance[slot] <= kept_distance[slot-1];
      end
      kept_burst[0] <= job_header.burst_id;
      kept_distance[0] <= decision ? peak_candidate - report_candidate : '0;
    end
  end

  // the later search of the word's burst wins
  always_comb begin
    distance = '0;
    for (int slot = KEPT - 1; slot >= 0; slot--) begin
      if (kept_valid[slot] && kept_burst[slot] == job_header.burst_id) begin
        distance = kept_distance[slot];
      end
    end
  end

  // an anchor outside the bank gives the same median as one just outside it, so it is kept in a few bits
  function automatic logic signed [NEAR_W-1:0] anchor_near(logic signed [CAND_W:0] value);
    if (value < -2) begin
      return NEAR_W'(-2);
    end else if (value > (CAND_W + 1)'(TAPS + 1)) begin
      return NEAR_W'(TAPS + 1);
    end
    return NEAR_W'(value);
  endfunction

  assign anchor_full = $signed({1'b0, peak_candidate}) - $signed({1'b0, distance});

  always_ff @(posedge clk) begin
    if (quality_done) begin
      anchor <= anchor_near(anchor_full);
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

  // third pass: taps from two lags before the reported shift, through two holding registers
  // turn steps through lags -2 and -1 first, while the bank stays put
  localparam int HELD_W = 2;

  typedef struct packed {
    logic signed [NANT-1:0][1:0][ACC_W-1:0] value;
    logic [TAP_W-1:0] tap;
    logic last;
  } tap_t;

  logic dead_zone;
  logic signed [NEAR_W-1:0] path_lag;
  logic signed [NEAR_W-1:0] early;
  logic signed [NEAR_W-1:0] late;
  logic signed [NEAR_W-1:0] reference;
  logic [LAG_W-1:0] reference_lag;
  logic [TURN_W-1:0] send_start;
  logic [TURN_W-1:0] send_offset;
  logic send_outside;
  logic send_push;
  logic send_pop;
  logic send_done;
  logic pushed_all;
  logic [HELD_W-1:0] held;
  logic [HELD_W-1:0] held_next;
  tap_t tap_in;
  tap_t tap_head;
  tap_t tap_spare;

  // the word's reference lag is the median of the nominal lag, its first path and the place its
  // peak gives the search's first path, so one of them alone moves neither the windows nor the
  // taps. first_lag cannot change at the last lag of the pass, so the copies are ready for the
  // send pass.
  assign path_lag = $signed({2'b0, first_lag});
  assign early = anchor < path_lag ? anchor : path_lag;
  assign late = anchor < path_lag ? path_lag : anchor;

  always_comb begin
    if (early > NEAR_W'(NOMINAL_LAG)) begin
      reference = early;
    end else if (late < NEAR_W'(NOMINAL_LAG)) begin
      reference = late;
    end else begin
      reference = NEAR_W'(NOMINAL_LAG);
    end
  end

  always_ff @(posedge clk) begin
    reference_lag <= LAG_W'(reference);
    dead_zone <= reference >= NEAR_W'(NOMINAL_LAG - SYNC_DEAD_ZONE + 1) &&
        reference <= NEAR_W'(NOMINAL_LAG + SYNC_DEAD_ZONE - 1);
    send_start <= {1'b0, LAG_W'(reference)};
  end

  assign send_offset = turn - send_start;
  assign send_outside = turn < TURN_W'(SYNC_PRE_TAPS) || turn >= TURN_W'(TAPS + SYNC_PRE_TAPS);
  assign send_push = rotate && state == SEND && turn >= send_start && !pushed_all;
  assign send_pop = held != '0 && sync_taps.ready;
  assign send_done = send_pop && tap_head.last;
  assign held_next = held + HELD_W'(send_push) - HELD_W'(send_pop);

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      tap_in.value[a][0] = send_outside ? '0 : tail_re[a];
      tap_in.value[a][1] = send_outside ? '0 : tail_im[a];
    end
    tap_in.tap  = TAP_W'(send_offset);
    tap_in.last = send_offset == TURN_W'(CIR_TAPS - 1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      pushed_all <= 1'b0;
    end else begin
      held <= held_next;
      if (state != SEND) begin
        pushed_all <= 1'b0;
      end else if (send_push && tap_in.last) begin
        pushed_all <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_push && (held == '0 || (held == HELD_W'(1) && send_pop))) begin
      tap_head <= tap_in;
    end else if (send_pop) begin
      tap_head <= tap_spare;
    end
    if (send_push) begin
      tap_spare <= tap_in;
    end
  end

  assign sync_taps.valid = held != '0;
  assign sync_taps.header = job_header;
  assign sync_taps.tap = tap_head.tap;
  assign sync_taps.last = tap_head.last;
  assign sync_taps.value = tap_head.value;

  // sequence
  state_e state_next;

  always_comb begin
    state_next = state;
    case (state)
      IDLE: begin
        if (cell_valid && cell_first) begin
          state_next = BEATS;
        end
      end
      BEATS: begin
        if (sync_job ? cell_last : magnitude_last) begin
          state_next = sync_job ? READOUT : QUALITY;
        end
      end
      READOUT: begin
        if (magnitude_last) begin
          state_next = QUALITY;
        end
      end
      QUALITY: begin
        if (quality_done) begin
          if (!sync_job) begin
            state_next = PATH;
          end else begin
            state_next = accepted ? LAGS : IDLE;
          end
        end
      end
      PATH: begin
        if (path_done) begin
          state_next = REPORT;
        end
      end
      LAGS: begin
        if (magnitude_last) begin
          state_next = SEND;
        end
      end
      SEND: begin
        if (send_done) begin
          state_next = IDLE;
        end
      end
      default: begin
        state_next = IDLE;
      end
    endcase
  end

  // the rotation is decided a cycle ahead, so sync_taps.ready never reaches the cells
  always_comb begin
    if (!(state == READOUT || state == LAGS || state == SEND) || magnitude_last) begin
      turn_next = '0;
    end else if (rotate) begin
      turn_next = turn + 1'b1;
    end else begin
      turn_next = turn;
    end
  end

  // the lag pass after the quality step starts a cycle late, to keep the compare off this path
  logic pass_next;
  logic send_next;

  assign pass_next = !turn_next[LAG_W] && ((state == BEATS && sync_job && cell_last) ||
      ((state == READOUT || state == LAGS) && !magnitude_last));
  assign send_next = ((state == LAGS && magnitude_last) ||
      (state == SEND && !send_done)) && held_next < HELD_W'(2);
  assign rotate_next = pass_next || send_next;
  assign shift_next = pass_next || (send_next && turn_next >= TURN_W'(SYNC_PRE_TAPS));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= IDLE;
      step   <= '0;
      turn   <= '0;
      rotate <= 1'b0;
    end else begin
      state  <= state_next;
      turn   <= turn_next;
      rotate <= rotate_next;
      if (state == QUALITY) begin
        step <= step + 1'b1;
      end else begin
        step <= '0;
      end
    end
  end

  // LTS result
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
      timing.sync_word <= job_header.symbol;
      timing.sync_found <= send_done;
      timing.sync_shift <= send_done && !dead_zone ? 8'($signed(
          {1'b0, reference_lag}
      ) - NOMINAL_LAG) : '0;
    end
  end

endmodule
