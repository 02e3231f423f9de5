module tb_pilot_loop;
  import ok_pkg::*;

  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int UPDATE_DELAY = 7;
  localparam real TWO_PI = 6.283185307179586;
  localparam real AMPLITUDE = 4096.0;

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

  // scenario
  int seed;
  int log2n;
  int size;
  int guard;
  int nsym;
  int bursts;
  int freq_enable;
  int time_enable;
  int kp_freq;
  int ki_freq;
  int kp_time;
  int ki_time;
  int pilot_count;
  int zero_symbol;
  real offset;
  real ramp;
  real ppm;
  real phase0;
  int freqs[$];

  // plant: framer windows and nco, signal phase and delay
  longint window[$];
  longint slip_sum[$];
  longint freq_sum[$];
  real nco_at_window[$];
  real true_cpe[$];
  real true_delay[$];
  int posted_slip[$];
  longint posted_step[$];

  // reference loop, written from the pilot tracker chapter
  bit m_started;
  longint m_ref;
  longint m_phase;
  longint m_integral;
  longint m_freq;
  longint m_delay;
  longint m_rate;
  longint m_issued;
  longint m_last_slip;

  int errors;
  int updates;
  int posts;
  int symbol_time[$];

  function automatic longint wrap(longint value, int width);
    return (value <<< (64 - width)) >>> (64 - width);
  endfunction

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  function automatic real wrap_turns(real value);
    return value - $floor(value + 0.5);
  endfunction

  task automatic model_clear();
    m_started = 0;
    m_ref = 0;
    m_phase = 0;
    m_integral = 0;
    m_freq = 0;
    m_delay = 0;
    m_rate = 0;
    m_issued = 0;
    m_last_slip = 0;
  endtask

  task automatic model_update(input longint cpe, input longint slope, input bit reliable,
                              output longint step, output longint slip);
    longint e;
    longint x;
    longint next_freq;
    longint sigma;
    longint d;
    longint a;
    step = 0;
    slip = 0;
    if (reliable && freq_enable != 0) begin
      e = m_started ? wrap(cpe - m_ref, 16) : 0;
      m_phase = wrap(m_phase + e, 32);
      m_ref = cpe;
      x = wrap(m_phase <<< (24 - log2n), 56);
      m_integral = wrap(m_integral + (x >>> ki_freq), 56);
      next_freq = wrap((m_integral >>> 8) + ((x >>> 8) >>> kp_freq), 32);
      step = wrap(next_freq - m_freq, 32);
      m_freq = next_freq;
    end
    if (reliable && time_enable != 0) begin
      sigma = wrap(m_issued - m_last_slip, 16);
      d = wrap(-(slope <<< log2n) + (sigma <<< 24), 48);
      if (!m_started) m_delay = d;
      e = wrap(d - m_delay, 48);
      m_rate = wrap(m_rate + (e >>> ki_time), 48);
      m_delay = wrap(m_delay + m_rate + (e >>> kp_time), 48);
      a = wrap(m_delay + m_rate - (m_issued <<< 24), 48);
      if (a > (longint'(1) <<< 23)) slip = 1;
      else if (a < -(longint'(1) <<< 23)) slip = -1;
      m_issued = wrap(m_issued + slip, 16);
    end
    m_last_slip = slip;
    if (reliable && (freq_enable != 0 || time_enable != 0)) m_started = 1;
  endtask

  // window, nco and truth of symbol m, from the updates of symbols up to m - 2
  task automatic plant_symbol(input int m);
    longint w;
    longint sigma;
    longint fsum;
    real nco;
    real centre;
    real signal;
    real c;
    sigma = m >= 2 ? slip_sum[m-2] : 0;
    fsum = m >= 2 ? freq_sum[m-2] : 0;
    w = longint'(2 * size + guard) + longint'(m) * longint'(size + guard) + sigma;
    if (m == 0) begin
      nco = 0.0;
    end else begin
      nco = nco_at_window[m-1] + real'(m >= 3 ? freq_sum[m-3] : 0) / 4294967296.0 * real'(w - window[m-1]);
    end
    c = real'(size - 1) / 2.0;
    centre = real'(w) + c;
    signal = phase0 + offset / real'(size) * centre + 0.5 * ramp * centre * centre;
    window.push_back(w);
    nco_at_window.push_back(nco);
    true_cpe.push_back(wrap_turns(signal - nco - real'(fsum) / 4294967296.0 * c));
    true_delay.push_back(ppm * 1.0e-6 * real'(w) - real'(sigma));
  endtask

  task automatic send_symbol(input int burst, input int m);
    int  sent;
    real cpe;
    real slope;
    cpe   = true_cpe[m];
    slope = -true_delay[m] / real'(size);
    sent  = 0;
    while (sent < freqs.size()) begin
      if ($urandom_range(0, 3) == 0) begin
        pilots.pilot_valid <= 1'b0;
      end else begin
        real angle;
        real amplitude;
        angle = TWO_PI * (cpe + real'(freqs[sent]) * slope);
        amplitude = m == zero_symbol ? 0.0 : AMPLITUDE;
        pilots.pilot_valid <= 1'b1;
        pilots.header <= '0;
        pilots.header.burst_id <= burst_id_t'(burst + 3);
        pilots.header.symbol <= NSYM_W'(m);
        pilots.header.log2n <= LOG2N_W'(log2n);
        pilots.pilot_none <= 1'b0;
        pilots.pilot_last <= sent == freqs.size() - 1;
        pilots.pilot_freq <= (BIN_IDX_W + 1)'(freqs[sent]);
        pilots.pilot_value <= '{
            re: EQ_W'($rtoi($floor(amplitude * $cos(angle) + 0.5))),
            im: EQ_W'($rtoi($floor(amplitude * $sin(angle) + 0.5)))
        };
        sent++;
      end
      @(posedge clk);
    end
    pilots.pilot_valid <= 1'b0;
  endtask

  // posts and updates against the truth and the reference loop
  longint expected_step;
  longint expected_slip;
  int burst_now;
  int symbol_now;

  always @(posedge clk) begin
    if (rst_n && pilots.post_valid) begin
      real want_cpe;
      real want_slope;
      real tolerance;
      bit reliable;
      longint step;
      longint slip;
      want_cpe   = true_cpe[symbol_now] * 65536.0;
      want_slope = -true_delay[symbol_now] / real'(size) * 16777216.0;
      tolerance  = 8.0 * real'(freqs.size() - 1) * 256.0 / real'(freqs[$] - freqs[0] + 1) + 4.0;
      reliable   = symbol_now != zero_symbol && freqs.size() >= 2;
      if (reliable && (magnitude(
              wrap_turns((real'(pilots.cpe) - want_cpe) / 65536.0)
          ) > 40.0 / 65536.0 || magnitude(
              real'(pilots.slope) - want_slope
          ) > tolerance)) begin
        $display("FAIL pilot loop: symbol %0d cpe %0d slope %0d, want %.1f %.1f", symbol_now,
                 pilots.cpe, pilots.slope, want_cpe, want_slope);
        errors++;
      end
      model_update(longint'(pilots.cpe), longint'(pilots.slope), reliable, step, slip);
      expected_step <= step;
      expected_slip <= slip;
      posts++;
    end
    if (rst_n && loop_update.valid) begin
      if (loop_update.freq != PHASE_W'(expected_step) || loop_update.slip != 2'(expected_slip)
          || loop_update.symbol != NSYM_W'(symbol_now)
          || loop_update.burst_id != burst_id_t'(burst_now + 3)
          || !status.loop_valid || status.loop_freq != PHASE_W'(m_freq)) begin
        $display("FAIL pilot loop: symbol %0d update %0d %0d freq %0d, want %0d %0d freq %0d",
                 symbol_now, loop_update.freq, loop_update.slip, status.loop_freq, expected_step,
                 expected_slip, m_freq);
        errors++;
      end
      posted_step.push_back(longint'(loop_update.freq));
      posted_slip.push_back(int'(loop_update.slip));
      slip_sum.push_back((slip_sum.size() ? slip_sum[$] : 0) + longint'(loop_update.slip));
      freq_sum.push_back(wrap((freq_sum.size() ? freq_sum[$] : 0) + longint'(loop_update.freq), 32
                         ));
      updates++;
    end
  end

  // response measures for each scenario
  task automatic judge();
    real peak;
    real last;
    real band;
    int crossings;
    int settle;
    int slips;
    int wrong_sign;
    real worst_delay;
    int sign;
    int previous_sign;
    string scenario;
    real deviation[$];
    if (!$value$plusargs("judge=%s", scenario)) scenario = "none";
    // the frequency loop holds the phase of the first symbol
    foreach (true_cpe[m]) deviation.push_back(wrap_turns(true_cpe[m] - true_cpe[0]));
    peak = 0.0;
    foreach (deviation[m]) if (magnitude(deviation[m]) > peak) peak = magnitude(deviation[m]);
    last = deviation[nsym-1];
    band = 0.01 * peak + 2.0 / 65536.0;
    crossings = 0;
    previous_sign = 0;
    settle = 0;
    foreach (deviation[m]) begin
      sign = deviation[m] > band ? 1 : (deviation[m] < -band ? -1 : 0);
      if (sign != 0 && previous_sign != 0 && sign != previous_sign) crossings++;
      if (sign != 0) previous_sign = sign;
      if (magnitude(deviation[m] - last) > band) settle = m + 1;
    end
    slips = 0;
    wrong_sign = 0;
    worst_delay = 0.0;
    foreach (posted_slip[m]) begin
      if (posted_slip[m] != 0) slips++;
      if (posted_slip[m] * (ppm > 0.0 ? 1 : -1) < 0) wrong_sign++;
    end
    foreach (true_delay[m])
      if (m >= 10 && magnitude(true_delay[m]) > worst_delay) worst_delay = magnitude(true_delay[m]);
    $display(
        "pilot loop %s: cpe peak %.4f turn, final %.5f, settled after %0d symbols, %0d crossings, %0d slips, worst delay %.3f",
        scenario, peak, last, settle, crossings, slips, worst_delay);
    if (scenario == "freq_step") begin
      // peak near 5.5 w, back to zero within about 130 symbols, no crossing
      real w;
      w = offset * real'(size + guard) / real'(size);
      if (peak > 7.0 * w || peak < 4.0 * w || settle > 160 || crossings != 0 || magnitude(
              last
          ) > band) begin
        $display("FAIL pilot loop: frequency step response outside the chapter's figures");
        errors++;
      end
      if (magnitude(
              real'(m_freq) / 4294967296.0 - offset / real'(size)
          ) > 0.01 * offset / real'(size)) begin
        $display("FAIL pilot loop: loop frequency %0d, want %.1f", m_freq,
                 offset / real'(size) * 4294967296.0);
        errors++;
      end
    end else if (scenario == "freq_ramp") begin
      // constant lag of 2^ki r N / T
      real r;
      real lag;
      r   = ramp * real'(size + guard) * real'(size + guard);
      lag = real'(1 << ki_freq) * r * real'(size) / real'(size + guard);
      if (magnitude(last - lag) > 0.05 * lag || crossings > 1 || settle > nsym - 50) begin
        $display("FAIL pilot loop: frequency ramp lag %.5f, want %.5f", last, lag);
        errors++;
      end
    end else if (scenario == "drift") begin
      // half a sample, plus the loop's lag of about 6 r while it acquires the drift r
      real total;
      real allowed;
      total   = magnitude(ppm) * 1.0e-6 * real'(window[nsym-1] - window[0]);
      allowed = 0.55 + 7.0 * magnitude(ppm) * 1.0e-6 * real'(size + guard);
      if (slips < int'($floor(
              total
          )) - 1 || slips > int'($floor(
              total
          )) + 1 || wrong_sign != 0 || worst_delay > allowed) begin
        $display(
            "FAIL pilot loop: %0d slips (%0d of the wrong sign) for %.2f samples of drift, worst delay %.3f",
            slips, wrong_sign, total, worst_delay);
        errors++;
      end
    end else if (scenario == "off" || scenario == "frozen") begin
      foreach (posted_step[m]) begin
        if (posted_step[m] != 0 || posted_slip[m] != 0) begin
          $display("FAIL pilot loop: update %0d not zero with the loops off or frozen", m);
          errors++;
        end
      end
    end else if (scenario != "none") begin
      $fatal(1, "FAIL pilot loop: unknown scenario %s", scenario);
    end
  endtask

  initial begin
    int symbols_sent;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("log2n=%d", log2n)) log2n = 6;
    if (!$value$plusargs("guard=%d", guard)) guard = 16;
    if (!$value$plusargs("nsym=%d", nsym)) nsym = 300;
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 1;
    if (!$value$plusargs("freq_en=%d", freq_enable)) freq_enable = 1;
    if (!$value$plusargs("time_en=%d", time_enable)) time_enable = 1;
    if (!$value$plusargs("kp_freq=%d", kp_freq)) kp_freq = 3;
    if (!$value$plusargs("ki_freq=%d", ki_freq)) ki_freq = 8;
    if (!$value$plusargs("kp_time=%d", kp_time)) kp_time = 3;
    if (!$value$plusargs("ki_time=%d", ki_time)) ki_time = 8;
    if (!$value$plusargs("pilots=%d", pilot_count)) pilot_count = 4;
    if (!$value$plusargs("zero_symbol=%d", zero_symbol)) zero_symbol = -1;
    if (!$value$plusargs("offset=%f", offset)) offset = 0.0;
    if (!$value$plusargs("ramp=%f", ramp)) ramp = 0.0;
    if (!$value$plusargs("ppm=%f", ppm)) ppm = 0.0;
    if (!$value$plusargs("phase=%f", phase0)) phase0 = 0.1;
    void'($urandom(seed));
    size = 1 << log2n;
    // evenly spread pilots, symmetric about k = 0 unless +skew is given
    for (int p = 0; p < pilot_count; p++) begin
      freqs.push_back((2 * p - pilot_count + 1) * size / (4 * pilot_count));
    end
    if ($test$plusargs("skew")) freqs[pilot_count-1] = freqs[pilot_count-1] + 3;
    // ramp given in subcarrier spacings per symbol
    ramp = ramp / real'(size) / real'(size + guard);

    cfg.mode = '0;
    cfg.mode[0].freq_loop_en = freq_enable != 0;
    cfg.mode[0].time_loop_en = time_enable != 0;
    cfg.mode[0].freq_kp_shift = 4'(kp_freq);
    cfg.mode[0].freq_ki_shift = 4'(ki_freq);
    cfg.mode[0].time_kp_shift = 4'(kp_time);
    cfg.mode[0].time_ki_shift = 4'(ki_time);
    pilots.pilot_valid = 1'b0;
    pilots.header = '0;
    pilots.pilot_freq = '0;
    pilots.pilot_value = '0;
    pilots.pilot_last = 1'b0;
    pilots.pilot_none = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    for (int burst = 0; burst < bursts; burst++) begin
      window.delete();
      slip_sum.delete();
      freq_sum.delete();
      nco_at_window.delete();
      true_cpe.delete();
      true_delay.delete();
      posted_slip.delete();
      posted_step.delete();
      model_clear();
      burst_now = burst;
      for (int m = 0; m < nsym; m++) begin
        symbol_now = m;
        plant_symbol(m);
        send_symbol(burst, m);
        @(posedge clk iff loop_update.valid);
        repeat ($urandom_range(1, 30)) @(posedge clk);
      end
      judge();
    end
    if (errors != 0) $fatal(1, "FAIL pilot loop: %0d errors", errors);
    $display("PASS pilot loop: %0d bursts, %0d updates", bursts, updates);
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "FAIL pilot loop: watchdog, %0d posts, %0d updates", posts, updates);
  end

endmodule
