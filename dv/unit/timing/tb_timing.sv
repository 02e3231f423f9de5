module tb_timing;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;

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

  assign sync_taps.ready = 1'b1;

  int unsigned seed;
  int errors = 0;
  int cycles = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
    if (sync_taps.valid || timing.sync_valid) begin
      $display("FAIL sync outputs driven");
      $fatal(1);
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

  initial begin
    int file;
    int count;
    string name;
    int log2n, two_ant, bank, burst_id, quality, ratio, span, poison_beat, beats;
    longint unsigned index0;
    logic [127:0] codes;
    int re0, im0, re1, im1;
    int expected_accept;
    longint unsigned expected_first, expected_peak_index, expected_peak;
    job_header_t header;
    int gap_percent;
    int reset_case;
    bit reset_done;
    dero_t [NANT-1:0] beat_samples[NMAX+LTS_REF_TAPS];

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("reset_case=%d", reset_case)) reset_case = -1;
    reset_done = 1'b0;
    void'($urandom(seed));
    cfg.mode = '0;
    idle_beat();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    file = $fopen("timing_cases.txt", "r");
    if (file == 0) begin
      $display("FAIL no timing_cases.txt");
      $fatal(1);
    end
    void'($fscanf(file, "%d", count));
    for (int case_number = 0; case_number < count; case_number++) begin
      void'($fscanf(
          file,
          "%s %d %d %d %d %d %d %d %d %d %h %d",
          name,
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
      @(posedge clk);
      for (int beat = 0; beat < beats; beat++) begin
        void'($fscanf(file, "%d %d %d %d", re0, im0, re1, im1));
        beat_samples[beat][0] = '{re: DERO_W'(re0), im: DERO_W'(im0)};
        beat_samples[beat][1] = '{re: DERO_W'(re1), im: DERO_W'(im1)};
      end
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
        // reset in mid-search, then the same job again from the first cycle after it
        if (case_number == reset_case && beat == 50 && !reset_done) begin
          idle_beat();
          rst_n <= 1'b0;
          repeat (3) @(posedge clk);
          if (timing.lts_valid) begin
            $display("FAIL lts_valid during reset");
            errors++;
          end
          rst_n <= 1'b1;
          reset_done = 1'b1;
          $display("reset during case %s, job restarted", name);
          beat = -1;
        end
      end
      idle_beat();
      void'($fscanf(
          file, "%d %d %d %d", expected_accept, expected_first, expected_peak_index, expected_peak
      ));
      begin
        int waited;
        waited = 0;
        while (!timing.lts_valid) begin
          @(posedge clk);
          waited++;
        end
        if (waited > span + 30) begin
          $display("FAIL %s: result %0d cycles after the last beat", name, waited);
          errors++;
        end
      end
      if (timing.accept !== 1'(expected_accept) || timing.first_path !== index_t'(expected_first) ||
          timing.peak_index !== index_t'(expected_peak_index) ||
          timing.peak_magnitude !== 32'(expected_peak) || timing.burst_id !== burst_id_t'(burst_id)) begin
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
      repeat ($urandom % 8) @(posedge clk);
    end
    $fclose(file);
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("PASS %0d search cases", count);
    $finish;
  end

endmodule
