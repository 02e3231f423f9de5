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
  localparam int TERM_W = DERO_W + 1;
  localparam int ACC_W = TERM_W + $clog2(TAPS) + 1;
  localparam int MAG_SHIFT = ACC_W - DERO_W;
  localparam int SQUARE_W = 2 * DERO_W;
  localparam int MAG_W = 32;
  localparam int SUM_W = MAG_W + LOG2N_MAX;
  localparam int CAND_W = LOG2N_MAX + 1;
  localparam int BEAT_W = CAND_W + 1;
  localparam int QUALITY_W = 16;
  localparam int RATIO_W = 8;
  localparam int QUALITY_FRAC = 8;
  localparam int RATIO_FRAC = 8;
  localparam int PRODUCT_W = MAG_W + QUALITY_W;
  localparam int STEP_W = $clog2(QUALITY_W + 2);
  localparam int RAM_AW = $clog2(NMAX);
  localparam int RAM_LATENCY = 2;

  typedef enum logic [2:0] {
    IDLE,
    SEARCH,
    QUALITY,
    SCAN,
    REPORT
  } state_e;

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  state_e state;

  // the job type, symbol and end fields do not steer the search
  /* verilator lint_off UNUSEDSIGNAL */
  job_header_t header;
  logic taps_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign header = corr.header;
  assign taps_ready = sync_taps.ready;

  // input stage
  logic in_valid;
  logic in_first;
  logic in_last;
  term_t [NANT-1:0] sum_parts;
  term_t [NANT-1:0] diff_parts;
  logic [TAPS-1:0][1:0] reference;
  logic [BEAT_W-1:0] beat;

  logic job_poison;
  burst_id_t job_burst;
  logic job_bank;
  logic [LOG2N_W-1:0] job_log2n;
  index_t job_start;

  // ref_k = (+-1 +-j) and x conj(ref_k) needs only x_re + x_im and x_re - x_im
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
        beat <= corr.first ? BEAT_W'(1) : beat + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (corr.valid) begin
      for (int a = 0; a < NANT; a++) begin
        if (a == 0 || header.two_ant) begin
          sum_parts[a]  <= TERM_W'(corr.sample[a].re) + TERM_W'(corr.sample[a].im);
          diff_parts[a] <= TERM_W'(corr.sample[a].re) - TERM_W'(corr.sample[a].im);
        end else begin
          sum_parts[a]  <= '0;
          diff_parts[a] <= '0;
        end
      end
      reference <= cfg.mode[header.bank].lts_ref;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_poison <= 1'b0;
    end else if (corr.valid) begin
      job_poison <= (corr.first ? 1'b0 : job_poison) || corr.poison || header.poison;
    end
  end

  always_ff @(posedge clk) begin
    if (corr.valid && corr.first) begin
      job_burst <= header.burst_id;
      job_bank  <= header.bank;
      job_log2n <= header.log2n;
      job_start <= corr.index;
    end
  end

  // correlator cells
  acc_t [NANT-1:0][TAPS-1:0] cell_re;
  acc_t [NANT-1:0][TAPS-1:0] cell_im;
  logic corr_valid;
  logic corr_last;

  function automatic term_t term_re(logic [1:0] code, term_t sum_part, term_t diff_part);
    case (code)
      2'b00:   return sum_part;
      2'b01:   return -diff_part;
      2'b10:   return diff_part;
      default: return -sum_part;
    endcase
  endfunction

  function automatic term_t term_im(logic [1:0] code, term_t sum_part, term_t diff_part);
    case (code)
      2'b00:   return -diff_part;
      2'b01:   return -sum_part;
      2'b10:   return sum_part;
      default: return diff_part;
    endcase
  endfunction

  for (genvar a = 0; a < NANT; a++) begin : g_antenna
    for (genvar k = 0; k < TAPS; k++) begin : g_cell
      acc_t previous_re;
      acc_t previous_im;

      if (k == 0) begin : g_head
        assign previous_re = '0;
        assign previous_im = '0;
      end else begin : g_chain
        assign previous_re = cell_re[a][k-1];
        assign previous_im = cell_im[a][k-1];
      end

      always_ff @(posedge clk) begin
        if (in_valid) begin
          cell_re[a][k] <= previous_re + ACC_W'(term_re(reference[k], sum_parts[a], diff_parts[a]));
          cell_im[a][k] <= previous_im + ACC_W'(term_im(reference[k], sum_parts[a], diff_parts[a]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_valid <= 1'b0;
      corr_last  <= 1'b0;
    end else begin
      corr_valid <= in_valid && beat >= BEAT_W'(TAPS) && state == SEARCH;
      corr_last  <= in_last && state == SEARCH;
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
          cell_re[a][TAPS-1][ACC_W-1:MAG_SHIFT]
      ) * $signed(
          cell_re[a][TAPS-1][ACC_W-1:MAG_SHIFT]
      ));
      squares[a][1] <= SQUARE_W'($signed(
          cell_im[a][TAPS-1][ACC_W-1:MAG_SHIFT]
      ) * $signed(
          cell_im[a][TAPS-1][ACC_W-1:MAG_SHIFT]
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
      square_valid <= corr_valid;
      square_last <= corr_last;
      magnitude_valid <= square_valid;
      magnitude_last <= square_last;
    end
  end

  // magnitude buffer, peak and sum
  logic [CAND_W-1:0] candidate;
  logic [CAND_W-1:0] peak_candidate;
  logic [ MAG_W-1:0] peak;
  logic [ SUM_W-1:0] total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      candidate <= '0;
    end else if (state == IDLE) begin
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
    end else if (magnitude_valid) begin
      total <= total + SUM_W'(magnitude);
      if (candidate == '0 || magnitude > peak) begin
        peak <= magnitude;
        peak_candidate <= candidate;
      end
    end
  end

  // quality and first-path threshold, one bit per cycle
  logic [STEP_W-1:0] step;
  logic [PRODUCT_W-1:0] quality_product;
  logic [MAG_W+RATIO_W-1:0] ratio_product;
  logic [PRODUCT_W-1:0] mean_addend;
  logic [MAG_W+RATIO_W-1:0] peak_addend;
  logic [QUALITY_W-1:0] quality_bits;
  logic [RATIO_W-1:0] ratio_bits;
  logic [QUALITY_W-1:0] quality_setting;
  logic [RATIO_W-1:0] ratio_setting;
  logic [GUARD_W-1:0] span_setting;
  logic accepted;

  assign quality_setting = cfg.mode[job_bank].peak_quality;
  assign ratio_setting = cfg.mode[job_bank].first_path_ratio;
  assign span_setting = cfg.mode[job_bank].first_path_span;

  always_ff @(posedge clk) begin
    if (state == QUALITY) begin
      if (step == '0) begin
        quality_product <= '0;
        ratio_product <= '0;
        mean_addend <= PRODUCT_W'(total >> job_log2n);
        peak_addend <= (MAG_W + RATIO_W)'(peak);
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

  assign accepted = !job_poison && peak != '0 &&
      (PRODUCT_W'(peak) << QUALITY_FRAC) >= quality_product;

  // first-path scan
  logic [CAND_W-1:0] scan_address;
  logic [CAND_W-1:0] scan_end;
  logic scan_read;
  logic [RAM_LATENCY-1:0] read_pending;
  logic [RAM_LATENCY-1:0][CAND_W-1:0] read_candidate;
  logic [MAG_W-1:0] buffer_rdata;
  logic scan_hit;
  logic hit_found;
  logic [CAND_W-1:0] first_candidate;
  logic scan_done;

  assign scan_read = state == SCAN && !hit_found && !scan_hit && $signed(
      scan_end - scan_address
  ) >= 0;
  assign scan_hit = read_pending[RAM_LATENCY-1] &&
      ((MAG_W + RATIO_W)'(buffer_rdata) << RATIO_FRAC) >= ratio_product;
  assign scan_done = read_pending == '0 && (hit_found || $signed(scan_end - scan_address) < 0);

  always_ff @(posedge clk) begin
    if (state == QUALITY) begin
      scan_address <= peak_candidate > CAND_W'(span_setting) ?
          peak_candidate - CAND_W'(span_setting) : '0;
      scan_end <= peak_candidate;
      first_candidate <= peak_candidate;
      hit_found <= 1'b0;
    end else if (state == SCAN) begin
      if (scan_read) begin
        scan_address <= scan_address + 1'b1;
      end
      if (scan_hit && !hit_found) begin
        hit_found <= 1'b1;
        first_candidate <= read_candidate[RAM_LATENCY-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
    end else begin
      read_pending <= {read_pending[RAM_LATENCY-2:0], scan_read};
    end
  end

  always_ff @(posedge clk) begin
    read_candidate <= {read_candidate[RAM_LATENCY-2:0], scan_address};
  end

  ok_ram_sp #(
      .DEPTH(NMAX),
      .WIDTH(MAG_W)
  ) u_magnitudes (
      .clk  (clk),
      .en   (magnitude_valid || scan_read),
      .we   (magnitude_valid),
      .addr (magnitude_valid ? RAM_AW'(candidate) : RAM_AW'(scan_address)),
      .wdata(magnitude),
      .rdata(buffer_rdata)
  );

  // search sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= IDLE;
      step  <= '0;
    end else begin
      case (state)
        IDLE: begin
          if (in_valid && in_first) begin
            state <= SEARCH;
          end
        end
        SEARCH: begin
          step <= '0;
          if (magnitude_last) begin
            state <= QUALITY;
          end
        end
        QUALITY: begin
          step <= step + 1'b1;
          if (step == STEP_W'(QUALITY_W + 1)) begin
            state <= accepted ? SCAN : REPORT;
          end
        end
        SCAN: begin
          if (scan_done) begin
            state <= REPORT;
          end
        end
        default: begin
          state <= IDLE;
        end
      endcase
    end
  end

  // result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timing.lts_valid <= 1'b0;
    end else begin
      timing.lts_valid <= state == REPORT;
    end
  end

  always_ff @(posedge clk) begin
    if (state == REPORT) begin
      timing.burst_id <= job_burst;
      timing.accept <= accepted;
      timing.first_path <= job_start + index_t'(first_candidate);
      timing.peak_index <= job_start + index_t'(peak_candidate);
      timing.peak_magnitude <= peak;
    end
  end

  // sync-word lag bank not built yet
  assign timing.sync_valid = 1'b0;
  assign timing.sync_word = '0;
  assign timing.sync_found = 1'b0;
  assign timing.sync_shift = '0;
  assign sync_taps.valid = 1'b0;
  assign sync_taps.header = '0;
  assign sync_taps.tap = '0;
  assign sync_taps.value = '0;
  assign sync_taps.last = 1'b0;

endmodule
