module ok_chest
  import ok_pkg::*;
  import ok_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ok_cfg_if.chest      cfg,
    ok_bin_if.sink       fft_bins,
    ok_tap_if.sink       sync_taps,
    ok_tap_if.source     cir,
    ok_bin_if.source     data_bins,
    ok_store_rd_if.store store,
    ok_status_if.chest   status
);

  localparam int GUARD_COUNT_W = $clog2(STORE_GUARD + 1);

  typedef enum logic [2:0] {
    ENGINE_IDLE,
    ENGINE_COPY1,
    ENGINE_COPY2,
    ENGINE_REFRESH,
    ENGINE_DRAIN
  } engine_e;

  typedef struct packed {
    logic [LOG2N_W-1:0] log2n;
    logic two_ant;
    logic [GUARD_W-1:0] backoff;
    logic smooth_en;
    logic [SMOOTH_TAPS-1:0][COEF_W-1:0] smooth_coef;
    logic [RECIP_W-1:0] lts_used_recip;
  } settings_t;

  typedef struct packed {
    job_header_t header;
    logic marker;
    bin_kind_e kind;
    logic [BIN_IDX_W-1:0] bin;
    logic pilot_negative;
    bin_t [NANT-1:0] data;
    logic first;
    logic last;
  } beat_t;

  // job state
  engine_e                          engine;
  logic                             engine_idle;
  logic                             copy2_busy;
  logic                             draining_copy2;
  logic                             draining_refresh;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             update_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             refresh_slot;
  burst_id_t                        job_burst;
  settings_t                        settings;
  logic                             settings_held;

  // input routing
  logic                             head_forward;
  logic                             head_lts;
  logic                             head_copy2;
  logic                             head_refresh;
  logic                             refresh_ok;
  logic                             refresh_ready;
  logic                             accept_refresh;
  logic                             lts_ready;
  logic                             forward_ready;
  logic                             forward_open;
  logic                             marker_push;
  logic                             product_busy;
  logic                             closed_held;
  burst_id_t                        closed_burst;
  logic                             accept_lts;
  logic                             accept_start;

  // forwarding
  beat_t                            head_beat;
  beat_t                            out_beat;
  logic                             fifo_in_valid;
  logic                             fifo_in_ready;
  logic        [               1:0] fifo_count;
  logic        [ GUARD_COUNT_W-1:0] guard_count;

  // stores
  logic                             copy_write;
  logic        [     BIN_IDX_W-1:0] copy_addr;
  logic        [       STORE_W-1:0] copy_data;
  logic        [       STORE_W-1:0] copy_word;
  logic                             store_write;
  logic        [     BIN_IDX_W-1:0] store_addr;
  logic        [       STORE_W-1:0] store_data;
  logic        [       STORE_W-1:0] store_word;
  logic        [STORE_RD_LATENCY:1] read_pending;

  // datapath
  logic                             combined_valid;
  logic                             combined_copy2;
  logic                             combined_start;
  logic                             combined_last;
  logic                             combined_used;
  logic        [               1:0] combined_weight;
  logic        [     BIN_IDX_W-1:0] combined_bin;
  logic        [    PHASE_BITS-1:0] combined_phase;
  sum_t        [          NANT-1:0] combined_sum;
  sum_t        [          NANT-1:0] combined_diff;
  logic                             combine_busy;
  logic                             refresh_busy;
  logic                             refresh_write;
  logic        [     BIN_IDX_W-1:0] refresh_addr;
  logic        [       STORE_W-1:0] refresh_data;
  logic                             smooth_write;
  logic        [     BIN_IDX_W-1:0] smooth_addr;
  logic        [       STORE_W-1:0] smooth_data;
  logic        [     REFRESH_W-1:0] refresh_period   [            2];
  logic        [  AVG_WEIGHT_W-1:0] avg_weight       [            2];
  logic        [ SYNC_CHANGE_W-1:0] sync_change_shift[            2];
  logic                             update_done;
  logic                             smooth_busy;
  logic                             stats_busy;
  logic        [        FP16_W-1:0] noise_var;
  logic        [        FP16_W-1:0] snr;

  // shared binary16 converters
  v_t          [          NANT-1:0] copy_value;
  logic signed [               7:0] copy_exponent;
  logic signed [      SMOOTH_W-1:0] smooth_value     [CONVERT_PARTS];
  logic signed [ REFRESH_FIX_W-1:0] refresh_value    [CONVERT_PARTS];
  logic signed [     CONVERT_W-1:0] convert_value    [CONVERT_PARTS];
  logic signed [               7:0] convert_exponent;
  logic        [       STORE_W-1:0] convert_half;
  logic        [       STORE_W-1:0] convert_word;
  logic signed [ REFRESH_FIX_W-1:0] convert_fixed    [CONVERT_PARTS];

  // input routing
  assign head_forward = fft_bins.marker || fft_bins.header.job_type == JOB_DATA;
  assign head_lts = !fft_bins.marker
      && (fft_bins.header.job_type == JOB_LTS1 || fft_bins.header.job_type == JOB_LTS2);
  assign head_copy2 = fft_bins.header.job_type == JOB_LTS2;
  assign head_refresh = !fft_bins.marker && fft_bins.header.job_type == JOB_SYNC_REFRESH;
  assign engine_idle = engine == ENGINE_IDLE;

  // copy 2 and a refresh write the working store, so data reads must have finished
  assign refresh_ok = fifo_count == '0 && guard_count == '0;

  always_comb begin
    case (engine)
      ENGINE_COPY1, ENGINE_COPY2: lts_ready = 1'b1;
      ENGINE_IDLE: lts_ready = !head_copy2 || refresh_ok;
      default: lts_ready = 1'b0;
    endcase
  end

  // an aborted burst can end right after copy 2 or a refresh, so its end marker waits for the
  // update like a data beat, and also for a running matrix product, whose bank it frees
  assign forward_open  = engine_idle && !(fft_bins.marker && product_busy);
  assign forward_ready = fifo_in_ready && forward_open;

  always_comb begin
    case (engine)
      ENGINE_REFRESH: refresh_ready = !refresh_slot;
      ENGINE_IDLE: refresh_ready = refresh_ok;
      default: refresh_ready = 1'b0;
    endcase
  end

  always_comb begin
    if (!rst_n) begin
      fft_bins.ready = 1'b0;
    end else if (head_forward) begin
      fft_bins.ready = forward_ready;
    end else if (head_lts) begin
      fft_bins.ready = lts_ready;
    end else if (head_refresh) begin
      fft_bins.ready = refresh_ready;
    end else begin
      fft_bins.ready = 1'b1;
    end
  end

  assign accept_lts = fft_bins.valid && fft_bins.ready && head_lts;
  assign accept_start = accept_lts && engine_idle;
  assign accept_refresh = fft_bins.valid && fft_bins.ready && head_refresh;

  // job sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine <= ENGINE_IDLE;
      draining_copy2 <= 1'b0;
      draining_refresh <= 1'b0;
    end else begin
      case (engine)
        ENGINE_IDLE: begin
          if (accept_lts) begin
            draining_copy2   <= head_copy2;
            draining_refresh <= 1'b0;
            if (fft_bins.last) begin
              engine <= ENGINE_DRAIN;
            end else begin
              engine <= head_copy2 ? ENGINE_COPY2 : ENGINE_COPY1;
            end
          end else if (accept_refresh) begin
            draining_copy2 <= 1'b0;
            draining_refresh <= 1'b1;
            engine <= fft_bins.last ? ENGINE_DRAIN : ENGINE_REFRESH;
          end
        end
        ENGINE_COPY1, ENGINE_COPY2: begin
          if (accept_lts && fft_bins.last) begin
            engine <= ENGINE_DRAIN;
          end
        end
        ENGINE_REFRESH: begin
          if (accept_refresh && fft_bins.last) begin
            engine <= ENGINE_DRAIN;
          end
        end
        default: begin
          if (!combine_busy && !smooth_busy && !stats_busy && !refresh_busy) begin
            engine <= ENGINE_IDLE;
          end
        end
      endcase
    end
  end

  assign copy2_busy = engine == ENGINE_COPY2 || (engine == ENGINE_DRAIN && draining_copy2);
  assign update_busy = copy2_busy || engine == ENGINE_REFRESH
      || (engine == ENGINE_DRAIN && draining_refresh);

  // refresh bins take every other cycle, so the write of one bin falls between two reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refresh_slot <= 1'b0;
    end else if (engine == ENGINE_REFRESH) begin
      refresh_slot <= !refresh_slot;
    end else begin
      refresh_slot <= accept_refresh;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_start) begin
      job_burst <= fft_bins.header.burst_id;
    end
  end

  // settings latched at every copy 1 rather than per burst id, which wraps, and at a copy 2 with
  // no copy 1 since reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settings_held <= 1'b0;
    end else if (accept_start) begin
      settings_held <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_start && (!head_copy2 || !settings_held)) begin
      settings <= '{
          log2n: cfg.mode[fft_bins.header.bank].log2n,
          two_ant: cfg.mode[fft_bins.header.bank].two_ant,
          backoff: cfg.mode[fft_bins.header.bank].backoff,
          smooth_en: cfg.mode[fft_bins.header.bank].smooth_en,
          smooth_coef: cfg.mode[fft_bins.header.bank].smooth_coef,
          lts_used_recip: cfg.mode[fft_bins.header.bank].lts_used_recip
      };
    end
  end

  // forwarding
  assign head_beat = '{
          header: fft_bins.header,
          marker: fft_bins.marker,
          kind: fft_bins.kind,
          bin: fft_bins.bin,
          pilot_negative: fft_bins.pilot_negative,
          data: fft_bins.data,
          first: fft_bins.first,
          last: fft_bins.last
      };
  assign fifo_in_valid = fft_bins.valid && head_forward && forward_open;
  assign marker_push = fifo_in_valid && fifo_in_ready && fft_bins.marker;

  // last burst closed here, its late sync words are dropped
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_held  <= 1'b0;
      closed_burst <= '0;
    end else if (marker_push) begin
      closed_held  <= 1'b1;
      closed_burst <= fft_bins.header.burst_id;
    end
  end

  ok_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(2)
  ) u_forward (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(fifo_in_valid),
      .in_ready(fifo_in_ready),
      .in_data(head_beat),
      .out_valid(data_bins.valid),
      .out_ready(data_bins.ready),
      .out_data(out_beat),
      .count(fifo_count)
  );

  assign data_bins.header = out_beat.header;
  assign data_bins.marker = out_beat.marker;
  assign data_bins.kind = out_beat.kind;
  assign data_bins.bin = out_beat.bin;
  assign data_bins.pilot_negative = out_beat.pilot_negative;
  assign data_bins.data = out_beat.data;
  assign data_bins.first = out_beat.first;
  assign data_bins.last = out_beat.last;

  // the reader may still request bins it accepted up to STORE_GUARD cycles ago
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      guard_count <= '0;
    end else if (data_bins.valid && data_bins.ready) begin
      guard_count <= GUARD_COUNT_W'(STORE_GUARD);
    end else if (guard_count != '0) begin
      guard_count <= guard_count - 1'b1;
    end
  end

  // LTS values
  assign cfg.lts_rd_en   = accept_lts;
  assign cfg.lts_rd_bank = fft_bins.header.bank;
  assign cfg.lts_rd_addr = fft_bins.bin;

  // copy store
  ok_ram_sp #(
      .DEPTH(NMAX),
      .WIDTH(STORE_W)
  ) u_copy_store (
      .clk(clk),
      .en(copy_write || (accept_lts && head_copy2)),
      .we(copy_write),
      .addr(copy_write ? copy_addr : fft_bins.bin),
      .wdata(copy_data),
      .rdata(copy_word)
  );

  ok_chest_combine u_combine (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept_lts),
      .in_copy2(head_copy2),
      .in_start(engine_idle),
      .in_last(fft_bins.last),
      .in_bin(fft_bins.bin),
      .in_data(fft_bins.data),
      .log2n(settings.log2n),
      .backoff(settings.backoff),
      .smooth_en(settings.smooth_en),
      .lts_code(cfg.lts_rd_data),
      .copy_fixed(convert_fixed),
      .copy_half(convert_half),
      .copy_value(copy_value),
      .copy_exponent(copy_exponent),
      .copy_write(copy_write),
      .copy_addr(copy_addr),
      .copy_data(copy_data),
      .out_valid(combined_valid),
      .out_copy2(combined_copy2),
      .out_start(combined_start),
      .out_last(combined_last),
      .out_used(combined_used),
      .out_weight(combined_weight),
      .out_bin(combined_bin),
      .out_phase(combined_phase),
      .out_sum(combined_sum),
      .out_diff(combined_diff),
      .busy(combine_busy)
  );

  ok_chest_smooth u_smooth (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(combined_valid && combined_copy2),
      .in_last(combined_last),
      .in_used(combined_used),
      .in_bin(combined_bin),
      .in_phase(combined_phase),
      .in_sum(combined_sum),
      .smooth_en(settings.smooth_en),
      .coef(settings.smooth_coef),
      .restored(smooth_value),
      .half(convert_half),
      .store_write(smooth_write),
      .store_addr(smooth_addr),
      .store_data(smooth_data),
      .busy(smooth_busy)
  );

  ok_chest_stats u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(combined_valid && combined_copy2),
      .in_start(combined_start),
      .in_last(combined_last),
      .in_used(combined_used),
      .in_weight(combined_weight),
      .in_sum(combined_sum),
      .in_diff(combined_diff),
      .two_ant(settings.two_ant),
      .used_recip(settings.lts_used_recip),
      .noise_var(noise_var),
      .snr(snr),
      .busy(stats_busy)
  );

  // sync-word refresh
  ok_chest_refresh u_refresh (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(accept_refresh),
      .in_bin(fft_bins.bin),
      .in_data(fft_bins.data),
      .updated(refresh_value),
      .stored(convert_fixed),
      .half(convert_half),
      .store_write(refresh_write),
      .store_addr(refresh_addr),
      .store_data(refresh_data),
      .busy(refresh_busy)
  );

  // the jobs run one at a time and each drains before the next starts, so the job type of the
  // last start selects the converter inputs
  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      convert_value[2*a+1] = CONVERT_W'(copy_value[a].re);
      convert_value[2*a]   = CONVERT_W'(copy_value[a].im);
    end
    convert_exponent = copy_exponent;
    convert_word = copy_word;
    if (draining_copy2) begin
      convert_value = smooth_value;
      convert_exponent = -8'(STORE_FRAC);
    end
    if (draining_refresh) begin
      for (int part = 0; part < CONVERT_PARTS; part++) begin
        convert_value[part] = CONVERT_W'(refresh_value[part]);
      end
      convert_exponent = -8'(REFRESH_FRAC);
      convert_word = store_word;
    end
  end

  ok_chest_convert u_convert (
      .clk(clk),
      .value(convert_value),
      .exponent(convert_exponent),
      .half(convert_half),
      .word(convert_word),
      .fixed(convert_fixed)
  );

  assign store_write = smooth_write || refresh_write;
  assign store_addr  = smooth_write ? smooth_addr : refresh_addr;
  assign store_data  = smooth_write ? smooth_data : refresh_data;

  // working store
  ok_ram_sp #(
      .DEPTH(NMAX),
      .WIDTH(STORE_W)
  ) u_working_store (
      .clk(clk),
      .en(store_write || accept_refresh || store.req),
      .we(store_write),
      .addr(store_write ? store_addr : (accept_refresh ? fft_bins.bin : store.bin)),
      .wdata(store_data),
      .rdata(store_word)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending <= '0;
    end else begin
      read_pending <= {read_pending[STORE_RD_LATENCY-1:1], store.req};
    end
  end

  always_ff @(posedge clk) begin
    if (read_pending[STORE_RD_LATENCY-1]) begin
      store.channel <= store_word;
    end
  end

  assign store.rsp_valid = read_pending[STORE_RD_LATENCY];

  // sync-word CIR
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      refresh_period[b] = cfg.mode[b].refresh_period;
      avg_weight[b] = cfg.mode[b].avg_weight;
      sync_change_shift[b] = cfg.mode[b].sync_change_shift;
    end
  end

  ok_chest_sync #(
      .LANES(SYNC_LANES)
  ) u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .tap_valid(sync_taps.valid),
      .tap_ready(sync_taps.ready),
      .tap_header(sync_taps.header),
      .tap_index(sync_taps.tap),
      .tap_value(sync_taps.value),
      .tap_last(sync_taps.last),
      .refresh_period(refresh_period),
      .avg_weight(avg_weight),
      .sync_change_shift(sync_change_shift),
      .closing(marker_push),
      .closing_burst(fft_bins.header.burst_id),
      .closed_held(closed_held),
      .closed_burst(closed_burst),
      .product_busy(product_busy),
      .matrix_rd_en(cfg.sync_rd_en),
      .matrix_rd_bank(cfg.sync_rd_bank),
      .matrix_rd_addr(cfg.sync_rd_addr),
      .matrix_rd_data(cfg.sync_rd_data),
      .cir_valid(cir.valid),
      .cir_ready(cir.ready),
      .cir_header(cir.header),
      .cir_tap(cir.tap),
      .cir_value(cir.value),
      .cir_last(cir.last)
  );

  // per-burst results, published once the last estimate is written
  assign update_done = engine == ENGINE_DRAIN && draining_copy2 && !combine_busy && !smooth_busy
      && !stats_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store.burst_id <= '0;
      store.noise_var <= '0;
      status.snr_valid <= 1'b0;
      status.snr <= '0;
      status.noise_var <= '0;
    end else begin
      status.snr_valid <= update_done;
      if (update_done) begin
        store.burst_id <= job_burst;
        store.noise_var <= noise_var;
        status.snr <= snr;
        status.noise_var <= noise_var;
      end
    end
  end

endmodule
