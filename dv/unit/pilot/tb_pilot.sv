module tb_pilot;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 200_000;

  typedef struct {
    string kind;
    int    count;
    logic  none;
    int    cpe;
    int    slope;
    logic  reliable;
    int    latency;
    int    log2n;
    real   phase;
    real   slope_turns;
    int    freq[$];
    int    re[$];
    int    im[$];
  } symbol_t;

  // measured error bounds at 10 dB per pilot: slope RMS in samples and cpe mean in degrees
  localparam real SLOPE_RMS_EQUAL = 0.02;
  localparam real SLOPE_RMS_UNEQUAL = 0.03;
  localparam real CPE_BIAS = 0.5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_status_if status ();
  ok_pilot_if pilots ();
  ok_phase_if loop_update ();

  ok_pilot dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .pilots(pilots.tracker),
      .loop_update(loop_update.source),
      .status(status.pilot)
  );

  symbol_t symbols[$];
  int seed;
  int checked;
  int last_pilot_time;

  task automatic read_vectors();
    int file;
    string kind;
    file = $fopen("pilot_vectors.txt", "r");
    if (file == 0) $fatal(1, "FAIL pilot: no vector file");
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "symbol") begin
        symbol_t s;
        int index;
        int none;
        int reliable;
        void'($fscanf(
            file,
            "%d %s %d %d %d %d %d %d %d %f %f",
            index,
            s.kind,
            s.count,
            none,
            s.cpe,
            s.slope,
            reliable,
            s.latency,
            s.log2n,
            s.phase,
            s.slope_turns
        ));
        s.none = none != 0;
        s.reliable = reliable != 0;
        symbols.push_back(s);
      end else begin
        int k;
        int re;
        int im;
        void'($fscanf(file, "%d %d %d", k, re, im));
        symbols[$].freq.push_back(k);
        symbols[$].re.push_back(re);
        symbols[$].im.push_back(im);
      end
    end
    $fclose(file);
  endtask

  // pilots of one symbol, then wait for its post
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors();
    cfg.mode = '0;
    pilots.pilot_valid = 1'b0;
    pilots.header = '0;
    pilots.pilot_freq = '0;
    pilots.pilot_value = '0;
    pilots.pilot_last = 1'b0;
    pilots.pilot_none = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    foreach (symbols[m]) begin
      symbol_t s;
      int sent;
      s = symbols[m];
      sent = 0;
      while (sent < s.count || (s.none && sent == 0)) begin
        if ($urandom_range(0, 3) == 0) begin
          pilots.pilot_valid <= 1'b0;
        end else begin
          pilots.pilot_valid <= 1'b1;
          pilots.header <= '0;
          pilots.header.burst_id <= 8'd7;
          pilots.header.symbol <= NSYM_W'(m);
          pilots.header.log2n <= LOG2N_W'(s.log2n);
          pilots.pilot_none <= s.none;
          pilots.pilot_last <= s.none || sent == s.count - 1;
          if (!s.none) begin
            pilots.pilot_freq  <= (BIN_IDX_W + 1)'(s.freq[sent]);
            pilots.pilot_value <= '{re: EQ_W'(s.re[sent]), im: EQ_W'(s.im[sent])};
          end
          sent++;
        end
        @(posedge clk);
      end
      pilots.pilot_valid <= 1'b0;
      last_pilot_time = $time;
      @(posedge clk iff pilots.post_valid);
      repeat ($urandom_range(7, 27)) @(posedge clk);
    end
  end

  // errors of the design's own corrections against the line the pilots were made with
  real slope_square[string];
  real cpe_sum[string];
  real cpe_square[string];
  int measured[string];

  function automatic real wrap_turn(real value);
    return value - $floor(value + 0.5);
  endfunction

  task automatic report();
    foreach (measured[kind]) begin
      real slope_rms;
      real cpe_mean;
      real cpe_rms;
      slope_rms = $sqrt(slope_square[kind] / measured[kind]);
      cpe_mean  = cpe_sum[kind] / measured[kind];
      cpe_rms   = $sqrt(cpe_square[kind] / measured[kind]);
      $display(
          "MEASURE %s symbols %0d slope_rms_samples %.4f cpe_mean_degrees %.3f cpe_rms_degrees %.3f",
          kind, measured[kind], slope_rms, cpe_mean, cpe_rms);
      if (kind == "snr10_n2048_equal" && slope_rms > SLOPE_RMS_EQUAL) begin
        $fatal(1, "FAIL pilot: %s slope RMS %.4f", kind, slope_rms);
      end
      if (kind == "snr10_n2048_unequal" && slope_rms > SLOPE_RMS_UNEQUAL) begin
        $fatal(1, "FAIL pilot: %s slope RMS %.4f", kind, slope_rms);
      end
      if ((kind == "snr10_n2048_equal" || kind == "snr10_n2048_unequal") &&
          (cpe_mean > CPE_BIAS || cpe_mean < -CPE_BIAS)) begin
        $fatal(1, "FAIL pilot: %s cpe mean %.3f degrees", kind, cpe_mean);
      end
    end
    if (measured.size() != 5) $fatal(1, "FAIL pilot: %0d measured sets", measured.size());
  endtask

  // posts against the expected values and latency
  always @(posedge clk) begin
    if (rst_n && pilots.post_valid) begin
      symbol_t s;
      int latency;
      if (checked >= symbols.size()) $fatal(1, "FAIL pilot: extra post");
      s = symbols[checked];
      latency = ($time - last_pilot_time) / 10;
      if (int'(pilots.cpe) != s.cpe || int'(pilots.slope) != s.slope) begin
        $fatal(1, "FAIL pilot: symbol %0d cpe %0d slope %0d, want %0d and %0d", checked,
               pilots.cpe, pilots.slope, s.cpe, s.slope);
      end
      // the reliability goes to the loops only, so it is read inside the tracker
      if (dut.reliable !== s.reliable) begin
        $fatal(1, "FAIL pilot: symbol %0d reliable %0d, want %0d", checked, dut.reliable,
               s.reliable);
      end
      if (latency != s.latency) begin
        $fatal(1, "FAIL pilot: symbol %0d posted after %0d cycles, want %0d", checked, latency,
               s.latency);
      end
      if (s.kind.substr(0, 4) == "snr10" || s.kind.substr(0, 3) == "fade") begin
        real slope_error;
        real cpe_error;
        slope_error = (real'(pilots.slope) / 16777216.0 - s.slope_turns) * real'(1 << s.log2n);
        cpe_error   = 360.0 * wrap_turn(real'(pilots.cpe) / 65536.0 - s.phase);
        slope_square[s.kind] += slope_error * slope_error;
        cpe_sum[s.kind] += cpe_error;
        cpe_square[s.kind] += cpe_error * cpe_error;
        measured[s.kind] += 1;
      end
      checked++;
      if (checked == symbols.size()) begin
        repeat (10) @(posedge clk);
        if (updates != checked)
          $fatal(1, "FAIL pilot: %0d updates for %0d posts", updates, checked);
        report();
        $display("PASS pilot: %0d symbols", checked);
        $finish;
      end
    end
  end

  // loops disabled, so every update is zero
  int updates;

  always @(posedge clk) begin
    if (rst_n && loop_update.valid) begin
      if (loop_update.freq != 0 || loop_update.slip != 0 || loop_update.symbol != NSYM_W'(updates)
          || loop_update.burst_id != 8'd7 || status.loop_freq != 0) begin
        $fatal(1, "FAIL pilot: symbol %0d loop update wrong", updates);
      end
      updates++;
    end
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL pilot: watchdog, %0d posts", checked);
  end

endmodule
