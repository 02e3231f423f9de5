module ok_frontend_tb;
  import ok_pkg::*;

  localparam int HISTORY = 16384;
  localparam int WATCHDOG = 2_000_000;
  localparam int GAIN_REF = 40;
  localparam longint SAMPLE_MAX = 2047;
  localparam longint SAMPLE_MIN = -2048;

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
  ok_status_if status ();

  ok_frontend u_dut (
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

  always #5 clk = !clk;

  // run settings
  int seed;
  bit two_ant;
  bit clip_floor;
  bit lag_steps;
  int errors = 0;
  longint cycle = 0;

  // model state, written from the front-end chapter
  longint dc[NANT][2];
  int model_gain;
  int settle;
  bit unsettled;
  bit clean;
  int block_count;
  longint block_sum[NANT];
  int clips;
  bit stage1_valid;
  longint stage1_sum[NANT];
  int stage1_log2;
  bit stage1_clean;
  bit stage1_clip;
  bit stage2_valid;
  bit stage2_clean;
  bit stage2_clip;
  int model_power[NANT];
  longint next_index;
  longint last_accept;
  int repeat_len;
  longint repeat_change_index;

  sample_t history[NANT][HISTORY];
  longint history_index[HISTORY];

  // expectations in flight
  typedef struct {
    longint index;
    sample_t [NANT-1:0] current;
    bit lag_one_known;
    bit lag_two_known;
    sample_t [NANT-1:0] lag_one;
    sample_t [NANT-1:0] lag_two;
    bit settling;
  } live_t;
  live_t live_queue[$];
  longint gain_check_cycle[$];
  int gain_check_value[$];
  int power0_check_value[$];
  int power1_check_value[$];
  longint error_cycle[$];
  longint clip_cycle[$];
  int live_seen = 0;
  int lag_checks = 0;
  int lag_changes = 0;
  int gain_checks = 0;
  int error_checks = 0;
  int clip_checks = 0;
  int gain_changes = 0;
  int clip_attacks_settling = 0;
  int settled_decisions = 0;
  int settling_beats = 0;

  // source signal
  real amplitude;
  real dc_offset_re;
  real dc_offset_im;
  real tone;
  real phase = 0.0;

  // training source: a pattern of one repeat over noise, behind an RF gain that settles late
  localparam int REPEAT = 16;
  localparam int RF_DELAY = 8;
  bit training_source = 1'b0;
  bit training_on = 1'b0;
  bit rf_delay_on = 1'b0;
  real noise_rms;
  real pattern_re[REPEAT];
  real pattern_im[REPEAT];
  int pattern_position = 0;
  int gain_line[$];

  // 10 repeats of D = 16, and the settling bound of the front-end chapter for them, 7 B + 2
  localparam int TRAINING_BURSTS = 8;
  localparam int TRAINING_LENGTH = 160;
  localparam int TRAINING_CLEAR_BOUND = 7 * 16 + 2;
  localparam int TRAINING_TARGET = 26907;
  localparam int EDGE_TARGET_DB = 60;
  int edge_changes_plain;
  int edge_changes_wide;
  int step_changes_plain;
  int step_changes_wide;
  global_t saved_global;
  real mean_re;
  real mean_im;
  int training_clear_max = -1;

  function automatic longint floor_div(longint value, int shift);
    return value >>> shift;
  endfunction

  function automatic int level_of(longint sum, int log2_block);
    longint mean;
    int lead;
    int fraction;
    real te;
    real tf;
    mean = sum >>> log2_block;
    if (mean > (64'd1 << 24) - 1) mean = (64'd1 << 24) - 1;
    if (mean == 0) return 0;
    lead = 0;
    for (int i = 0; i < 24; i++) if (mean[i]) lead = i;
    fraction = int'((mean * 64) >> lead) - 64;
    te = 512.0 * 10.0 * $log10(2.0) * lead;
    tf = 512.0 * 10.0 * $log10(1.0 + fraction / 64.0);
    return int'($floor(te + 0.5)) + int'($floor(tf + 0.5));
  endfunction

  function automatic int proposal();
    int loudest;
    int d;
    int step;
    int wanted;
    int band;
    band = unsettled ? int'(cfg.global_cfg.agc_deadband)
        : int'(cfg.global_cfg.agc_deadband) + int'(cfg.global_cfg.agc_hysteresis);
    loudest = model_power[0] > model_power[1] ? model_power[0] : model_power[1];
    d = int'($floor((real'(cfg.global_cfg.agc_target) - loudest + 256.0) / 512.0));
    if (stage2_clip) step = -int'(cfg.global_cfg.clip_step);
    else if (!stage2_clean || (d < 0 ? -d : d) <= band) step = 0;
    else if ((d < 0 ? -d : d) > cfg.global_cfg.agc_step_max)
      step = d < 0 ? -int'(cfg.global_cfg.agc_step_max) : int'(cfg.global_cfg.agc_step_max);
    else step = d;
    wanted = model_gain + step;
    if (wanted > int'(cfg.global_cfg.gain_max)) wanted = cfg.global_cfg.gain_max;
    if (wanted < int'(cfg.global_cfg.gain_min)) wanted = cfg.global_cfg.gain_min;
    return wanted;
  endfunction

  function automatic bit clipped(sample_t value);
    int level;
    level = cfg.global_cfg.clip_level;
    return value.re >= level || value.re <= -level || value.im >= level || value.im <= -level;
  endfunction

  // one accepted sample through the model
  task automatic model_sample(sample_t [NANT-1:0] raw, bit frozen);
    sample_t [NANT-1:0] clean_sample;
    longint energy[NANT];
    bit dirty;
    bit is_clipped;
    int log2_block;
    live_t beat;
    longint x;
    longint e;
    longint y;
    int slot;

    if (!two_ant) raw[1] = '0;

    // DC removal
    for (int a = 0; a < NANT; a++) begin
      for (int part = 0; part < 2; part++) begin
        x = part == 0 ? longint'(raw[a].re) : longint'(raw[a].im);
        if (!cfg.global_cfg.dc_enable) dc[a][part] = 0;
        e = x * 65536 - dc[a][part];
        y = floor_div(e + 32768, 16);
        if (y > SAMPLE_MAX) y = SAMPLE_MAX;
        if (y < SAMPLE_MIN) y = SAMPLE_MIN;
        if (part == 0) clean_sample[a].re = 12'(y);
        else clean_sample[a].im = 12'(y);
        if (cfg.global_cfg.dc_enable && !frozen)
          dc[a][part] = dc[a][part] + floor_div(e, int'(cfg.global_cfg.dc_shift));
      end
      energy[a] = longint'(clean_sample[a].re) * clean_sample[a].re
          + longint'(clean_sample[a].im) * clean_sample[a].im;
    end

    // live beat
    slot = int'(next_index % HISTORY);
    for (int a = 0; a < NANT; a++) history[a][slot] = clean_sample[a];
    history_index[slot] = next_index;
    beat.index = next_index;
    beat.current = clean_sample;
    beat.lag_one_known = next_index >= repeat_len && next_index - repeat_change_index >= 8;
    beat.lag_two_known = next_index >= 2 * repeat_len && next_index - repeat_change_index >= 8;
    if (beat.lag_one_known) begin
      for (int a = 0; a < NANT; a++) beat.lag_one[a] = history[a][(next_index-repeat_len)%HISTORY];
    end
    if (beat.lag_two_known) begin
      for (int a = 0; a < NANT; a++) begin
        beat.lag_two[a] = history[a][(next_index-2*repeat_len)%HISTORY];
      end
    end
    beat.settling = cfg.global_cfg.agc_enable && unsettled;
    live_queue.push_back(beat);

    // AGC step
    is_clipped = clipped(raw[0]) || (two_ant && clipped(raw[1]));
    dirty = settle != 0;
    if (stage2_valid && cfg.global_cfg.agc_enable && !frozen) begin
      int wanted;
      wanted = proposal();
      if (wanted != model_gain) begin
        if (stage2_clip && !stage2_clean) clip_attacks_settling++;
        model_gain = wanted;
        settle = cfg.global_cfg.agc_settle;
        gain_changes++;
        unsettled = 1'b1;
      end else begin
        if (dirty) settle--;
        unsettled = !stage2_clean;
        if (stage2_clean) settled_decisions++;
      end
    end else if (dirty) begin
      settle--;
    end
    if (!cfg.global_cfg.agc_enable) begin
      model_gain = cfg.global_cfg.gain_init;
      unsettled  = 1'b1;
    end

    stage2_valid = stage1_valid;
    if (stage1_valid) begin
      stage2_clean = stage1_clean;
      stage2_clip  = stage1_clip;
      for (int a = 0; a < NANT; a++) model_power[a] = level_of(stage1_sum[a], stage1_log2);
    end

    log2_block = cfg.global_cfg.power_log2 < 2 ? 2 : int'(cfg.global_cfg.power_log2);
    if (is_clipped && clips < 15) clips++;
    if (block_count >= (1 << log2_block) - 1) begin
      stage1_valid = 1'b1;
      for (int a = 0; a < NANT; a++) stage1_sum[a] = block_sum[a] + energy[a];
      stage1_log2  = log2_block;
      stage1_clean = clean && !dirty;
      stage1_clip  = cfg.global_cfg.clip_count != 0 && clips >= cfg.global_cfg.clip_count;
      block_count  = 0;
      for (int a = 0; a < NANT; a++) block_sum[a] = 0;
      clips = 0;
      clean = 1'b1;
    end else begin
      stage1_valid = 1'b0;
      block_count++;
      for (int a = 0; a < NANT; a++) block_sum[a] += energy[a];
      clean = clean && !dirty;
    end

    gain_check_cycle.push_back(cycle + 6);
    gain_check_value.push_back(model_gain);
    power0_check_value.push_back(model_power[0]);
    power1_check_value.push_back(model_power[1]);
    if (is_clipped) clip_cycle.push_back(cycle + 6);
    next_index++;
  endtask

  task automatic model_reset();
    for (int a = 0; a < NANT; a++) begin
      dc[a][0] = 0;
      dc[a][1] = 0;
      block_sum[a] = 0;
      model_power[a] = 0;
    end
    model_gain = cfg.global_cfg.gain_init;
    settle = cfg.global_cfg.agc_settle;
    unsettled = 1'b1;
    clean = 1'b1;
    block_count = 0;
    clips = 0;
    stage1_valid = 1'b0;
    stage2_valid = 1'b0;
    next_index = 0;
    last_accept = -100;
    repeat_change_index = 0;
  endtask

  task automatic fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    if (errors > 20) $fatal(1, "FAIL too many errors");
  endtask

  // source at the current gain, clipped like the ADC
  function automatic sample_t adc_of(real re, real im, int gain);
    real scale;
    real value_re;
    real value_im;
    longint q_re;
    longint q_im;
    sample_t result;
    scale = 10.0 ** ((gain - GAIN_REF) / 20.0);
    value_re = re * scale;
    value_im = im * scale;
    q_re = longint'($floor(value_re + 0.5));
    q_im = longint'($floor(value_im + 0.5));
    if (q_re > SAMPLE_MAX) q_re = SAMPLE_MAX;
    if (q_re < SAMPLE_MIN) q_re = SAMPLE_MIN;
    if (q_im > SAMPLE_MAX) q_im = SAMPLE_MAX;
    if (q_im < SAMPLE_MIN) q_im = SAMPLE_MIN;
    result.re = 12'(q_re);
    result.im = 12'(q_im);
    return result;
  endfunction

  function automatic real gauss();
    real u1;
    real u2;
    u1 = ($urandom % 1000000 + 1) / 1000001.0;
    u2 = ($urandom % 1000000) / 1000000.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * 3.14159265358979 * u2);
  endfunction

  // input driver state
  int gap_left = 0;
  bit steady = 1'b0;
  bit quiet = 1'b0;
  int error_rate = 0;
  int rf_gain;

  task automatic drive_inputs();
    sample_t [NANT-1:0] sample;
    bit both;
    bit present;
    bit accepted;
    adc_valid = '0;
    if (quiet) return;

    // strobes in reset must be ignored, so the model never sees them
    if (!rst_n) begin
      adc_valid  = 2'($urandom % 4);
      adc_sample = $bits(adc_sample)'({$urandom, $urandom});
      return;
    end
    if (gap_left > 0) begin
      gap_left--;
      if (error_rate == 0 || ($urandom % 1000) >= error_rate) return;
    end else begin
      gap_left = (!steady && $urandom % 4 == 0) ? 3 + ($urandom % 5) : 3;
    end
    gain_line.push_back(int'(gain_index));
    if (!rf_delay_on || gain_line.size() > RF_DELAY) rf_gain = gain_line.pop_front();
    if (training_source) begin
      for (int a = 0; a < NANT; a++) begin
        sample[a] = adc_of(
            (training_on ? amplitude * pattern_re[(pattern_position + 5 * a) % REPEAT] : 0.0)
                + noise_rms * gauss(),
            (training_on ? amplitude * pattern_im[(pattern_position + 5 * a) % REPEAT] : 0.0)
                + noise_rms * gauss(),
            rf_gain
        );
      end
      pattern_position = (pattern_position + 1) % REPEAT;
    end else begin
      phase += tone;
      for (int a = 0; a < NANT; a++) begin
        sample[a] = adc_of(
            amplitude * $cos(
                phase + a
            ) + dc_offset_re + 4.0 * gauss(),
            amplitude * $sin(
                phase + a
            ) + dc_offset_im + 4.0 * gauss(),
            rf_gain
        );
      end
    end
    both = 1'b1;
    if (error_rate != 0 && ($urandom % 1000) < error_rate) both = 1'b0;
    adc_sample = sample;
    adc_valid[0] = 1'b1;
    adc_valid[1] = two_ant ? both : ($urandom % 2 == 0);
    present = adc_valid[0] && (adc_valid[1] || !two_ant);
    accepted = present && cycle - last_accept >= CYCLES_PER_SAMPLE;
    if (accepted) begin
      last_accept = cycle;
      model_sample(sample, acq.busy);
    end else begin
      error_cycle.push_back(cycle + 2);
    end
  endtask

  // checks on the outputs of the current cycle
  task automatic check_outputs();
    if (live.valid) begin
      live_t beat;
      live_seen++;
      if (live_queue.size() == 0) begin
        fail("live beat without a sample");
      end else begin
        beat = live_queue.pop_front();
        if (live.index != 32'(beat.index))
          fail($sformatf("live index %0d, expected %0d", live.index, beat.index));
        if (live.current[0] != beat.current[0] || (two_ant && live.current[1] != beat.current[1]))
          fail($sformatf(
               "live current %h at %0d, expected %h", live.current, beat.index, beat.current));
        if (beat.lag_one_known && beat.lag_two_known) lag_checks++;
        if (beat.lag_one_known && (live.lag_one[0] != beat.lag_one[0]
                                   || (two_ant && live.lag_one[1] != beat.lag_one[1])))
          fail($sformatf("lag_one %h at %0d, expected %h", live.lag_one, beat.index, beat.lag_one));
        if (beat.lag_two_known && (live.lag_two[0] != beat.lag_two[0]
                                   || (two_ant && live.lag_two[1] != beat.lag_two[1])))
          fail($sformatf("lag_two %h at %0d, expected %h", live.lag_two, beat.index, beat.lag_two));
        if (acq.settling !== beat.settling)
          fail($sformatf("settling %b at %0d, expected %b", acq.settling, beat.index, beat.settling
               ));
        if (beat.settling) settling_beats++;
      end
    end
    while (gain_check_cycle.size() > 0 && gain_check_cycle[0] == cycle) begin
      int expected_power[NANT];
      void'(gain_check_cycle.pop_front());
      expected_power[0] = power0_check_value.pop_front();
      expected_power[1] = power1_check_value.pop_front();
      if (gain_index != 7'(gain_check_value[0]))
        fail($sformatf("gain %0d, expected %0d", gain_index, gain_check_value[0]));
      if (status.power[0] != 16'(expected_power[0]) || status.power[1] != 16'(expected_power[1]))
        fail($sformatf(
             "power %0d %0d, expected %0d %0d",
             status.power[0],
             status.power[1],
             expected_power[0],
             expected_power[1]
             ));
      void'(gain_check_value.pop_front());
      gain_checks++;
    end
    if (status.input_error) begin
      if (error_cycle.size() == 0 || error_cycle[0] != cycle) fail("unexpected input_error");
      else void'(error_cycle.pop_front());
      error_checks++;
    end else if (error_cycle.size() > 0 && error_cycle[0] == cycle) begin
      fail("missing input_error");
      void'(error_cycle.pop_front());
    end
    if (status.clip) begin
      if (clip_cycle.size() == 0 || clip_cycle[0] != cycle) fail("unexpected clip");
      else void'(clip_cycle.pop_front());
      clip_checks++;
    end else if (clip_cycle.size() > 0 && clip_cycle[0] == cycle) begin
      fail("missing clip");
      void'(clip_cycle.pop_front());
    end
    if (gain_freeze !== acq.busy && cycle > 2) begin
      // gain_freeze follows busy one cycle late, checked against the previous value below
    end
  endtask

  // ring read port exerciser
  typedef struct {
    longint start;
    int count;
    int received;
    logic [NANT-1:0] antennas;
  } request_t;

  class port_driver;
    string name;
    virtual ok_ring_rd_if port;
    request_t pending[$];
    int responses = 0;
    int flagged = 0;
    int edge_requests = 0;
    bit drop_request = 1'b0;
    int request_odds = 8;
    longint last_response = 0;
    int gaps_checked = 0;

    function new(string port_name, virtual ok_ring_rd_if port_handle);
      name = port_name;
      port = port_handle;
      port.req_valid = 1'b0;
    endfunction

    task step(bit enable);
      request_t request;
      longint written;
      longint index;
      bit expected_flag;
      int first_word;
      // response of this cycle
      if (port.rsp_valid) begin
        responses++;
        if (pending.size() == 0) begin
          fail({name, " response without a request"});
        end else begin
          index = pending[0].start + pending[0].received;
          if (port.rsp_index != 32'(index))
            fail($sformatf("%s rsp_index %0d, expected %0d", name, port.rsp_index, index));
          expected_flag = $signed(port.wr_index - 32'(index)) > $signed(32'(RING_SPAN));
          if (port.rsp_overwritten != expected_flag)
            fail($sformatf(
                 "%s rsp_overwritten %0b at %0d, wr_index %0d",
                 name,
                 port.rsp_overwritten,
                 index,
                 port.wr_index
                 ));
          if (expected_flag) flagged++;
          if (!expected_flag) begin
            if (history_index[index%HISTORY] != index) begin
              fail($sformatf("%s model lacks sample %0d", name, index));
            end else begin
              for (int a = 0; a < NANT; a++) begin
                if (pending[0].antennas[a] && (a == 0 || two_ant)
                    && port.rsp_sample[a] != history[a][index % HISTORY])
                  fail($sformatf(
                       "%s sample %0d antenna %0d is %h, expected %h",
                       name,
                       index,
                       a,
                       port.rsp_sample[a],
                       history[a][index%HISTORY]
                       ));
              end
            end
          end
          // a request streams one sample per cycle, except after an unaligned first word
          first_word = pending[0].start % 4 == 0 ? 0 : 4 - int'(pending[0].start % 4);
          if (pending[0].received > first_word) begin
            gaps_checked++;
            if (cycle != last_response + 1)
              fail(
                  $sformatf(
                  "%s gap of %0d cycles inside a request at %0d", name, cycle - last_response, index
                  ));
          end
          last_response = cycle;
          pending[0].received++;
          if (port.rsp_last != (pending[0].received == pending[0].count))
            fail($sformatf("%s rsp_last %0b at %0d", name, port.rsp_last, index));
          if (pending[0].received == pending[0].count) void'(pending.pop_front());
        end
      end
      // a request held in a cycle with req_ready high is taken at the next edge
      if (drop_request) begin
        port.req_valid = 1'b0;
        drop_request   = 1'b0;
      end
      if (!port.req_valid && enable && ($urandom % request_odds == 0)) begin
        written = longint'(port.wr_index);
        if (written >= 64) begin
          int kind;
          int count;
          longint start;
          kind = $urandom % 10;
          if (kind < 6) begin
            count = request_odds == 1 ? 64 + $urandom % 400 : 1 + $urandom % 200;
            if (count > written) count = int'(written);
            start = written - count - ($urandom % (written > 3000 ? 3000 : written - count + 1));
            if (start < 0) start = 0;
          end else begin
            // around the overwrite edge
            count = 1 + $urandom % 64;
            start = written - RING_SPAN - 24 + ($urandom % 48);
            if (start < 0) start = 0;
            if (start + count > written) count = int'(written - start);
            edge_requests++;
          end
          if (count > 0) begin
            port.req_valid = 1'b1;
            port.req_start = 32'(start);
            port.req_count = RING_COUNT_W'(count);
            port.req_antennas = 2'(1 + $urandom % 3);
          end
        end
      end
      if (port.req_valid && port.req_ready) begin
        request.start = longint'(port.req_start);
        request.count = int'(port.req_count);
        request.received = 0;
        request.antennas = port.req_antennas;
        pending.push_back(request);
        drop_request = 1'b1;
      end
    endtask
  endclass

  port_driver fft_driver;
  port_driver corr_driver;

  // settings
  task automatic set_defaults();
    mode_t mode;
    mode = '0;
    mode.repeat_len = 10'd16;
    mode.two_ant = two_ant;
    cfg.mode[0] = mode;
    mode.repeat_len = 10'd64;
    cfg.mode[1] = mode;
    cfg.active_bank = 1'b0;
    cfg.active_valid = 1'b1;
    cfg.bank_activate = 1'b0;
    cfg.soft_reset = 1'b0;
    cfg.global_cfg = '0;
    cfg.global_cfg.dc_enable = 1'b1;
    cfg.global_cfg.dc_shift = 4'd6;
    cfg.global_cfg.agc_enable = 1'b0;
    cfg.global_cfg.power_log2 = 4'd6;
    cfg.global_cfg.agc_target = 16'(60 * 512);
    cfg.global_cfg.agc_deadband = 4'd1;
    cfg.global_cfg.agc_step_max = 4'd6;
    cfg.global_cfg.agc_settle = 12'd24;
    cfg.global_cfg.gain_init = 7'd40;
    cfg.global_cfg.gain_min = 7'd10;
    cfg.global_cfg.gain_max = 7'd90;
    cfg.global_cfg.clip_level = 11'd2000;
    cfg.global_cfg.clip_count = 4'd3;
    cfg.global_cfg.clip_step = 4'd6;
    repeat_len = 16;
    acq.busy = 1'b0;
    acq.detect = 1'b0;
    acq.fall = 1'b0;
    acq.timeout = 1'b0;
    acq.rearm = 1'b0;
  endtask

  // configuration changes only while no sample is in flight
  task automatic settle_inputs();
    quiet = 1'b1;
    repeat (12) @(negedge clk);
    quiet = 1'b0;
  endtask

  task automatic run_samples(int count);
    longint target;
    target = next_index + count;
    while (next_index < target) @(negedge clk);
  endtask

  // a tone whose level sits on the deadband's edge, then moves well past it
  task automatic deadband_edge(int hysteresis, output int edge_changes, output int step_changes);
    int changes_before;
    bit set_again;
    settle_inputs();
    cfg.global_cfg.dc_enable = 1'b0;
    cfg.global_cfg.agc_enable = 1'b0;
    cfg.global_cfg.power_log2 = 4'd4;
    cfg.global_cfg.agc_settle = 12'd12;
    cfg.global_cfg.agc_deadband = 4'd3;
    cfg.global_cfg.agc_hysteresis = 4'(hysteresis);
    cfg.global_cfg.agc_step_max = 4'd6;
    cfg.global_cfg.clip_count = 4'd0;
    cfg.global_cfg.agc_target = 16'(EDGE_TARGET_DB * 512);
    cfg.global_cfg.gain_init = 7'(GAIN_REF);
    dc_offset_re = 0.0;
    dc_offset_im = 0.0;
    amplitude = 10.0 ** ((EDGE_TARGET_DB - 3.25) / 20.0);
    run_samples(100);
    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b1;
    run_samples(200);
    if (unsettled || model_gain != GAIN_REF)
      fail($sformatf("edge case settled at gain %0d, settling %0b", model_gain, unsettled));

    // 3.25 and 3.75 dB below the target, three blocks each
    changes_before = gain_changes;
    set_again = 1'b0;
    for (int block = 0; block < 32; block++) begin
      amplitude = 10.0 ** ((EDGE_TARGET_DB - (block % 6 < 3 ? 3.25 : 3.75)) / 20.0);
      for (int k = 0; k < 16; k++) begin
        run_samples(1);
        if (unsettled) set_again = 1'b1;
      end
    end
    edge_changes = gain_changes - changes_before;
    if (hysteresis > 0 && set_again) fail("settling set again on the deadband's edge");

    // 6.5 dB below the target leaves the wider band too
    changes_before = gain_changes;
    amplitude = 10.0 ** ((EDGE_TARGET_DB - 6.5) / 20.0);
    run_samples(200);
    step_changes = gain_changes - changes_before;
    $display("deadband edge, hysteresis %0d: %0d gain changes on the edge, %0d after the move",
             hysteresis, edge_changes, step_changes);
  endtask

  // A loop that starts below CLIP_STEP and STEP_MAX and is driven past zero must end at GAIN_MIN.
  // The expected gain after the first change follows the clamp of the AGC rule.
  task automatic floor_case(string name, int gain_min, bit clipping);
    int start_gain;
    int expected;
    int changes;
    int last_gain;
    int highest;
    start_gain = 10;
    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b0;
    cfg.global_cfg.dc_enable = 1'b0;
    cfg.global_cfg.power_log2 = 4'd4;
    cfg.global_cfg.agc_settle = 12'd12;
    cfg.global_cfg.agc_step_max = 4'd15;
    cfg.global_cfg.agc_deadband = 4'd3;
    cfg.global_cfg.agc_hysteresis = 4'd2;
    cfg.global_cfg.clip_step = 4'd15;
    cfg.global_cfg.clip_count = 4'd12;
    cfg.global_cfg.clip_level = 11'd2000;
    cfg.global_cfg.agc_target = clipping ? 16'h691B : 16'(30 * 512);
    cfg.global_cfg.gain_init = 7'(start_gain);
    cfg.global_cfg.gain_min = 7'(gain_min);
    cfg.global_cfg.gain_max = 7'd127;
    dc_offset_re = 0.0;
    dc_offset_im = 0.0;
    amplitude = clipping ? 1.0e6 : 1.0e4;
    run_samples(64);

    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b1;
    expected = start_gain - (clipping ? int'(cfg.global_cfg.clip_step)
                                      : int'(cfg.global_cfg.agc_step_max));
    if (expected > int'(cfg.global_cfg.gain_max)) expected = cfg.global_cfg.gain_max;
    if (expected < gain_min) expected = gain_min;
    changes   = 0;
    last_gain = start_gain;
    highest   = start_gain;
    for (int k = 0; k < 400; k++) begin
      run_samples(1);
      if (int'(gain_index) != last_gain) begin
        changes++;
        if (changes == 1 && int'(gain_index) != expected)
          fail($sformatf("%s: first gain change to %0d, expected %0d", name, gain_index, expected));
        last_gain = int'(gain_index);
      end
      if (int'(gain_index) > highest) highest = int'(gain_index);
    end
    $display("%s: gain %0d to %0d in %0d changes, highest %0d", name, start_gain, last_gain,
             changes, highest);
    if (changes != 1 || last_gain != gain_min || highest != start_gain)
      fail($sformatf(
           "%s: gain ends at %0d after %0d changes, expected %0d after one",
           name,
           last_gain,
           changes,
           gain_min
           ));
  endtask

  task automatic floor_cases();
    $display("phase: AGC steps below zero");
    floor_case("clip attack, GAIN_MIN 0", 0, 1'b1);
    floor_case("clip attack, GAIN_MIN 3", 3, 1'b1);
    floor_case("down step, GAIN_MIN 0", 0, 1'b0);
    floor_case("down step, GAIN_MIN 3", 3, 1'b0);

    // a reset of one cycle loads a GAIN_INIT below GAIN_MIN, and the next step clamps it
    cfg.global_cfg.gain_init = 7'd2;
    apply_reset(1);
    run_samples(100);
    if (int'(gain_index) != 3) fail($sformatf("gain %0d after the reset, expected 3", gain_index));
  endtask

  // The banks take turns as the active bank at 20 MSps, each change lowering D by 2 or 3. A tap
  // that moves into the word it is still fetching is allowed to lag for 8 samples.
  task automatic lag_step_cases();
    int   next_repeat;
    logic next_bank;
    $display("phase: D lowered at every bank change");
    steady = 1'b1;
    settle_inputs();
    cfg.mode[0].repeat_len = 10'd199;
    cfg.mode[1].repeat_len = 10'd199;
    cfg.active_bank = 1'b0;
    repeat_len = 199;
    repeat_change_index = next_index;
    run_samples(2 * 199 + 16);
    next_repeat = 199;
    next_bank   = 1'b0;
    for (int change = 0; next_repeat > 103; change++) begin
      next_repeat -= change % 2 == 0 ? 2 : 3;
      next_bank = !next_bank;
      settle_inputs();
      cfg.mode[next_bank].repeat_len = 10'(next_repeat);
      cfg.active_bank = next_bank;
      repeat_len = next_repeat;
      repeat_change_index = next_index;
      lag_changes++;
      run_samples(24 + int'($urandom % 16));
    end

    // the two cases that failed outside the sweep
    foreach (lag_pairs[pair]) begin
      settle_inputs();
      next_bank = !next_bank;
      cfg.mode[next_bank].repeat_len = 10'(lag_pairs[pair]);
      cfg.active_bank = next_bank;
      repeat_len = lag_pairs[pair];
      repeat_change_index = next_index;
      lag_changes++;
      run_samples(pair % 2 == 0 ? 2 * lag_pairs[pair] + 16 : 40);
    end
    steady = 1'b0;
  endtask

  int lag_pairs[4] = '{112, 108, 38, 36};

  bit ports_enabled = 1'b0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("two_ant=%d", two_ant)) two_ant = 1'b1;
    if (!$value$plusargs("clip_floor=%d", clip_floor)) clip_floor = 1'b0;
    if (!$value$plusargs("lag_steps=%d", lag_steps)) lag_steps = 1'b0;
    void'($urandom(seed));
    for (int i = 0; i < HISTORY; i++) history_index[i] = -1;
    set_defaults();
    fft_driver = new("fft_ring", fft_ring);
    corr_driver = new("corr_ring", corr_ring);
    amplitude = 300.0;
    dc_offset_re = 0.0;
    dc_offset_im = 0.0;
    tone = 0.05;
    adc_valid = '0;
    adc_sample = '0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    ports_enabled = 1'b1;

    if (clip_floor) begin
      floor_cases();
      finish_run(gain_changes >= 4 && gain_checks > 0);
    end else if (lag_steps) begin
      lag_step_cases();
      finish_run(lag_changes >= 30 && lag_checks > 1000);
    end else begin
      all_cases();
      finish_run(
          gain_changes >= 5 && clip_checks > 0 && error_checks > 0
                 && fft_driver.flagged > 0 && corr_driver.flagged > 0
                 && fft_driver.responses >= 10000 && clip_attacks_settling > 0
                 && settled_decisions > 0 && settling_beats > 0 && settling_beats != live_seen
                 && training_clear_max >= 0);
    end
  end

  task automatic all_cases();
    // DC steps with the gain fixed
    $display("phase: DC steps");
    dc_offset_re = 150.0;
    dc_offset_im = -90.0;
    run_samples(2000);
    dc_offset_re = -400.0;
    dc_offset_im = 220.0;
    run_samples(2000);
    settle_inputs();
    cfg.global_cfg.dc_shift = 4'd3;
    run_samples(500);
    settle_inputs();
    cfg.global_cfg.dc_enable = 1'b0;
    run_samples(300);
    settle_inputs();
    cfg.global_cfg.dc_enable = 1'b1;
    cfg.global_cfg.dc_shift  = 4'd8;
    run_samples(1000);

    // both ports streaming back to back
    fft_driver.request_odds  = 1;
    corr_driver.request_odds = 1;
    run_samples(3000);
    fft_driver.request_odds  = 8;
    corr_driver.request_odds = 8;

    // AGC from a large input, clipping during settling
    $display("phase: AGC from large input");
    dc_offset_re = 20.0;
    dc_offset_im = 10.0;
    amplitude = 1500.0;
    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b1;
    cfg.global_cfg.gain_init  = 7'd52;
    run_samples(6000);

    // AGC from a small input
    $display("phase: AGC from small input");
    amplitude = 3.0;
    run_samples(8000);

    // loop switched off and on again while settled, which has to settle anew
    $display("phase: AGC off and on");
    amplitude = 300.0;
    run_samples(3000);
    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b0;
    run_samples(100);
    settle_inputs();
    cfg.global_cfg.agc_enable = 1'b1;
    run_samples(3000);

    // freeze and release
    $display("phase: freeze");
    amplitude = 400.0;
    settle_inputs();
    acq.busy = 1'b1;
    run_samples(2000);
    settle_inputs();
    acq.busy = 1'b0;
    run_samples(3000);

    // repeat length change and input errors
    $display("phase: D change and input errors");
    settle_inputs();
    cfg.active_bank = 1'b1;
    repeat_len = 64;
    repeat_change_index = next_index;
    error_rate = 20;
    run_samples(3000);
    settle_inputs();
    cfg.active_bank = 1'b0;
    repeat_len = 16;
    repeat_change_index = next_index;
    run_samples(3000);
    error_rate = 0;

    // short-training settings, training bursts 15 to 40 dB above a loop settled on noise
    $display("phase: AGC with short-training settings");
    settle_inputs();
    saved_global = cfg.global_cfg;
    cfg.global_cfg.power_log2 = 4'd4;
    cfg.global_cfg.agc_settle = 12'd12;
    cfg.global_cfg.agc_step_max = 4'd15;
    cfg.global_cfg.agc_deadband = 4'd3;
    cfg.global_cfg.agc_hysteresis = 4'd2;
    cfg.global_cfg.clip_step = 4'd15;
    cfg.global_cfg.clip_count = 4'd12;
    cfg.global_cfg.clip_level = 11'd2000;
    cfg.global_cfg.agc_target = 16'(TRAINING_TARGET);
    cfg.global_cfg.dc_enable = 1'b1;
    cfg.global_cfg.dc_shift = 4'd8;
    // zero mean, like a training without a DC subcarrier, so the DC removal leaves it alone
    mean_re = 0.0;
    mean_im = 0.0;
    for (int k = 0; k < REPEAT; k++) begin
      pattern_re[k] = gauss() / $sqrt(2.0);
      pattern_im[k] = gauss() / $sqrt(2.0);
      mean_re += pattern_re[k] / REPEAT;
      mean_im += pattern_im[k] / REPEAT;
    end
    for (int k = 0; k < REPEAT; k++) begin
      pattern_re[k] -= mean_re;
      pattern_im[k] -= mean_im;
    end
    noise_rms = 10.0;
    training_source = 1'b1;
    training_on = 1'b0;
    rf_delay_on = 1'b1;
    run_samples(3000);
    for (int burst = 0; burst < TRAINING_BURSTS; burst++) begin
      int jump;
      int clear_at;
      bit seen_settling;
      bit settled_twice;
      longint start;
      jump = 15 + int'($urandom % 26);
      amplitude = noise_rms * $sqrt(2.0) * 10.0 ** (jump / 20.0);
      run_samples(int'($urandom % 16));
      start = next_index;
      training_on = 1'b1;
      clear_at = -1;
      seen_settling = 1'b0;
      settled_twice = 1'b0;
      while (next_index < start + TRAINING_LENGTH) begin
        run_samples(1);
        if (unsettled && clear_at >= 0) settled_twice = 1'b1;
        if (unsettled) seen_settling = 1'b1;
        else if (seen_settling && clear_at < 0) clear_at = int'(next_index - start);
      end
      training_on = 1'b0;
      if (settled_twice)
        $display(
            "training %0d dB above the loop: settling clear from sample %0d, set again later",
            jump,
            clear_at
        );
      else
        $display("training %0d dB above the loop: settling clear from sample %0d", jump, clear_at);
      if (!seen_settling || clear_at < 0 || clear_at > TRAINING_CLEAR_BOUND)
        fail($sformatf(
             "training %0d dB up: settling clear from sample %0d (bound %0d)",
             jump,
             clear_at,
             TRAINING_CLEAR_BOUND
             ));
      if (settled_twice) fail($sformatf("training %0d dB up: settling set again", jump));
      if (clear_at > training_clear_max) training_clear_max = clear_at;
      run_samples(1500);
    end
    settle_inputs();
    training_source = 1'b0;
    rf_delay_on = 1'b0;
    cfg.global_cfg = saved_global;
    run_samples(2000);

    // deadband hysteresis, without it the edge case must step
    $display("phase: AGC deadband edge");
    saved_global = cfg.global_cfg;
    deadband_edge(0, edge_changes_plain, step_changes_plain);
    deadband_edge(2, edge_changes_wide, step_changes_wide);
    if (edge_changes_plain == 0) fail("the deadband edge case never stepped without hysteresis");
    if (edge_changes_wide != 0) fail("gain stepped on the deadband's edge with hysteresis 2");
    if (step_changes_wide == 0) fail("no step for a level 6.5 dB off with hysteresis 2");
    settle_inputs();
    cfg.global_cfg = saved_global;
    run_samples(2000);

    // reset in mid-traffic, then samples from the first cycle after it
    $display("phase: reset");
    apply_reset(5);
    run_samples(6000);

  endtask

  // reset, clearing the model and the port drivers
  task automatic apply_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    live_queue.delete();
    gain_check_cycle.delete();
    gain_check_value.delete();
    power0_check_value.delete();
    power1_check_value.delete();
    error_cycle.delete();
    clip_cycle.delete();
    fft_driver.pending.delete();
    corr_driver.pending.delete();
    fft_driver.drop_request = 1'b0;
    corr_driver.drop_request = 1'b0;
    fft_ring.req_valid = 1'b0;
    corr_ring.req_valid = 1'b0;
    for (int i = 0; i < HISTORY; i++) history_index[i] = -1;
    model_reset();
    gap_left = 0;
    rst_n = 1'b1;
  endtask

  task automatic finish_run(bit reached);
    quiet = 1'b1;
    repeat (40) @(negedge clk);
    if (live_queue.size() != 0) fail("live beats missing at the end");
    $display("live beats %0d, gain checks %0d, gain changes %0d, input errors %0d, clips %0d",
             live_seen, gain_checks, gain_changes, error_checks, clip_checks);
    $display("clip attacks during settling %0d", clip_attacks_settling);
    $display("latest settling clear in a training %0d", training_clear_max);
    $display("settled decisions %0d, beats with settling %0d", settled_decisions, settling_beats);
    $display("responses checked for gaps: %0d and %0d", fft_driver.gaps_checked,
             corr_driver.gaps_checked);
    $display("fft_ring responses %0d (%0d flagged, %0d edge requests), %s", fft_driver.responses,
             fft_driver.flagged, fft_driver.edge_requests,
             $sformatf("corr_ring responses %0d (%0d flagged, %0d edge requests)",
                       corr_driver.responses, corr_driver.flagged, corr_driver.edge_requests));
    if (!reached) fail("stimulus did not reach its corner cases");
    if (errors == 0) $display("PASS");
    else $fatal(1, "FAIL %0d errors", errors);
    $finish;
  endtask

  bit busy_previous;

  always @(negedge clk) begin
    if (rst_n) begin
      check_outputs();
      if (cycle > 1 && gain_freeze != busy_previous) fail("gain_freeze does not follow busy");
    end
    busy_previous = acq.busy;
    fft_driver.step(ports_enabled && rst_n);
    corr_driver.step(ports_enabled && rst_n);
    drive_inputs();
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "FAIL watchdog");
  end

endmodule
