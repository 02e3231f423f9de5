module tb_timing;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int LTS_RESULT_CYCLES = 26;
  localparam int MAX_BEATS = NMAX + LTS_REF_TAPS;

  typedef logic signed [NANT-1:0][1:0][SYNC_CORR_W-1:0] tap_value_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_corr_if corr ();
  ok_timing_if timing ();
  ok_tap_if #(.WIDTH(SYNC_CORR_W)) sync_taps ();

  ok_timing dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .corr(corr.sink),
      .timing(timing.source),
      .sync_taps(sync_taps.source)
  );

  int unsigned seed;
  int errors = 0;
  int cycles = 0;
  int stall_percent;
  int reset_cycles = 0;
  int worst_found = 0;
  int worst_missing = 0;

  dero_t [NANT-1:0] beat_samples[MAX_BEATS];
  tap_value_t taps_seen[$];
  job_header_t tap_headers[$];

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  // random backpressure on the taps
  always @(posedge clk) begin
    sync_taps.ready <= ($urandom % 100) >= stall_percent;
  end

  always @(posedge clk) begin
    if (rst_n && sync_taps.valid && sync_taps.ready) begin
      taps_seen.push_back(sync_taps.value);
      tap_headers.push_back(sync_taps.header);
    end
  end

  // no result and no tap while in reset, from the first edge on
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (reset_cycles > 0 && (timing.lts_valid || timing.sync_valid || sync_taps.valid)) begin
        $display("FAIL output valid during reset");
        errors++;
      end
    end else begin
      reset_cycles <= 0;
    end
  end

  task automatic idle_beat();
    corr.valid  <= 1'b0;
    corr.first  <= 1'b0;
    corr.last   <= 1'b0;
    corr.poison <= 1'b0;
    corr.header <= 'x;
    corr.sample <= 'x;
    corr.index  <= 'x;
  endtask

  task automatic apply_reset(string name);
    idle_beat();
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    taps_seen.delete();
    tap_headers.delete();
    $display("reset during case %s, job restarted", name);
  endtask

  // one job, restarted from the first cycle after a reset at beat 50 when asked
  task automatic drive_job(job_header_t header, longint unsigned index0, int beats, int poison_beat,
                           int gap_percent, bit reset_at_beat, string name);
    bit pending_reset;
    pending_reset = reset_at_beat;
    for (int beat = 0; beat < beats; beat++) begin
      while (($urandom % 100) < gap_percent) begin
        idle_beat();
        @(posedge clk);
      end
      corr.valid  <= 1'b1;
      corr.header <= header;
      corr.index  <= index_t'(index0 + longint'(beat));
      corr.sample <= beat_samples[beat];
      corr.first  <= beat == 0;
      corr.last   <= beat == beats - 1;
      corr.poison <= beat == poison_beat;
      @(posedge clk);
      if (pending_reset && beat == 50) begin
        apply_reset(name);
        pending_reset = 1'b0;
        beat = -1;
      end
    end
    idle_beat();
  endtask

  task automatic read_samples(int file, int beats);
    int re0, im0, re1, im1;
    for (int beat = 0; beat < beats; beat++) begin
      void'($fscanf(file, "%d %d %d %d", re0, im0, re1, im1));
      beat_samples[beat][0] = '{re: DERO_W'(re0), im: DERO_W'(im0)};
      beat_samples[beat][1] = '{re: DERO_W'(re1), im: DERO_W'(im1)};
    end
  endtask

  initial begin
    int file;
    int count;
    string kind;
    string name;
    string reset_case;
    string reset_point;
    int log2n, two_ant, bank, burst_id, quality, ratio, span, poison_beat, beats, symbol, length;
    longint unsigned index0;
    logic [127:0] codes;
    logic [255:0] chips;
    int expected_accept;
    longint unsigned expected_first, expected_peak_index, expected_peak;
    int expected_found, expected_shift, expected_cycles;
    tap_value_t expected_taps[CIR_TAPS];
    job_header_t header;
    int gap_percent;
    int waited;
    bit reset_here;
    int lts_cases;
    int sync_cases;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("reset_case=%s", reset_case)) reset_case = "";
    if (!$value$plusargs("reset_point=%s", reset_point)) reset_point = "beat";
    lts_cases  = 0;
    sync_cases = 0;
    void'($urandom(seed));
    cfg.mode = '0;
    idle_beat();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    file = $fopen("timing_cases.txt", "r");
    if (file == 0) begin
      $display("FAIL no timing_cases.txt");
      $fatal(1);
    end
    void'($fscanf(file, "%d", count));
    for (int case_number = 0; case_number < count; case_number++) begin
      void'($fscanf(file, "%s %s", kind, name));
      reset_here = name == reset_case;
      repeat ($urandom % 4) @(posedge clk);
      if (kind == "lts") begin
        void'($fscanf(
            file,
            "%d %d %d %d %d %d %d %d %d %h %d",
            log2n,
            two_ant,
            bank,
            burst_id,
            index0,
            quality,
            ratio,
            span,
            poison_beat,
            codes,
            beats
        ));
        cfg.mode[bank].lts_ref <= codes;
        cfg.mode[bank].peak_quality <= 16'(quality);
        cfg.mode[bank].first_path_ratio <= 8'(ratio);
        cfg.mode[bank].first_path_span <= GUARD_W'(span);
        cfg.mode[!bank] <= '1;
        header = '0;
        header.burst_id = burst_id_t'(burst_id);
        header.bank = 1'(bank);
        header.job_type = JOB_LTS_SEARCH;
        header.log2n = LOG2N_W'(log2n);
        header.two_ant = 1'(two_ant);
        read_samples(file, beats);
        void'($fscanf(
            file, "%d %d %d %d", expected_accept, expected_first, expected_peak_index, expected_peak
        ));
        @(posedge clk);
        drive_job(header, index0, beats, poison_beat, gap_percent,
                  reset_here && reset_point == "beat", name);
        if (reset_here && reset_point == "path") begin
          repeat (25) @(posedge clk);
          apply_reset(name);
          drive_job(header, index0, beats, poison_beat, gap_percent, 1'b0, name);
        end
        waited = 0;
        while (!timing.lts_valid) begin
          @(posedge clk);
          waited++;
        end
        if (waited != LTS_RESULT_CYCLES) begin
          $display("FAIL %s: result %0d cycles after the last beat, expected %0d", name, waited,
                   LTS_RESULT_CYCLES);
          errors++;
        end
        if (timing.accept !== 1'(expected_accept) ||
            timing.first_path !== index_t'(expected_first) ||
            timing.peak_index !== index_t'(expected_peak_index) ||
            timing.peak_magnitude !== 32'(expected_peak) ||
            timing.burst_id !== burst_id_t'(burst_id)) begin
          $display("FAIL %s: accept %0d first %0d peak %0d magnitude %0d, expected %0d %0d %0d %0d",
                   name, timing.accept, timing.first_path, timing.peak_index, timing.peak_magnitude,
                   expected_accept, expected_first, expected_peak_index, expected_peak);
          errors++;
        end else begin
          $display("case %s: accept %0d first path %0d peak %0d", name, timing.accept,
                   timing.first_path, timing.peak_index);
        end
        @(posedge clk);
        if (timing.lts_valid) begin
          $display("FAIL %s: lts_valid longer than one cycle", name);
          errors++;
        end
        lts_cases++;
      end else begin
        void'($fscanf(
            file,
            "%d %d %d %d %d %d %h %d %d %d %d %d",
            bank,
            burst_id,
            symbol,
            two_ant,
            index0,
            length,
            chips,
            quality,
            ratio,
            span,
            poison_beat,
            beats
        ));
        cfg.mode[bank].sync_len <= SYNC_LEN_W'(length);
        cfg.mode[bank].sync_chips <= chips[SYNC_LEN_MAX-1:0];
        cfg.mode[bank].sync_quality <= 16'(quality);
        cfg.mode[bank].first_path_ratio <= 8'(ratio);
        cfg.mode[bank].first_path_span <= GUARD_W'(span);
        cfg.mode[!bank] <= '1;
        header = job_header_t'($urandom);
        header.burst_id = burst_id_t'(burst_id);
        header.bank = 1'(bank);
        header.job_type = JOB_SYNC_CORR;
        header.symbol = NSYM_W'(symbol);
        header.two_ant = 1'(two_ant);
        header.poison = 1'b0;
        read_samples(file, beats);
        void'($fscanf(file, "%d %d %d", expected_found, expected_shift, expected_cycles));
        if (expected_found != 0) begin
          for (int t = 0; t < CIR_TAPS; t++) begin
            int re0, im0, re1, im1;
            void'($fscanf(file, "%d %d %d %d", re0, im0, re1, im1));
            expected_taps[t][0][0] = SYNC_CORR_W'(re0);
            expected_taps[t][0][1] = SYNC_CORR_W'(im0);
            expected_taps[t][1][0] = SYNC_CORR_W'(re1);
            expected_taps[t][1][1] = SYNC_CORR_W'(im1);
          end
        end
        @(posedge clk);
        taps_seen.delete();
        tap_headers.delete();
        drive_job(header, index0, beats, poison_beat, gap_percent,
                  reset_here && reset_point == "beat", name);
        if (reset_here && reset_point == "taps") begin
          while (taps_seen.size() < 5 && !timing.sync_valid) @(posedge clk);
          apply_reset(name);
          drive_job(header, index0, beats, poison_beat, gap_percent, 1'b0, name);
        end
        waited = 0;
        while (!timing.sync_valid) begin
          @(posedge clk);
          waited++;
        end
        if (expected_found != 0 && waited > worst_found) worst_found = waited;
        if (expected_found == 0 && waited > worst_missing) worst_missing = waited;
        if (stall_percent == 0 && waited != expected_cycles) begin
          $display("FAIL %s: sync result %0d cycles after the last beat, expected %0d", name,
                   waited, expected_cycles);
          errors++;
        end
        if (timing.sync_found !== 1'(expected_found) ||
            timing.sync_shift !== 8'(expected_shift) || timing.sync_word !== NSYM_W'(symbol) ||
            timing.burst_id !== burst_id_t'(burst_id)) begin
          $display("FAIL %s: found %0d shift %0d word %0d burst %0d, expected %0d %0d %0d %0d",
                   name, timing.sync_found, timing.sync_shift, timing.sync_word, timing.burst_id,
                   expected_found, expected_shift, symbol, burst_id);
          errors++;
        end
        if (taps_seen.size() != (expected_found != 0 ? CIR_TAPS : 0)) begin
          $display("FAIL %s: %0d taps sent", name, taps_seen.size());
          errors++;
        end else begin
          for (int t = 0; t < taps_seen.size(); t++) begin
            if (taps_seen[t] !== expected_taps[t] || tap_headers[t] !== header) begin
              $display("FAIL %s: tap %0d is %h, expected %h", name, t, taps_seen[t],
                       expected_taps[t]);
              errors++;
            end
          end
        end
        $display("case %s: found %0d shift %0d after %0d cycles", name, timing.sync_found,
                 timing.sync_shift, waited);
        @(posedge clk);
        if (timing.sync_valid) begin
          $display("FAIL %s: sync_valid longer than one cycle", name);
          errors++;
        end
        sync_cases++;
      end
    end
    $fclose(file);
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("worst sync result time: found %0d, not found %0d cycles", worst_found, worst_missing);
    $display("PASS %0d search cases, %0d sync cases", lts_cases, sync_cases);
    $finish;
  end

endmodule
