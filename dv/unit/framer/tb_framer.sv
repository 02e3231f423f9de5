module tb_framer;
  import ok_pkg::*;
  import tb_framer_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STALL_CYCLES = 17600;
  localparam int TAIL_STALL_CYCLES = 2400;
  localparam int FAR_SAMPLES = 4070;

  typedef enum int {
    OVERRUN_NONE,
    OVERRUN_MID,
    OVERRUN_START,
    FAULT_SEARCH,
    FAULT_FINE
  } overrun_e;

  typedef struct {
    int log2n;
    int guard;
    int repeat_len;
    int backoff;
    int nsym;
    bit two_ant;
    bit freq_loop;
    bit time_loop;
    bit accept;
    bit timeout;
    int offset;
    int fall_dwell;
    overrun_e overrun;
    int overrun_symbol;
    real residual;
    bit detect_now;
    int sync_len;
    int sync_period;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  ok_cfg_if cfg ();
  ok_acq_if acq ();
  ok_phase_if coarse ();
  ok_phase_if loop_update ();
  ok_ring_rd_if fft_ring ();
  ok_ring_rd_if corr_ring ();
  ok_corr_if corr ();
  ok_timing_if timing ();
  ok_tap_if #(.WIDTH(DERO_W)) cir ();
  ok_job_if job ();
  ok_fine_if fine ();
  ok_status_if status ();

  ok_framer dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg.reader),
      .acq(acq.framer),
      .coarse(coarse.sink),
      .loop_update(loop_update.sink),
      .fft_ring(fft_ring.reader),
      .corr_ring(corr_ring.reader),
      .corr(corr.source),
      .timing(timing.sink),
      .cir(cir.sink),
      .job(job.source),
      .fine(fine.source),
      .status(status.framer)
  );

  // sample stream at the highest input rate
  index_t written;
  index_t written_before;
  int gap_percent;
  int head_pause = 0;
  int granule = 1;
  int cycles = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    written_before <= written;
    // the ring publishes samples one at a time or in words of four
    if (cycles % (CYCLES_PER_SAMPLE * granule) == 0) begin
      written <= written + index_t'(granule);
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  logic   fault_enable = 1'b0;
  index_t fault_index;

  tb_framer_ring #(
      .LATENCY(6)
  ) u_fft_ring (
      .clk(clk),
      .rst_n(rst_n),
      .written(written),
      .gap_percent(gap_percent),
      .first_pause(head_pause),
      .fault_enable(1'b0),
      .fault_index('0),
      .ring(fft_ring.ring)
  );

  tb_framer_ring #(
      .LATENCY(7)
  ) u_corr_ring (
      .clk(clk),
      .rst_n(rst_n),
      .written(written),
      .gap_percent(gap_percent),
      .first_pause(0),
      .fault_enable(fault_enable),
      .fault_index(fault_index),
      .ring(corr_ring.ring)
  );

  task automatic fail(string message);
    $display("FAIL %s", message);
    errors++;
    if (errors > 20) $fatal(1);
  endtask

  // burst under acquisition, which can run ahead of the burst whose jobs are checked
  burst_t acq_b;
  int acq_n;
  burst_id_t acq_id = 8'd3;
  logic acq_bank;
  logic [31:0] acq_coarse;
  index_t acq_search_start;
  index_t acq_first_path;
  logic acq_open = 1'b0;
  logic acq_search_seen;
  logic tail_stall = 1'b0;
  int tail_stall_cycles;
  burst_id_t held_burst;
  logic expect_held = 1'b0;

  // burst whose jobs are checked, and its model state
  burst_t b;
  burst_id_t burst_id = 8'd3;
  logic bank = 1'b0;
  logic [31:0] coarse_word;
  index_t search_start;
  index_t first_path;
  int n;
  logic burst_open = 1'b0;
  logic fine_seen;
  logic signed [31:0] fine_word;
  logic [31:0] anchor_phase;
  index_t anchor_index;
  logic [31:0] anchor_freq;
  index_t data_window;
  int slip_total;
  int sync_total;
  int next_job;
  int jobs_done;
  int expected_symbol;
  logic marker_seen;
  int rearms;
  int rejects;
  int overruns;
  int fine_pulses;
  int timing_pulses;
  end_kind_e expected_end;
  logic [31:0] update_step[int];
  int update_slip[int];
  int update_release[int];

  // FFT side: a reorder bank is granted after a random wait, then the job runs unstalled
  logic in_job;
  logic waiting;
  int grant_wait;
  int grant_count;
  int overwritten_before = 0;
  int bubble_percent;
  logic delayed_start;
  logic bubble_ready;
  logic stall_next;
  int stall_length;
  logic grant_at_once = 1'b0;
  int prev_log2n = -1;
  int bubbles_since_job = 0;

  always_comb begin
    if (in_job) begin
      job.ready = 1'b1;
    end else if (job.valid && !job.bubble && !job.marker) begin
      job.ready = grant_at_once || (waiting && grant_count >= grant_wait);
    end else begin
      job.ready = bubble_ready;
    end
  end

  always_ff @(posedge clk) begin
    bubble_ready <= ($urandom % 100) < bubble_percent;
    if (!rst_n) begin
      in_job <= 1'b0;
      waiting <= 1'b0;
      grant_count <= 0;
      grant_wait <= 0;
    end else begin
      if (job.valid && !job.bubble && !job.marker && !in_job) begin
        if (!waiting) begin
          waiting <= 1'b1;
          grant_count <= 0;
          grant_wait <= stall_next ? stall_length : int'($urandom % 24);
        end else begin
          grant_count <= grant_count + 1;
        end
      end
      if (job.valid && job.ready && !job.bubble && !job.marker) begin
        if (job.first) begin
          in_job  <= !job.last;
          waiting <= 1'b0;
        end
        if (job.last) begin
          in_job <= 1'b0;
        end
      end
    end
  end

  // expected window of the next FFT job
  function automatic index_t window_of(int job_number);
    if (job_number == 0) return first_path - index_t'(b.backoff);
    if (job_number == 1) return first_path + index_t'(n) - index_t'(b.backoff);
    return data_window;
  endfunction

  // job monitor
  int beat;
  index_t job_window;
  logic job_poisoned;
  logic job_overwritten;
  logic job_start_unsafe;
  logic [31:0] job_phase;
  logic [31:0] job_freq;
  int job_reads;

  always @(posedge clk) begin
    if (rst_n && job.valid && job.ready) begin
      if (job.bubble) begin
        if (in_job) fail($sformatf("bubble inside job %0d after beat %0d", next_job, beat));
        bubbles_since_job++;
      end else if (job.marker) begin
        if (in_job) fail("end marker inside a job");
        if (!burst_open) fail("end marker outside a burst");
        if (job.header.job_type != JOB_END || job.header.end_kind != expected_end ||
            job.header.burst_id != burst_id) begin
          fail($sformatf(
               "marker type %0d kind %0d, expected kind %0d",
               job.header.job_type,
               job.header.end_kind,
               expected_end
               ));
        end
        marker_seen = 1'b1;
      end else begin
        if (job.first) begin
          beat = 0;
          job_window = window_of(next_job);
          job_reads = b.two_ant ? 2 * n : n;
          job_start_unsafe =
              $signed(u_fft_ring.request_written - job_window) + ((job_reads + 64) / 4) > RING_SPAN;
          if (u_fft_ring.request_start != job_window) fail("head request not at the window start");
          if ($test$plusargs("trace")) begin
            $display(
                "job %0d first beat at cycle %0d: window %0d written at head %0d now %0d unsafe %0d",
                next_job, cycles, job_window, u_fft_ring.request_written, written,
                job_start_unsafe);
          end
          if (prev_log2n >= 0 && prev_log2n != b.log2n &&
              bubbles_since_job < (1 << prev_log2n) + 64) begin
            fail($sformatf(
                 "only %0d bubbles before a size change from %0d", bubbles_since_job, prev_log2n));
          end
          job_phase = phase_at(anchor_index, anchor_phase, anchor_freq, job_window);
          job_freq  = anchor_freq;
          if (next_job == 1 && !fine_seen) fail("copy 2 started before the fine estimate");
        end
        if (!burst_open) fail("job outside a burst");
        begin
          int antenna;
          int position;
          index_t index;
          logic [31:0] phase;
          dero_t expected;
          antenna = beat / n;
          position = beat % n;
          index = job_window + index_t'(position);
          if (job.index != index || job.antenna != 1'(antenna)) begin
            fail($sformatf(
                 "job %0d beat %0d index %0d antenna %0d, expected %0d %0d",
                 next_job,
                 beat,
                 job.index,
                 job.antenna,
                 index,
                 antenna
                 ));
          end
          phase = job_phase + job_freq * 32'(position);
          expected = derotate(stream_sample(index, antenna), phase);
          if (!job.header.poison && job.sample != expected) begin
            fail($sformatf(
                 "job %0d beat %0d sample %0d %0d, expected %0d %0d",
                 next_job,
                 beat,
                 job.sample.re,
                 job.sample.im,
                 expected.re,
                 expected.im
                 ));
          end
          if (job_start_unsafe && !job.header.poison) begin
            fail($sformatf(
                 "job %0d beat %0d not poisoned after a failed start check", next_job, beat));
          end
          if (job.header.burst_id != burst_id || job.header.bank != bank ||
              job.header.log2n != LOG2N_W'(b.log2n) || job.header.two_ant != b.two_ant) begin
            fail("job header fields");
          end
          if (job.header.job_type != (next_job == 0 ? JOB_LTS1 : next_job == 1 ? JOB_LTS2 :
                                          JOB_DATA) ||
              job.header.symbol != NSYM_W'(next_job >= 2 ? next_job - 2 : 0) ||
              job.header.last != (next_job == b.nsym + 1)) begin
            fail($sformatf(
                 "job %0d header type %0d symbol %0d last %0d",
                 next_job,
                 job.header.job_type,
                 job.header.symbol,
                 job.header.last
                 ));
          end
          if (job.first != (beat == 0)) fail("first flag");
          if (job.last != (beat == (b.two_ant ? 2 * n : n) - 1)) fail("last flag");
          beat++;
        end
        if (job.last) begin
          job_overwritten = u_fft_ring.overwritten_reads != overwritten_before;
          overwritten_before = u_fft_ring.overwritten_reads;
          // a held burst waits for the FFT on its last two jobs
          stall_next = (b.overrun == OVERRUN_MID && next_job + 1 == b.overrun_symbol + 2) ||
              (tail_stall && burst_id == held_burst && next_job + 1 >= b.nsym);
          stall_length = b.overrun == OVERRUN_MID && next_job + 1 == b.overrun_symbol + 2 ?
              STALL_CYCLES : tail_stall_cycles;
          if (job_overwritten && !job.header.poison) begin
            fail($sformatf("job %0d read overwritten samples and left clean", next_job));
          end
          if (job.header.poison && !job_overwritten && !job_start_unsafe) begin
            fail($sformatf("job %0d poisoned without an overrun", next_job));
          end
          if (job.header.poison != ((b.overrun == OVERRUN_MID || b.overrun == OVERRUN_START) &&
                                    next_job == b.overrun_symbol + 2))
          begin
            fail($sformatf("job %0d poison %0d not as planned", next_job, job.header.poison));
          end
          prev_log2n = b.log2n;
          bubbles_since_job = 0;
          job_done(next_job, job.header.poison);
          next_job++;
          jobs_done = next_job;
        end
      end
    end
  end

  // model of the anchor, advanced as jobs complete
  task automatic job_done(int job_number, logic poisoned);
    if (poisoned) return;
    if (job_number >= 2) begin
      int symbol;
      symbol = job_number - 2;
      data_window = data_window + index_t'(n + b.guard);
      // a sync word follows every K-th data symbol
      if (b.sync_len != 0 && b.sync_period != 0 && (symbol + 1) % b.sync_period == 0) begin
        data_window = data_window + index_t'(b.sync_len);
        sync_total += b.sync_len;
      end
      if ((b.freq_loop || b.time_loop) && symbol + 1 <= b.nsym - 1) begin
        fork
          send_update(symbol);
        join_none
      end
      // the update of symbol m - 2 applies at data symbol m
      if ((b.freq_loop || b.time_loop) && symbol + 1 >= 2 && symbol + 1 < b.nsym) begin
        wait_for_update(symbol + 1);
      end
    end else if (job_number == 1) begin
      logic [31:0] reference;
      reference = phase_at(search_start, 32'd0, coarse_word, first_path);
      data_window = first_path + index_t'(2 * n + b.guard - b.backoff);
      anchor_phase = phase_at(first_path, reference, coarse_word + fine_word, data_window);
      anchor_index = data_window;
      anchor_freq = coarse_word + fine_word;
    end
  endtask

  // the model takes the update as soon as it is sent, since the job waits for it
  task automatic wait_for_update(int symbol);
    int m;
    m = symbol - 2;
    if (!update_slip.exists(m)) begin
      fail($sformatf("no update recorded for symbol %0d", m));
      return;
    end
    if (b.time_loop) begin
      data_window = data_window + index_t'(update_slip[m]);
      slip_total += update_slip[m];
    end
    anchor_phase = phase_at(anchor_index, anchor_phase, anchor_freq, data_window);
    anchor_index = data_window;
    if (b.freq_loop) anchor_freq = anchor_freq + update_step[m];
  endtask

  // pilot-loop updates, one per data symbol
  task automatic send_update(int symbol);
    int wait_cycles;
    wait_cycles = 20 + int'($urandom % 60);
    update_step[symbol] = 32'($signed(int'($urandom % 4001) - 2000));
    update_slip[symbol] = int'($urandom % 3) - 1;
    if (b.overrun == OVERRUN_START && symbol + 2 == b.overrun_symbol) begin
      // hold the update until the window of symbol + 2 is nearly out of the ring
      index_t target;
      target = data_window + index_t'(n + b.guard) + index_t'(b.time_loop ? update_slip[symbol] : 0);
      while ($signed(written - target) < FAR_SAMPLES) @(posedge clk);
      wait_cycles = 0;
    end
    repeat (wait_cycles) @(posedge clk);
    loop_update.valid <= 1'b1;
    loop_update.burst_id <= burst_id;
    loop_update.symbol <= NSYM_W'(symbol);
    loop_update.freq <= update_step[symbol];
    loop_update.slip <= 2'(update_slip[symbol]);
    @(posedge clk);
    loop_update.valid <= 1'b0;
  endtask

  // search job monitor and timing responder
  int search_beat;

  always @(posedge clk) begin
    if (rst_n && corr.valid) begin
      index_t index;
      logic [31:0] phase;
      if (corr.first) search_beat = 0;
      index = acq_search_start + index_t'(search_beat);
      if (!acq_open || acq_search_seen) fail("search job outside its place");
      if (corr.index != index || corr.first != (search_beat == 0) ||
          corr.last != (search_beat == acq_n + 62)) begin
        fail($sformatf("search beat %0d index %0d, expected %0d", search_beat, corr.index, index));
      end
      if (corr.header.job_type != JOB_LTS_SEARCH || corr.header.burst_id != acq_id ||
          corr.header.log2n != LOG2N_W'(acq_b.log2n)) begin
        fail("search header");
      end
      // poison from the faulty read to the end of the search
      if (corr.poison != (acq_b.overrun == FAULT_SEARCH && $signed(
              index - fault_index
          ) >= 0) || corr.header.poison != corr.poison) begin
        fail($sformatf("search beat %0d poison %0d", search_beat, corr.poison));
      end
      phase = phase_at(acq_search_start, 32'd0, acq_coarse, index);
      for (int a = 0; a < NANT && !corr.poison; a++) begin
        dero_t expected;
        expected = (a == 0 || acq_b.two_ant) ? derotate(stream_sample(index, a), phase) : '0;
        if (corr.sample[a] != expected) begin
          fail($sformatf(
               "search beat %0d antenna %0d sample %0d %0d, expected %0d %0d",
               search_beat,
               a,
               corr.sample[a].re,
               corr.sample[a].im,
               expected.re,
               expected.im
               ));
        end
      end
      search_beat++;
      if (corr.last) begin
        acq_search_seen = 1'b1;
        fork
          respond_timing();
        join_none
      end
    end
  end

  task automatic respond_timing();
    repeat (20 + $urandom % 40) @(posedge clk);
    timing.lts_valid <= 1'b1;
    timing.burst_id <= acq_id;
    timing.accept <= acq_b.accept;
    timing.first_path <= acq_first_path;
    timing.peak_index <= acq_first_path;
    timing.peak_magnitude <= 32'd1000;
    @(posedge clk);
    timing.lts_valid <= 1'b0;
  endtask

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // fine estimate against a double-precision model of the lag-N angle
  always @(posedge clk) begin
    if (rst_n && fine.valid) begin
      real z_re;
      real z_im;
      real angle;
      real residual;
      real expected;
      real tolerance;
      longint rho;
      z_re = 0.0;
      z_im = 0.0;
      for (int a = 0; a < (b.two_ant ? 2 : 1); a++) begin
        for (int k = 0; k < n; k++) begin
          sample_t late;
          sample_t early;
          late  = stream_sample(first_path + index_t'(n + k), a);
          early = stream_sample(first_path + index_t'(k), a);
          z_re += real'(late.re) * early.re + real'(late.im) * early.im;
          z_im += real'(late.im) * early.re - real'(late.re) * early.im;
        end
      end
      angle = $atan2(z_im, z_re) / (2.0 * PI);
      rho = longint'($rtoi($floor(angle * 4294967296.0 + 0.5))) -
          longint'($signed(coarse_word)) * n;
      rho = rho % 64'sd4294967296;
      if (rho >= 64'sd2147483648) rho -= 64'sd4294967296;
      if (rho < -64'sd2147483648) rho += 64'sd4294967296;
      expected  = real'(rho) / n;
      residual  = b.residual * 4294967296.0;
      tolerance = 4.0 * 65536.0 / n + 4.0;
      fine_word = fine_model(first_path, n, b.log2n, b.two_ant, coarse_word);
      if (fine.freq != fine_word) begin
        fail($sformatf(
             "fine frequency %0d, bit-exact model %0d", $signed(fine.freq), $signed(fine_word)));
      end
      fine_seen = 1'b1;
      fine_pulses++;
      if (fine.burst_id != burst_id) fail("fine burst id");
      if (magnitude(real'($signed(fine.freq)) - expected) > tolerance) begin
        fail($sformatf("fine frequency %0d, model %0f", $signed(fine.freq), expected));
      end
      if (magnitude(real'($signed(fine.freq)) - residual) > 0.02 * 4294967296.0 / n) begin
        fail($sformatf(
             "fine frequency %0d far from the true residual %0f", $signed(fine.freq), residual));
      end
      if (fine.copy_phase != 32'(fine.freq) << b.log2n) fail("copy phase is not ff * N");
      if (!status.fine_valid || status.fine_freq != fine.freq) fail("fine status");
      $display("fine frequency %0d, bit-exact model %0d, float model %0.1f, true residual %0.1f",
               $signed(fine.freq), $signed(fine_word), expected, residual);
    end
  end

  // status and re-arm
  index_t plan_end;

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq.rearm) begin
        rearms++;
        if (!burst_open) fail("re-arm outside a burst");
        if (expected_end == END_DONE && $signed(
                written_before - plan_end - index_t'(slip_total + sync_total)
            ) < 0) begin
          fail($sformatf("re-arm before the plan end %0d (written %0d)", plan_end, written_before));
        end
        // an aborted burst can have been re-armed at its plan end before the abort
        if (expected_end != END_DONE && !marker_seen && (expected_end == END_REJECT ||
            !fine_seen || $signed(
                written_before - plan_end - index_t'(slip_total + sync_total)
            ) < 0)) begin
          fail("re-arm before the end marker");
        end
        if (expect_held) begin
          if (next_job > b.nsym + 1 || (next_job == b.nsym + 1 && in_job)) begin
            fail("re-arm waited for the last job");
          end
          if ($signed(written_before - plan_end - index_t'(slip_total + sync_total)) > 2) begin
            fail($sformatf("re-arm late: plan end %0d, written %0d", plan_end, written_before));
          end
        end
        // the last job is issued within a few jobs' time of its window
        if (expected_end == END_DONE && bubble_percent >= 85 && !delayed_start && $signed(
                written_before - plan_end - index_t'(slip_total + sync_total)
            ) > n + 64) begin
          fail($sformatf("re-arm late: plan end %0d, written %0d", plan_end, written_before));
        end
      end
      if (status.reject) rejects++;
      if (status.overrun) overruns++;
      if (status.timing_valid) begin
        timing_pulses++;
        if (status.first_path != first_path) fail("status first path");
      end
    end
  end

  // one burst from detection to re-arm
  task automatic run_burst(burst_t setting);
    index_t detect_index;
    index_t fall_index;
    int start_cycle;
    logic overlap;

    // acquisition side, possibly while the previous burst still has jobs to run
    overlap = burst_open;
    acq_b = setting;
    acq_n = 1 << acq_b.log2n;
    acq_id = acq_id + 8'd1;
    acq_bank = overlap ? !bank : 1'($urandom % 2);
    cfg.mode[acq_bank].log2n = LOG2N_W'(acq_b.log2n);
    cfg.mode[acq_bank].two_ant = acq_b.two_ant;
    cfg.mode[acq_bank].guard = GUARD_W'(acq_b.guard);
    cfg.mode[acq_bank].repeat_len = REPEAT_W'(acq_b.repeat_len);
    cfg.mode[acq_bank].backoff = GUARD_W'(acq_b.backoff);
    cfg.mode[acq_bank].nsym = NSYM_W'(acq_b.nsym);
    cfg.mode[acq_bank].fall_dwell = 10'(acq_b.fall_dwell);
    cfg.mode[acq_bank].freq_loop_en = acq_b.freq_loop;
    cfg.mode[acq_bank].time_loop_en = acq_b.time_loop;
    cfg.mode[acq_bank].sync_len = SYNC_LEN_W'(acq_b.sync_len);
    cfg.mode[acq_bank].sync_period = SYNC_PERIOD_W'(acq_b.sync_period);
    if (!overlap) cfg.mode[!acq_bank] = '1;

    // the stream carries the long training from S1 on
    acq_first_path = written + index_t'(acq_b.guard + 8 * acq_b.repeat_len + 40);
    for (int k = 0; k < acq_n; k++) lts_code[k] = 2'($urandom);
    lts_start = acq_first_path;
    lts_length = acq_n;
    lts_guard = acq_b.guard;
    antenna_phase[0] = ($urandom % 1000) / 1000.0 * 2.0 * PI;
    antenna_phase[1] = ($urandom % 1000) / 1000.0 * 2.0 * PI;
    acq_coarse = $urandom;
    true_freq = real'($signed(acq_coarse)) / 4294967296.0 + acq_b.residual;
    acq_search_start = acq_first_path - index_t'(acq_b.offset);
    fall_index = acq_search_start + index_t'(acq_b.repeat_len + acq_b.fall_dwell);
    detect_index = acq_first_path - index_t'(acq_b.guard + 6 * acq_b.repeat_len);
    fault_enable = acq_b.overrun == FAULT_SEARCH || acq_b.overrun == FAULT_FINE;
    fault_index = acq_b.overrun == FAULT_SEARCH ?
        acq_search_start + index_t'(acq_b.offset + 7) : acq_first_path + index_t'(acq_n + 60);
    acq_open = 1'b1;
    acq_search_seen = 1'b0;

    if (!acq_b.detect_now) begin
      while ($signed(written - detect_index) < 0) @(posedge clk);
    end
    acq.detect <= 1'b1;
    acq.detect_index <= detect_index;
    acq.burst_id <= acq_id;
    acq.bank <= acq_bank;
    @(posedge clk);
    acq.detect <= 1'b0;
    if (overlap && expect_held) begin
      if (next_job > b.nsym + 1 || (next_job == b.nsym + 1 && in_job)) begin
        fail("last job of the previous burst not held");
      end
      expect_held = 1'b0;
    end

    if (acq_b.timeout) begin
      repeat (200) @(posedge clk);
      acq.timeout <= 1'b1;
      @(posedge clk);
      acq.timeout <= 1'b0;
    end else begin
      while ($signed(written - fall_index) < 0) @(posedge clk);
      acq.fall <= 1'b1;
      acq.fall_index <= fall_index;
      @(posedge clk);
      acq.fall <= 1'b0;
      repeat (30) @(posedge clk);
      coarse.valid <= 1'b1;
      coarse.burst_id <= acq_id;
      coarse.freq <= acq_coarse;
      @(posedge clk);
      coarse.valid <= 1'b0;
    end

    // job side, from the close of the previous burst
    wait (!burst_open);
    b = acq_b;
    n = acq_n;
    burst_id = acq_id;
    bank = acq_bank;
    first_path = acq_first_path;
    search_start = acq_search_start;
    coarse_word = acq_coarse;
    burst_open = 1'b1;
    fine_seen = 1'b0;
    marker_seen = 1'b0;
    next_job = 0;
    jobs_done = 0;
    slip_total = 0;
    sync_total = 0;
    rearms = 0;
    rejects = 0;
    overruns = 0;
    fine_pulses = 0;
    timing_pulses = 0;
    update_step.delete();
    update_slip.delete();
    anchor_index = search_start;
    anchor_phase = '0;
    anchor_freq = coarse_word;
    stall_next = 1'b0;
    delayed_start = overlap || (prev_log2n >= 0 && prev_log2n != b.log2n);
    expected_end = (b.timeout || !b.accept) ? END_REJECT :
        b.overrun != OVERRUN_NONE ? END_ABORT : END_DONE;
    plan_end = first_path + index_t'(2 * n + b.nsym * (n + b.guard));

    start_cycle = cycles;
    fork
      begin
        wait (marker_seen && rearms > 0);
      end
      begin
        repeat (300000) @(posedge clk);
        $display("FAIL burst %0d never ended (jobs %0d)", burst_id, jobs_done);
        $fatal(1);
      end
    join_any
    disable fork;
    stall_next = 1'b0;

    // every planned job, marker and pulse exactly once
    if (expected_end == END_DONE && jobs_done != b.nsym + 2) begin
      fail($sformatf("%0d jobs, expected %0d", jobs_done, b.nsym + 2));
    end
    if (expected_end == END_ABORT && jobs_done != (b.overrun == FAULT_SEARCH ? 0 :
                                                   b.overrun == FAULT_FINE ? 1 :
                                                   b.overrun_symbol + 3)) begin
      fail($sformatf("%0d jobs before the abort", jobs_done));
    end
    if (expected_end == END_REJECT && jobs_done != 0) fail("jobs sent for a rejected burst");
    if (rearms != 1) fail($sformatf("%0d re-arms", rearms));
    if (rejects != (expected_end == END_REJECT)) fail("reject status");
    if (overruns != (expected_end == END_ABORT)) fail("overrun status");
    if (fine_pulses != (expected_end == END_REJECT || fault_enable ? 0 : 1)) fail("fine pulses");
    if (timing_pulses != (expected_end == END_REJECT || b.overrun == FAULT_SEARCH ? 0 : 1)) begin
      fail("timing status pulses");
    end
    fault_enable = 1'b0;
    if (u_fft_ring.early_reads + u_corr_ring.early_reads != 0) fail("reads ahead of the stream");
    $display("burst %0d: end %0d, %0d jobs, %0d cycles", burst_id, expected_end, jobs_done,
             cycles - start_cycle);
    if (overlap) $display("burst %0d was acquired during the previous burst", burst_id);
    burst_open = 1'b0;
  endtask

  function automatic burst_t basic(int log2n);
    burst_t setting;
    setting.log2n = log2n;
    setting.guard = (1 << log2n) / 4;
    setting.repeat_len = 16;
    setting.backoff = setting.guard / 2;
    setting.nsym = 6;
    setting.two_ant = 1'b1;
    setting.freq_loop = 1'b0;
    setting.time_loop = 1'b0;
    setting.accept = 1'b1;
    setting.timeout = 1'b0;
    setting.offset = 20;
    setting.fall_dwell = 4;
    setting.overrun = OVERRUN_NONE;
    setting.overrun_symbol = 0;
    setting.residual = 0.13 / (1 << log2n);
    setting.detect_now = 1'b0;
    setting.sync_len = 0;
    setting.sync_period = 0;
    return setting;
  endfunction

  initial begin
    string scenario;
    int unsigned seed;
    burst_t setting;
    longint unsigned start_index;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "basic";
    if (!$value$plusargs("gaps=%d", gap_percent)) gap_percent = 0;
    if (!$value$plusargs("granule=%d", granule)) granule = 1;
    if (!$value$plusargs("bubble_ready=%d", bubble_percent)) bubble_percent = 85;
    if (!$value$plusargs("tail_stall=%d", tail_stall_cycles)) tail_stall_cycles = TAIL_STALL_CYCLES;
    if (!$value$plusargs("start=%d", start_index)) start_index = 1000;
    void'($urandom(seed));
    stream_seed = seed;
    written = index_t'(start_index);
    cfg.mode = '0;
    acq.detect = 1'b0;
    acq.fall = 1'b0;
    acq.timeout = 1'b0;
    acq.busy = 1'b0;
    coarse.valid = 1'b0;
    coarse.slip = '0;
    coarse.symbol = '0;
    loop_update.valid = 1'b0;
    timing.lts_valid = 1'b0;
    timing.sync_valid = 1'b0;
    cir.valid = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    case (scenario)
      "basic": begin
        run_burst(basic(6));
        setting = basic(6);
        setting.residual = -0.21 / 64;
        setting.offset = 63;
        run_burst(setting);
      end
      "wrap": begin
        // the long training straddles index 2^32
        run_burst(basic(6));
      end
      "one_antenna": begin
        setting = basic(7);
        setting.two_ant = 1'b0;
        setting.repeat_len = 64;
        setting.guard = 0;
        setting.backoff = 0;
        setting.offset = 0;
        run_burst(setting);
      end
      "loops": begin
        setting = basic(6);
        setting.freq_loop = 1'b1;
        setting.time_loop = 1'b1;
        setting.nsym = 10;
        run_burst(setting);
        setting.time_loop = 1'b0;
        run_burst(setting);
      end
      "reject": begin
        setting = basic(6);
        setting.accept = 1'b0;
        run_burst(setting);
        setting = basic(6);
        setting.timeout = 1'b1;
        run_burst(setting);
        run_burst(basic(6));
      end
      "overrun_mid": begin
        setting = basic(6);
        setting.overrun = OVERRUN_MID;
        setting.overrun_symbol = 2;
        run_burst(setting);
        run_burst(basic(6));
      end
      "overrun_start": begin
        setting = basic(6);
        setting.freq_loop = 1'b1;
        setting.overrun = OVERRUN_START;
        setting.overrun_symbol = 3;
        run_burst(setting);
        run_burst(basic(6));
      end
      "sizes": begin
        setting = basic(7);
        setting.repeat_len = 32;
        setting.nsym = 3;
        run_burst(setting);
        run_burst(basic(6));
        run_burst(basic(6));
        setting = basic(8);
        setting.nsym = 2;
        run_burst(setting);
      end
      "sync_spacing": begin
        setting = basic(6);
        setting.sync_len = 31;
        setting.sync_period = 2;
        setting.nsym = 7;
        run_burst(setting);
        setting.sync_len = 255;
        setting.sync_period = 1;
        setting.freq_loop = 1'b1;
        setting.time_loop = 1'b1;
        run_burst(setting);
        setting.sync_period = 0;
        run_burst(setting);
      end
      "faults": begin
        setting = basic(6);
        setting.overrun = FAULT_SEARCH;
        run_burst(setting);
        setting.overrun = FAULT_FINE;
        run_burst(setting);
        run_burst(basic(6));
      end
      "tail": begin
        // the next detection arrives while the last two jobs of a burst wait for the FFT
        setting = basic(6);
        setting.nsym = 4;
        // with loops the last slip is applied after the re-arm
        setting.freq_loop = $test$plusargs("loops");
        setting.time_loop = $test$plusargs("loops");
        tail_stall = 1'b1;
        held_burst = acq_id + 8'd1;
        expect_held = 1'b1;
        fork
          run_burst(setting);
        join_none
        wait (burst_open && rearms > 0);
        run_burst(basic(6));
        run_burst(basic(6));
      end
      "tail_overrun": begin
        // the held last job is overwritten after the re-arm
        setting = basic(6);
        setting.nsym = 4;
        setting.overrun = OVERRUN_MID;
        setting.overrun_symbol = 3;
        tail_stall = 1'b1;
        held_burst = acq_id + 8'd1;
        expect_held = 1'b1;
        fork
          run_burst(setting);
        join_none
        wait (burst_open && rearms > 0);
        // the next burst lands late enough to stay in the ring behind the held job
        repeat (2000 * CYCLES_PER_SAMPLE) @(posedge clk);
        run_burst(basic(6));
        run_burst(basic(6));
      end
      "head_gap": begin
        // a free reorder bank takes the first beat at once while the ring pauses after it
        grant_at_once = 1'b1;
        head_pause = 4;
        run_burst(basic(6));
        run_burst(basic(6));
        setting = basic(7);
        setting.two_ant = 1'b0;
        setting.repeat_len = 32;
        setting.nsym = 3;
        run_burst(setting);
      end
      "large": begin
        setting = basic(11);
        setting.repeat_len = 64;
        setting.guard = 512;
        setting.backoff = 256;
        setting.nsym = 2;
        setting.offset = 1500;
        setting.residual = 0.31 / 2048;
        run_burst(setting);
        run_burst(basic(6));
      end
      "reset": begin
        setting = basic(6);
        setting.nsym = 12;
        fork
          run_burst(setting);
        join_none
        while (jobs_done < 5 || !in_job) @(posedge clk);
        disable fork;
        rst_n <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        if (job.valid || corr.valid || acq.rearm || fine.valid || status.fine_valid ||
            status.reject || status.overrun || status.timing_valid) begin
          fail("outputs active during reset");
        end
        rst_n <= 1'b1;
        burst_open = 1'b0;
        prev_log2n = -1;
        bubbles_since_job = 0;
        overwritten_before = u_fft_ring.overwritten_reads;
        // detection in the first cycle after reset
        setting = basic(6);
        setting.detect_now = 1'b1;
        run_burst(setting);
        run_burst(basic(6));
      end
      default: begin
        $display("FAIL unknown scenario %s", scenario);
        $fatal(1);
      end
    endcase

    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("PASS scenario %s", scenario);
    $finish;
  end

endmodule
