module ok_detect_chain_tb;
  import ok_pkg::*;

  localparam int REPEAT = 16;
  localparam int SHORT_REPEATS = 10;
  localparam int LONG_SAMPLES = 16 + 2 * 64;
  localparam int DATA_SAMPLES = 4 * 80;
  localparam int BURSTS = 400;
  localparam longint NOISE_SAMPLES = 1_000_000;
  localparam real NOISE_SIGMA = 40.0;
  localparam real SNR_DB = 6.0;
  localparam real PI = 3.14159265358979;
  localparam int DETECT_SLACK = 64;
  localparam longint WATCHDOG = 6_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  sample_t [NANT-1:0] adc_sample;
  logic [NANT-1:0] adc_valid;
  logic [GAIN_W-1:0] gain_index;
  logic gain_freeze;

  ok_cfg_if cfg ();
  ok_acq_if acq ();
  ok_sample_if live ();
  ok_ring_rd_if fft_ring ();
  ok_ring_rd_if corr_ring ();
  ok_phase_if coarse ();
  ok_status_if status ();

  ok_frontend u_frontend (
      .clk(clk),
      .rst_n(rst_n),
      .adc_sample(adc_sample),
      .adc_valid(adc_valid),
      .gain_index(gain_index),
      .gain_freeze(gain_freeze),
      .cfg(cfg.reader),
      .acq(acq.frontend),
      .live(live.source),
      .fft_ring(fft_ring.ring),
      .corr_ring(corr_ring.ring),
      .status(status.frontend)
  );

  ok_detect u_detect (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .live(live.sink),
      .acq(acq.detector),
      .status(status.detector)
  );

  ok_cfo_coarse u_cfo_coarse (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .acq(acq.coarse),
      .coarse(coarse.source),
      .status(status.coarse)
  );

  always #5 clk = !clk;

  longint cycle = 0;
  int errors = 0;
  string mode;
  int seed;

  // bursts as index windows, with their offsets
  longint burst_start[$];
  longint burst_end[$];
  real burst_cfo[$];
  bit burst_found[BURSTS];
  int detections = 0;
  int false_detections = 0;
  int falls = 0;
  int timeouts = 0;
  int estimates = 0;
  real cfo_square = 0.0;
  real cfo_worst = 0.0;
  longint rearm_at = -1;
  int current_burst = -1;
  longint detect_offset_sum = 0;

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] quantize(real value);
    longint q;
    q = longint'($floor(value + 0.5));
    if (q > 2047) q = 2047;
    if (q < -2048) q = -2048;
    return 12'(q);
  endfunction

  // one sample pair every four cycles, the highest rate
  longint sample_index = 0;

  task automatic send(real re0, real im0, real re1, real im1);
    adc_sample[0] = '{re: quantize(re0), im: quantize(im0)};
    adc_sample[1] = '{re: quantize(re1), im: quantize(im1)};
    adc_valid = 2'b11;
    @(negedge clk);
    adc_valid = 2'b00;
    repeat (3) @(negedge clk);
    sample_index++;
  endtask

  task automatic send_noise(longint count);
    for (longint k = 0; k < count; k++) begin
      send(NOISE_SIGMA * gauss(), NOISE_SIGMA * gauss(), NOISE_SIGMA * gauss(),
           NOISE_SIGMA * gauss());
    end
  endtask

  // short training, long training and data through a four-tap channel per antenna
  task automatic send_burst(int number);
    int root;
    real pattern_re[REPEAT];
    real pattern_im[REPEAT];
    real tap_re[NANT][4];
    real tap_im[NANT][4];
    real past_re[NANT][4];
    real past_im[NANT][4];
    real amplitude;
    real cfo;
    real power;
    int length;
    real out_re[NANT];
    real out_im[NANT];
    amplitude = NOISE_SIGMA * $sqrt(2.0) * (10.0 ** (SNR_DB / 20.0));
    cfo = (($urandom % 2001) / 1000.0 - 1.0) * 0.8 / (2.0 * REPEAT);
    // a Zadoff-Chu short training pattern, flat in time and frequency
    root = 1 + 2 * ($urandom % (REPEAT / 2));
    for (int k = 0; k < REPEAT; k++) begin
      pattern_re[k] = $sqrt(2.0) * $cos(PI * root * k * k / REPEAT);
      pattern_im[k] = -$sqrt(2.0) * $sin(PI * root * k * k / REPEAT);
    end
    for (int a = 0; a < NANT; a++) begin
      power = 0.0;
      for (int t = 0; t < 4; t++) begin
        tap_re[a][t] = gauss() * (0.5 ** t);
        tap_im[a][t] = gauss() * (0.5 ** t);
        power += tap_re[a][t] ** 2 + tap_im[a][t] ** 2;
        past_re[a][t] = 0.0;
        past_im[a][t] = 0.0;
      end
      for (int t = 0; t < 4; t++) begin
        tap_re[a][t] /= $sqrt(power);
        tap_im[a][t] /= $sqrt(power);
      end
    end
    length = REPEAT * SHORT_REPEATS + LONG_SAMPLES + DATA_SAMPLES;
    burst_start.push_back(sample_index);
    burst_end.push_back(sample_index + length);
    burst_cfo.push_back(cfo);
    for (int k = 0; k < length; k++) begin
      real symbol_re;
      real symbol_im;
      real rotate_re;
      real rotate_im;
      if (k < REPEAT * SHORT_REPEATS) begin
        symbol_re = pattern_re[k%REPEAT];
        symbol_im = pattern_im[k%REPEAT];
      end else begin
        symbol_re = ($urandom % 2) ? 1.0 : -1.0;
        symbol_im = ($urandom % 2) ? 1.0 : -1.0;
      end
      symbol_re *= amplitude / $sqrt(2.0);
      symbol_im *= amplitude / $sqrt(2.0);
      rotate_re = $cos(2.0 * PI * cfo * k);
      rotate_im = $sin(2.0 * PI * cfo * k);
      for (int a = 0; a < NANT; a++) begin
        for (int t = 3; t > 0; t--) begin
          past_re[a][t] = past_re[a][t-1];
          past_im[a][t] = past_im[a][t-1];
        end
        past_re[a][0] = symbol_re * rotate_re - symbol_im * rotate_im;
        past_im[a][0] = symbol_re * rotate_im + symbol_im * rotate_re;
        out_re[a] = NOISE_SIGMA * gauss();
        out_im[a] = NOISE_SIGMA * gauss();
        for (int t = 0; t < 4; t++) begin
          out_re[a] += past_re[a][t] * tap_re[a][t] - past_im[a][t] * tap_im[a][t];
          out_im[a] += past_re[a][t] * tap_im[a][t] + past_im[a][t] * tap_re[a][t];
        end
      end
      send(out_re[0], out_im[0], out_re[1], out_im[1]);
    end
  endtask

  // detector events, with the framer's re-arm at the end of the burst
  always @(negedge clk) begin
    acq.rearm = 1'b0;
    if (rst_n) begin
      if (rearm_at >= 0 && sample_index >= rearm_at) begin
        acq.rearm = 1'b1;
        acq.rearm_index = index_t'(sample_index + 16);
        rearm_at = -1;
      end
      if (acq.detect) begin
        longint index;
        index = longint'(acq.detect_index);
        current_burst = -1;
        for (int b = 0; b < burst_start.size(); b++) begin
          if (index >= burst_start[b] && index <= burst_start[b] + REPEAT * SHORT_REPEATS
              + DETECT_SLACK)
            current_burst = b;
        end
        if (current_burst < 0) begin
          false_detections++;
          $display("false detection at %0d, %0d samples after the last burst start", index,
                   burst_start.size() > 0 ? index - burst_start[burst_start.size()-1] : -1);
        end else if (!burst_found[current_burst]) begin
          burst_found[current_burst] = 1'b1;
          detections++;
          detect_offset_sum += index - burst_start[current_burst];
        end
      end
      if (acq.fall) begin
        falls++;
        rearm_at = current_burst >= 0 ? burst_end[current_burst] : sample_index;
      end
      if (acq.timeout) begin
        timeouts++;
        rearm_at = sample_index;
      end
      if (coarse.valid && current_burst >= 0) begin
        real error;
        error = ($signed(coarse.freq) / (2.0 ** 32) - burst_cfo[current_burst]) * 64.0;
        estimates++;
        cfo_square += error * error;
        if (error < 0) error = -error;
        if (error > cfo_worst) cfo_worst = error;
      end
    end
  end

  initial begin
    mode_t bank;
    logic [15:0] threshold;
    int rise;
    if (!$value$plusargs("mode=%s", mode)) mode = "bursts";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bank = '0;
    bank.two_ant = 1'b1;
    bank.repeat_len = 10'(REPEAT);
    bank.repeat_recip = RECIP_W'((1 << 24) / REPEAT);
    if (!$value$plusargs("threshold=%h", threshold)) threshold = 16'h3266;
    if (!$value$plusargs("rise=%d", rise)) rise = 24;
    bank.det_threshold = threshold;
    bank.rise_dwell = 10'(rise);
    bank.fall_dwell = 10'd12;
    bank.min_power = 32'd20000;
    bank.fall_timeout = 16'd400;
    cfg.mode[0] = bank;
    cfg.mode[1] = bank;
    cfg.active_bank = 1'b0;
    cfg.active_valid = 1'b1;
    cfg.bank_activate = 1'b0;
    cfg.active_full = 1'b0;
    cfg.soft_reset = 1'b0;
    cfg.global_cfg = '0;
    cfg.global_cfg.dc_enable = 1'b1;
    cfg.global_cfg.dc_shift = 4'd10;
    cfg.global_cfg.power_log2 = 4'd8;
    cfg.global_cfg.gain_init = 7'd40;
    cfg.global_cfg.gain_max = 7'd127;
    acq.rearm = 1'b0;
    fft_ring.req_valid = 1'b0;
    corr_ring.req_valid = 1'b0;
    adc_valid = '0;
    adc_sample = '0;
    for (int b = 0; b < BURSTS; b++) burst_found[b] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    send_noise(2000);

    if (mode == "noise") begin
      send_noise(NOISE_SAMPLES);
      $display("noise samples %0d, false detections %0d, falls %0d, timeouts %0d", NOISE_SAMPLES,
               false_detections, falls, timeouts);
      if (false_detections > 2) fail("more than two false detections in one million samples");
    end else begin
      for (int b = 0; b < BURSTS; b++) begin
        send_burst(b);
        send_noise(400 + $urandom % 400);
      end
      repeat (100) @(negedge clk);
      for (int b = 0; b < BURSTS; b++) begin
        if (!burst_found[b]) $display("burst %0d at %0d missed", b, burst_start[b]);
      end
      $display("bursts %0d, detected %0d (%0.2f%%), false %0d, falls %0d, timeouts %0d", BURSTS,
               detections, 100.0 * detections / BURSTS, false_detections, falls, timeouts);
      $display("mean detection offset %0.1f samples into the burst",
               detections > 0 ? real'(detect_offset_sum) / detections : 0.0);
      $display("coarse estimates %0d, RMS error %0.4f and worst %0.4f of the 64-point spacing",
               estimates, estimates > 0 ? $sqrt(cfo_square / estimates) : 0.0, cfo_worst);
      if (detections * 100 < 99 * BURSTS) fail("fewer than 99% of the bursts detected");
      if (estimates < detections) fail("a detected burst gave no coarse estimate");
      if (cfo_worst > 0.5) fail("a coarse estimate left the fine estimator's range");
    end
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog");
  end

endmodule
