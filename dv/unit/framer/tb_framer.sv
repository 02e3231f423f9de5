module tb_framer;
  import ok_pkg::*;
  import tb_framer_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int STALL_CYCLES = 17600;
  localparam int TAIL_STALL_CYCLES = 2400;
  localparam int FAR_SAMPLES = 4070;
  localparam int LATENCY_LIMIT = 22;
  localparam int REJECT_MARKER_CYCLES = 40;
  localparam int FINE_WAIT_LIMIT = 64;
  localparam int COARSE_WAIT_CYCLES = 1024;

  typedef enum int {
    OVERRUN_NONE,
    OVERRUN_MID,
    OVERRUN_START,
    FAULT_SEARCH,
    FAULT_FINE,
    FAULT_SYNC,
    FAULT_DATA
  } overrun_e;

  // coarse rejection pulses of the coarse unit
  typedef enum int {
    REJECT_NONE,
    REJECT_MATCH,
    REJECT_STALE,
    REJECT_AT_FALL,
    REJECT_AT_TIMEOUT
  } coarse_reject_e;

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
    int refresh_period;
    int miss_word;
    int word_offset;
    int cir_delay;
    int refresh_stall;
    bit no_coarse;
    coarse_reject_e coarse_reject;
    int coarse_delay;
    bit fraction;
  } burst_t;

  localparam int SYNC_LEAD = 16;
  localparam int MAX_WORDS = 64;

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
      .status(status.framer)
  );

  // sample stream at the highest input rate
  index_t written;
  index_t written_before;
  int gap_percent;
  int head_pause = 0;
  int granule = 1;
  int sample_period = CYCLES_PER_SAMPLE;
  int cycles = 0;
  int errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    written_before <= written;
    // the ring publishes samples one at a time or in words of four
    if (cycles % (sample_period * granule) == 0) begin
      written <= written + index_t'(granule);
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  logic   fault_enable = 1'b0;
  index_t fault_index;
  logic   data_fault_enable = 1'b0;
  index_t data_fault_index;

  tb_framer_ring #(
      .LATENCY(6)
  ) u_fft_ring (
      .clk(clk),
      .rst_n(rst_n),
      .written(written),
      .gap_percent(gap_percent),
      .first_pause(head_pause),
      .fault_enable(data_fault_enable),
      .fault_index(data_fault_index),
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
  int taken_sign;
  int slips_dropped;
  int dropped_total = 0;
  int sync_total;
  int next_job;
  int jobs_done;
  int expected_symbol;
  logic marker_seen;
  int rearms;
  int queued_rearms = 0;
  int rejects;
  int overruns;
  int fine_pulses;
  int timing_pulses;
  end_kind_e expected_end;
  // sync words of the burst under test
  int words;
  int refreshes_expected;
  bit word_found[MAX_WORDS];
  int word_shift[MAX_WORDS];
  bit word_refresh[MAX_WORDS];
  bit shift_applied[MAX_WORDS];
  bit word_moved[MAX_WORDS];
  int word_reference[MAX_WORDS];
  index_t word_start[MAX_WORDS];
  logic [31:0] word_phase[MAX_WORDS];
  logic [31:0] word_freq[MAX_WORDS];
  bit sync_seen[MAX_WORDS];
  // sync jobs that became due while a later burst's search ran, and that ran inside its pass
  logic search_waiting = 1'b0;
  logic sync_after_search = 1'b0;
  bit due_in_search[MAX_WORDS];
  int sync_waited = 0;
  int sync_requests = 0;
  int sync_inside_pass = 0;
  // later searches that waited for the plan half's sync words, up to c0 + N/2 or to the last word
  logic words_left_at_ready = 1'b0;
  int pass_at_deadline = 0;
  int pass_after_words = 0;
  logic sync_open = 1'b0;
  int sync_jobs;
  logic timing_busy = 1'b0;
  // sync jobs sent whose result the fine timing unit has not yet given
  int results_owed = 0;
  int hold_word = -1;
  int hold_cycles = 0;
  // word reports as decided by the model and as seen on the status port
  bit expected_found[$];
  int expected_shift[$];
  bit reported_found[$];
  int reported_shift[$];
  dero_t cir_tap[MAX_WORDS][32][NANT];
  int pending_refresh = -1;
  int refreshes_seen;
  int sets_waiting = 0;
  int cir_tickets = 0;
  int cir_serving = 0;
  int clean_data_jobs;
  int marker_cycle;
  int fall_cycle;
  int reject_cycle;
  bit word_missing;
  bit coarse_rejection;
  logic burst_poisoned;
  int window_arrival[int];
  int slip_status_sum;
  index_t peak_sent;
  logic [31:0] peak_magnitude_sent;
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

  logic hold_grant = 1'b0;

  // one job of a burst held until the next burst's search has begun, released after the clock edge
  int search_hold_job = -1;
  burst_id_t search_hold_burst;
  logic search_hold;
  logic search_hold_released = 1'b0;

  always_comb begin
    search_hold = search_hold_job >= 0 && !search_hold_released && burst_id == search_hold_burst &&
        next_job == search_hold_job;
    if (in_job) begin
      job.ready = 1'b1;
    end else if (job.valid && !job.bubble && !job.marker) begin
      job.ready = !hold_grant && !search_hold && ((grant_at_once && !stall_next) ||
                                                  (waiting && grant_count >= grant_wait));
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
  int refresh_now = -1;
  int job_first_cycle;
  int last_beat_cycle = -1;
  logic window_ready_at_last = 1'b0;
  int idle_max = 0;
  int stretch_max = 0;
  int latency_max = 0;
  int latency_jobs = 0;
  int fine_wait_max = 0;
  int window_end_cycle = -1;
  int result_cycle = -1;
  logic measure_idle = 1'b0;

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
        if (job.header.symbol != NSYM_W'(clean_data_jobs)) begin
          fail($sformatf(
               "marker counts %0d clean data jobs, expected %0d", job.header.symbol, clean_data_jobs
               ));
        end
        if (pending_refresh >= 0 && expected_end == END_DONE) begin
          fail($sformatf("marker before the refresh of word %0d", pending_refresh));
        end
        if (results_owed != 0) begin
          fail($sformatf("marker while %0d sync result owed", results_owed));
        end
        marker_seen  = 1'b1;
        marker_cycle = cycles;
      end else begin
        if (job.first) begin
          beat = 0;
          refresh_now = pending_refresh;
          job_first_cycle = cycles;
          if (measure_idle && last_beat_cycle >= 0 && window_ready_at_last) begin
            if (cycles - last_beat_cycle - 1 > idle_max) idle_max = cycles - last_beat_cycle - 1;
            if (cycles - last_beat_cycle - 1 > 0) begin
              $display("%0d idle cycles before job %0d", cycles - last_beat_cycle - 1, next_job);
            end
          end
          if (refresh_now < 0) begin
            if (search_waiting && acq_id != burst_id && next_job >= 2 && sync_on() &&
                (next_job - 1) % b.sync_period == 0 && next_job - 2 < b.nsym - 1) begin
              int w;
              w = (next_job - 1) / b.sync_period - 1;
              due_in_search[w] = !sync_seen[w] &&
                  $signed(written - (word_start[w] + index_t'(b.sync_len + 63))) >= 0;
            end
            job_window = window_of(next_job);
            job_reads = b.two_ant ? 2 * n : n;
            job_start_unsafe = $signed(u_fft_ring.request_written - job_window) +
                ((job_reads + 64) / 4) > RING_SPAN;
            if (u_fft_ring.request_start != job_window && !(b.overrun == OVERRUN_MID &&
                                                            job_poison_expected(
                    next_job
                ))) begin
              fail("head request not at the window start");
            end
            if ($test$plusargs("trace")) begin
              $display(
                  "job %0d first beat at cycle %0d: window %0d written at head %0d now %0d unsafe %0d",
                  next_job, cycles, job_window, u_fft_ring.request_written, written,
                  job_start_unsafe);
            end
            job_phase = phase_at(anchor_index, anchor_phase, anchor_freq, job_window);
            job_freq  = anchor_freq;
            if (next_job == 0 && !fine_seen) fail("copy 1 started before the fine estimate");
            // cycles from the arrival of the window's last sample
            if (window_arrival.exists(next_job) && !delayed_start) begin
              latency_jobs++;
            end
          end else begin
            job_start_unsafe = 1'b0;
            if (job.header.job_type != JOB_SYNC_REFRESH ||
                job.header.symbol != NSYM_W'(refresh_now) || job.header.last) begin
              fail($sformatf(
                   "refresh of word %0d expected, type %0d symbol %0d",
                   refresh_now,
                   job.header.job_type,
                   job.header.symbol
                   ));
            end
          end
          if (prev_log2n >= 0 && prev_log2n != b.log2n &&
              bubbles_since_job < (1 << prev_log2n) + 64) begin
            fail($sformatf(
                 "only %0d bubbles before a size change from %0d", bubbles_since_job, prev_log2n));
          end
        end
        if (!burst_open) fail("job outside a burst");
        if (job.header.burst_id != burst_id || job.header.bank != bank ||
            job.header.log2n != LOG2N_W'(b.log2n) || job.header.two_ant != b.two_ant) begin
          fail("job header fields");
        end
        if (job.first != (beat == 0)) fail("first flag");
        if (job.last != (beat == (b.two_ant ? 2 * n : n) - 1)) fail("last flag");
        if (refresh_now >= 0) begin
          check_refresh_beat();
        end else begin
          check_window_beat();
        end
        beat++;
        if (job.last) begin
          if (measure_idle && cycles - job_first_cycle + 1 - beat > stretch_max) begin
            stretch_max = cycles - job_first_cycle + 1 - beat;
          end
          if (refresh_now < 0 && window_arrival.exists(
                  next_job
              ) && !delayed_start && cycles - window_arrival[next_job] > latency_max) begin
            latency_max = cycles - window_arrival[next_job];
          end
          last_beat_cycle = cycles;
          prev_log2n = b.log2n;
          bubbles_since_job = 0;
          if (refresh_now >= 0) begin
            refreshes_seen++;
            pending_refresh = -1;
            if (job.header.poison) burst_poisoned = 1'b1;
          end else begin
            finish_window_job();
          end
          window_ready_at_last = $signed(written - (window_of(next_job) + index_t'(n))) >= 0;
          stall_next = next_stall();
          stall_length = next_stall_length();
        end
      end
    end
  end

  function automatic bit job_poison_expected(int job_number);
    return (b.overrun == OVERRUN_MID || b.overrun == OVERRUN_START || b.overrun == FAULT_DATA) &&
        job_number == b.overrun_symbol + 2;
  endfunction

  function automatic bit next_stall();
    if (pending_refresh >= 0 && b.refresh_stall > 0) return 1'b1;
    if (b.overrun == OVERRUN_MID && next_job == b.overrun_symbol + 2) return 1'b1;
    return tail_stall && burst_id == held_burst && next_job >= b.nsym;
  endfunction

  function automatic int next_stall_length();
    if (pending_refresh >= 0 && b.refresh_stall > 0) return b.refresh_stall;
    if (b.overrun == OVERRUN_MID && next_job == b.overrun_symbol + 2) return STALL_CYCLES;
    return tail_stall_cycles;
  endfunction

  task automatic check_refresh_beat();
    int antenna;
    int position;
    int tap;
    dero_t expected;
    antenna = beat / n;
    position = beat % n;
    tap = (position - b.backoff + SYNC_PRE_TAPS + n) % n;
    expected = tap < 32 ? cir_tap[refresh_now][tap][antenna] : '0;
    if (job.index != index_t'(position) || job.antenna != 1'(antenna)) begin
      fail($sformatf("refresh beat %0d index %0d antenna %0d", beat, job.index, job.antenna));
    end
    if (!job.header.poison && job.sample != expected) begin
      fail($sformatf(
           "refresh of word %0d beat %0d sample %0d %0d, expected %0d %0d",
           refresh_now,
           beat,
           job.sample.re,
           job.sample.im,
           expected.re,
           expected.im
           ));
    end
    if (burst_poisoned && !job.header.poison) fail("refresh after a poisoned job left clean");
  endtask

  task automatic check_window_beat();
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
      fail($sformatf("job %0d beat %0d not poisoned after a failed start check", next_job, beat));
    end
    if (burst_poisoned && !job.header.poison) begin
      fail($sformatf("job %0d after a poisoned job left clean", next_job));
    end
    if (job.header.job_type != (next_job == 0 ? JOB_LTS1 : next_job == 1 ? JOB_LTS2 : JOB_DATA) ||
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
  endtask

  task automatic finish_window_job();
    job_overwritten = u_fft_ring.overwritten_reads != overwritten_before;
    overwritten_before = u_fft_ring.overwritten_reads;
    if (job_overwritten && !job.header.poison) begin
      fail($sformatf("job %0d read overwritten samples and left clean", next_job));
    end
    if (job.header.poison && !job_overwritten && !job_start_unsafe && !burst_poisoned) begin
      fail($sformatf("job %0d poisoned without an overrun", next_job));
    end
    if (!burst_poisoned && job.header.poison != job_poison_expected(next_job)) begin
      fail($sformatf("job %0d poison %0d not as planned", next_job, job.header.poison));
    end
    if (job.header.poison) begin
      burst_poisoned = 1'b1;
    end else if (next_job >= 2) begin
      clean_data_jobs++;
    end
    job_done(next_job, job.header.poison);
    next_job++;
    jobs_done = next_job;
  endtask

  // model of the anchor, advanced as jobs complete
  task automatic job_done(int job_number, logic poisoned);
    if (poisoned) return;
    if (job_number >= 2) begin
      int symbol;
      symbol = job_number - 2;
      data_window = data_window + index_t'(n + b.guard);
      // a sync word follows every K-th data symbol
      if (sync_on() && (symbol + 1) % b.sync_period == 0) begin
        data_window = data_window + index_t'(b.sync_len);
      end
      // the word whose slot is the next symbol gets its refresh now, and the words with no data
      // symbol at their slot are reported after the last one, in word order
      if (sync_on() && symbol + 1 < b.nsym) begin
        int w;
        w = slot_word(symbol + 1);
        if (w >= 0 && word_refresh[w]) pending_refresh = w;
      end
      if (sync_on() && symbol + 1 >= b.nsym) begin
        for (int w = 0; w < words; w++) begin
          if (!word_decided(w)) begin
            expected_found.push_back(word_found[w]);
            expected_shift.push_back(0);
          end
        end
      end
      if ((b.freq_loop || b.time_loop) && symbol + 1 <= b.nsym - 1) begin
        fork
          send_update(symbol);
        join_none
      end
      if (symbol + 1 < b.nsym) begin
        apply_corrections(symbol + 1);
        note_word(symbol + 1);
        if (b.overrun == FAULT_DATA && symbol + 1 == b.overrun_symbol) begin
          data_fault_index  = data_window + index_t'(2);
          data_fault_enable = 1'b1;
        end
      end
    end else if (job_number == 1) begin
      data_window = first_path + index_t'(2 * n + b.guard - b.backoff);
      if (b.nsym > 0) note_word(0);
    end
  endtask

  // the plan applies a word's shift as soon as the symbol after the word is issued, which can be
  // before the model applies it at that symbol's last beat
  function automatic int shifts_ahead();
    int total;
    total = 0;
    for (int w = 0; w < words; w++) begin
      if (word_found[w] && word_shift[w] != 0 && !shift_applied[w] && word_decided(w)) begin
        total += (word_shift[w] < 0 ? -word_shift[w] : word_shift[w]) + 4;
      end
    end
    // so can the slip of the next data symbol
    if (b.time_loop) total += 1;
    return total;
  endfunction

  function automatic bit sync_on();
    return b.sync_len != 0 && b.sync_period != 0;
  endfunction

  // J: the first data symbol m + j after the word's own m whose last sample comes after the
  // word's correlation, product, CIR set and refresh job
  function automatic int slot_of(burst_t setting);
    int size;
    int needed;
    size = 1 << setting.log2n;
    needed = 182 + (1024 / SYNC_LANES + 110) / 4 + setting.sync_len / 4 +
        (setting.two_ant ? 2 * size : size) / 4;
    for (int j = 2; j < 16; j++) begin
      if (j * (size + setting.guard) + (j - 1) / setting.sync_period * setting.sync_len >= needed) begin
        return j;
      end
    end
    return 16;
  endfunction

  function automatic bit word_decided(int w);
    return (w + 1) * b.sync_period - 1 + slot_of(b) <= b.nsym - 1;
  endfunction

  // the word decided at data symbol s, or -1
  function automatic int slot_word(int symbol);
    int after;
    after = symbol - slot_of(b) + 1;
    if (after < b.sync_period || after % b.sync_period != 0) return -1;
    return after / b.sync_period - 1 < words ? after / b.sync_period - 1 : -1;
  endfunction

  // the proposal's table at N = 64, G = 0, two antennas
  task automatic check_slot_table();
    burst_t setting;
    int periods[6] = '{1, 1, 4, 4, 64, 64};
    int lengths[6] = '{31, 255, 31, 255, 31, 255};
    int slots[6] = '{4, 2, 5, 5, 5, 6};
    setting = basic(6);
    setting.guard = 0;
    for (int row = 0; row < 6; row++) begin
      setting.sync_period = periods[row];
      setting.sync_len = lengths[row];
      if (slot_of(setting) != slots[row]) begin
        fail($sformatf(
             "J %0d for K = %0d, L = %0d, table %0d",
             slot_of(
                 setting
             ),
             periods[row],
             lengths[row],
             slots[row]
             ));
      end
    end
  endtask

  // a word after data symbol s reads from the anchor and window of s, and its result is taken
  // against the correction of that window
  task automatic note_word(int symbol);
    int w;
    if (!sync_on() || (symbol + 1) % b.sync_period != 0 || symbol >= b.nsym - 1) return;
    w = (symbol + 1) / b.sync_period - 1;
    word_reference[w] = slip_total + sync_total;
    word_start[w] = data_window + index_t'(b.backoff + n - SYNC_LEAD);
    word_phase[w] = phase_at(anchor_index, anchor_phase, anchor_freq, word_start[w]);
    word_freq[w] = anchor_freq;
    word_noted[w] = 1'b1;
    if (b.overrun == FAULT_SYNC && w == b.overrun_symbol) begin
      fault_index  = word_start[w] + index_t'(20);
      fault_enable = 1'b1;
    end
  endtask

  // words found and refreshed, by the rule of the specification
  task automatic plan_words();
    int found_count;
    int carried;
    int back;
    int established [MAX_WORDS];
    words = sync_on() && b.nsym > 0 ? (b.nsym - 1) / b.sync_period : 0;
    found_count = 0;
    refreshes_expected = 0;
    // with a word offset the signal moves by that many samples from word 1 on (by 1 or 2 at random
    // with a fraction of 1.5), and each word measures it against the correction its placement
    // carried, which only words ceil(J / K) or more before it have changed. The fine timing unit
    // reports a measured shift under two samples as none.
    back = (slot_of(b) + b.sync_period - 1) / b.sync_period;
    for (int w = 0; w < MAX_WORDS; w++) begin
      // a poisoned word is answered as not found and the burst goes on
      word_found[w] = w != b.miss_word && !(b.overrun == FAULT_SYNC && w == b.overrun_symbol);
      carried = w >= back ? established[w-back] : 0;
      if (b.fraction) begin
        word_shift[w] = (w >= 1 ? 1 + int'($urandom % 2) : 0) - carried;
        if (word_shift[w] > -2 && word_shift[w] < 2) word_shift[w] = 0;
      end else if (b.word_offset != 0) begin
        word_shift[w] = (w >= 1 ? b.word_offset : 0) - carried;
      end else begin
        word_shift[w] = int'($urandom % 5) - 2;
      end
      established[w] = w >= 1 ? established[w-1] : 0;
      if (word_found[w] && word_shift[w] != 0) established[w] = carried + word_shift[w];
      word_refresh[w] = 1'b0;
      shift_applied[w] = 1'b0;
      word_moved[w] = 1'b0;
      if (w < words && word_found[w]) begin
        found_count++;
        if (found_count > 1 && (found_count - 1) % (b.refresh_period == 0 ? 1 : b.refresh_period) == 0)
        begin
          word_refresh[w] = 1'b1;
          if (word_decided(w)) refreshes_expected++;
        end
      end
    end
  endtask

  // sync correlation jobs and the fine timing unit's answers. The beats are checked once the
  // model has placed the word, because a job can start before the FFT has taken the last beat of
  // the data job before it.
  int sync_beat;
  int sync_word_now;
  index_t sync_index[$];
  dero_t sync_sample[NANT][$];
  logic sync_poison[$];
  bit word_noted[MAX_WORDS];

  always @(posedge clk) begin
    if (rst_n && corr.valid && corr.header.job_type == JOB_SYNC_CORR) begin
      if (corr.first) begin
        sync_beat = 0;
        sync_word_now = int'(corr.header.symbol);
        if (sync_word_now >= words || sync_seen[sync_word_now]) begin
          fail($sformatf("unexpected sync job for word %0d", sync_word_now));
        end
        if (due_in_search[sync_word_now]) sync_waited++;
        sync_open = 1'b1;
        sync_index.delete();
        for (int a = 0; a < NANT; a++) sync_sample[a].delete();
        sync_poison.delete();
      end
      if (!sync_open) fail("sync beat outside a job");
      if (corr.first != (sync_beat == 0) || corr.last != (sync_beat == b.sync_len + 62)) begin
        fail($sformatf("sync beat %0d first %0d last %0d", sync_beat, corr.first, corr.last));
      end
      if (corr.header.burst_id != burst_id || corr.header.bank != bank ||
          corr.header.log2n != LOG2N_W'(b.log2n) || corr.header.two_ant != b.two_ant ||
          corr.header.poison != corr.poison) begin
        fail("sync header");
      end
      sync_index.push_back(corr.index);
      for (int a = 0; a < NANT; a++) sync_sample[a].push_back(corr.sample[a]);
      sync_poison.push_back(corr.poison);
      sync_beat++;
      if (corr.last) begin
        sync_open = 1'b0;
        sync_seen[sync_word_now] = 1'b1;
        sync_jobs++;
        results_owed++;
        fork
          check_sync_job(sync_word_now, sync_index, sync_sample[0], sync_sample[1], sync_poison);
        join_none
        // the timing unit answers a poisoned word too, as not found
        fork
          respond_sync(sync_word_now, burst_id, corr.poison || sync_poison.or() != 1'b0);
        join_none
      end
    end
  end

  task automatic check_sync_job(int w, index_t indices[$], dero_t samples0[$], dero_t samples1[$],
                                logic poisons[$]);
    int limit;
    limit = cycles + 20000;
    while (!word_noted[w] && cycles < limit) @(posedge clk);
    if (!word_noted[w]) begin
      fail($sformatf("sync job for word %0d never placed by the model", w));
      return;
    end
    for (int beat = 0; beat < indices.size(); beat++) begin
      index_t index;
      logic [31:0] phase;
      index = word_start[w] + index_t'(beat);
      if (indices[beat] != index) begin
        fail($sformatf("sync beat %0d index %0d, expected %0d", beat, indices[beat], index));
      end
      if (poisons[beat] != (fault_enable && b.overrun == FAULT_SYNC && w == b.overrun_symbol &&
                            $signed(
              index - fault_index
          ) >= 0)) begin
        fail($sformatf("sync beat %0d poison %0d", beat, poisons[beat]));
      end
      phase = word_phase[w] + word_freq[w] * 32'(beat);
      for (int a = 0; a < NANT && !poisons[beat]; a++) begin
        dero_t expected;
        dero_t seen;
        expected = (a == 0 || b.two_ant) ? derotate(stream_sample(index, a), phase) : '0;
        seen = a == 0 ? samples0[beat] : samples1[beat];
        if (seen != expected) begin
          fail($sformatf(
               "sync word %0d beat %0d antenna %0d sample %0d %0d, expected %0d %0d",
               w,
               beat,
               a,
               seen.re,
               seen.im,
               expected.re,
               expected.im
               ));
        end
      end
    end
  endtask

  task automatic respond_sync(int w, burst_id_t id, bit poisoned);
    int ticket;
    bit refresh;
    refresh = word_refresh[w] && !poisoned;
    repeat (20 + $urandom % 100) @(posedge clk);
    if (w == hold_word) repeat (hold_cycles) @(posedge clk);
    while (timing_busy) @(posedge clk);
    timing_busy = 1'b1;
    timing.sync_valid <= 1'b1;
    timing.burst_id   <= id;
    timing.sync_word  <= NSYM_W'(w);
    timing.sync_found <= word_found[w] && !poisoned;
    timing.sync_shift <= poisoned ? '0 : 8'(word_shift[w]);
    @(posedge clk);
    timing.sync_valid <= 1'b0;
    results_owed--;
    if (refresh) begin
      ticket = cir_tickets;
      cir_tickets++;
      sets_waiting++;
    end
    timing_busy = 1'b0;
    if (refresh) begin
      send_cir(w, id, ticket);
    end
  endtask

  // the channel estimator's CIR change, with a stray set of another burst first. Sets leave one at
  // a time in word order, as from the channel estimator.
  task automatic send_cir(int w, burst_id_t id, int ticket);
    repeat (b.cir_delay + $urandom % 100) @(posedge clk);
    while (cir_serving != ticket) @(posedge clk);
    if (w == 0 || $urandom % 3 == 0) send_set(w, id + 8'd77, 1'b0);
    send_set(w, id, 1'b1);
    cir_serving++;
    sets_waiting--;
  endtask

  task automatic send_set(int w, burst_id_t id, bit keep);
    for (int t = 0; t < 32; t++) begin
      cir.valid <= 1'b1;
      cir.header <= '0;
      cir.header.burst_id <= id;
      cir.header.symbol <= NSYM_W'(w);
      cir.header.job_type <= JOB_SYNC_REFRESH;
      cir.tap <= 5'(t);
      cir.last <= t == 31;
      for (int a = 0; a < NANT; a++) begin
        dero_t value;
        value.re = DERO_W'(int'($urandom % 8001) - 4000);
        value.im = DERO_W'(int'($urandom % 8001) - 4000);
        cir.value[a][0] <= value.re;
        cir.value[a][1] <= value.im;
        if (keep) cir_tap[w][t][a] = value;
      end
      @(negedge clk);
      while (!cir.ready) @(negedge clk);
      @(posedge clk);
    end
    cir.valid <= 1'b0;
    cir.last  <= 1'b0;
  endtask

  // every CIR set is taken, so the channel estimator is never left stalled
  task automatic check_sets_taken(burst_id_t id);
    int limit;
    limit = cycles + b.cir_delay + 6000;
    while (sets_waiting != 0 && cycles < limit) @(posedge clk);
    if (sets_waiting != 0)
      fail($sformatf("%0d CIR sets still waiting after burst %0d", sets_waiting, id));
  endtask

  // corrections of data symbol s: the loop update of s - 2 and the word decided at s. A found word
  // sets the correction it measured against its placement and replaces the slip, unless the timing
  // loop is on and the two lie within one sample. The model takes the update as soon as it is sent,
  // since the job waits for it.
  task automatic apply_corrections(int symbol);
    int m;
    int w;
    int slip;
    int correction;
    int planned;
    int target;
    bit take;
    bit loops;
    m = symbol - 2;
    loops = b.freq_loop || b.time_loop;
    slip = 0;
    if (loops && symbol >= 2) begin
      if (!update_slip.exists(m)) begin
        fail($sformatf("no update recorded for symbol %0d", m));
        return;
      end
      if (b.time_loop) slip = update_slip[m];
    end
    // a slip in the direction of the word taken at the symbol before is dropped
    if (taken_sign * slip > 0) begin
      slip = 0;
      slips_dropped++;
    end
    w = sync_on() ? slot_word(symbol) : -1;
    correction = slip_total + sync_total;
    planned = correction + slip;
    target = w >= 0 ? word_reference[w] + word_shift[w] : 0;
    take = w >= 0 && word_found[w] && word_shift[w] != 0 && (!b.time_loop ||
        target - planned >= 2 || target - planned <= -2);
    if (take) begin
      data_window = data_window + index_t'(target - correction);
      sync_total += target - correction;
      shift_applied[w] = 1'b1;
      word_moved[w] = target != correction;
    end else begin
      data_window = data_window + index_t'(slip);
      slip_total += slip;
    end
    taken_sign = !take ? 0 : target > correction ? 1 : -1;
    if (w >= 0) begin
      expected_found.push_back(word_found[w]);
      expected_shift.push_back(take ? target - correction : 0);
    end
    if (loops && symbol >= 2) begin
      anchor_phase = phase_at(anchor_index, anchor_phase, anchor_freq, data_window);
      anchor_index = data_window;
      if (b.freq_loop) anchor_freq = anchor_freq + update_step[m];
    end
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
    if (rst_n && corr.valid && corr.header.job_type != JOB_SYNC_CORR) begin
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
    while (timing_busy) @(posedge clk);
    timing_busy = 1'b1;
    peak_sent = acq_first_path + index_t'($urandom % 8);
    peak_magnitude_sent = $urandom;
    timing.lts_valid <= 1'b1;
    timing.burst_id <= acq_id;
    timing.accept <= acq_b.accept;
    timing.first_path <= acq_first_path;
    timing.peak_index <= peak_sent;
    timing.peak_magnitude <= peak_magnitude_sent;
    @(posedge clk);
    timing.lts_valid <= 1'b0;
    timing_busy = 1'b0;
  endtask

  // sync jobs of the plan half against the acquisition pass of a later burst: none is sent while a
  // search streams or waits for its result, and one that starts after the result can run between
  // the pass's word reads
  localparam int HOLD_RELEASE_BEATS = 300;

  function automatic bit plan_words_left();
    if (!burst_open || acq_id == burst_id || !sync_on() || expected_end != END_DONE) return 1'b0;
    for (int w = 0; w < words; w++) begin
      if (!sync_seen[w]) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      search_waiting = 1'b0;
    end else begin
      if (coarse.valid && coarse.burst_id == acq_id) words_left_at_ready = plan_words_left();
      if (corr.valid && corr.header.job_type != JOB_SYNC_CORR && corr.first) begin
        bit early;
        search_waiting = 1'b1;
        early = $signed(written - (acq_search_start + index_t'(acq_n / 2))) <= 0;
        if (plan_words_left()) begin
          pass_at_deadline++;
          if (early) fail("search began before c0 + N/2 with sync words of the plan half left");
        end else if (words_left_at_ready && early) begin
          pass_after_words++;
        end
      end
      if (timing.lts_valid) search_waiting = 1'b0;
      if (corr.valid && corr.header.job_type == JOB_SYNC_CORR && search_waiting) begin
        fail($sformatf("sync beat of word %0d before the search was decided", corr.header.symbol));
      end
      if (corr_ring.req_valid && corr_ring.req_ready) begin
        if (corr_ring.req_count != RING_COUNT_W'(4)) begin
          sync_requests++;
          sync_after_search = acq_search_seen && acq_id != burst_id;
        end else if (sync_after_search) begin
          sync_inside_pass++;
          sync_after_search = 1'b0;
        end
      end
      if (search_hold_job >= 0 && !search_hold_released && acq_id != burst_id && search_waiting &&
          !acq_search_seen &&
          search_beat >= HOLD_RELEASE_BEATS) begin
        $display("job %0d of burst %0d released at search beat %0d", search_hold_job, burst_id,
                 search_beat);
        search_hold_released <= 1'b1;
      end
    end
  end

  // the lag-N sum of every pass against the model, whatever ran between its reads
  always @(posedge clk) begin
    if (rst_n && dut.u_acq.fine_start) begin
      longint z_re;
      longint z_im;
      lag_model(acq_first_path, acq_n, fine_length(acq_b), acq_b.two_ant, z_re, z_im);
      if (dut.u_acq.lag_re != 40'(z_re) || dut.u_acq.lag_im != 40'(z_im)) begin
        fail($sformatf(
             "lag sum %0d %0d of burst %0d, model %0d %0d",
             dut.u_acq.lag_re,
             dut.u_acq.lag_im,
             acq_id,
             z_re,
             z_im
             ));
      end
    end
  end

  function automatic real magnitude(real value);
    return value < 0.0 ? -value : value;
  endfunction

  // the estimate waits for the later of the window's last sample and the search result
  always @(posedge clk) begin
    if (rst_n && timing.lts_valid) result_cycle = cycles;
    if (rst_n && acq_open && window_end_cycle < 0 && $signed(
            written - (acq_first_path + index_t'(acq_n + fine_length(acq_b) - 1))
        ) > 0) begin
      window_end_cycle = cycles;
    end
  end

  // fine estimate against a double-precision model of the lag-N angle
  always @(posedge clk) begin
    if (rst_n && status.fine_valid) begin
      logic [31:0] reference;
      int window;
      real z_re;
      real z_im;
      real angle;
      real residual;
      real expected;
      real tolerance;
      longint rho;
      z_re   = 0.0;
      z_im   = 0.0;
      window = fine_length(b);
      for (int a = 0; a < (b.two_ant ? 2 : 1); a++) begin
        for (int k = 0; k < window; k++) begin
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
      fine_word = fine_model(first_path, n, window, b.log2n, b.two_ant, coarse_word);
      if (status.fine_freq != fine_word) begin
        fail(
            $sformatf(
            "fine frequency %0d, bit-exact model %0d", $signed(status.fine_freq), $signed(fine_word)
            ));
      end
      if (next_job != 0 || in_job) fail("fine estimate after copy 1 started");
      if (window_end_cycle >= 0 && !delayed_start) begin
        int wait_cycles;
        wait_cycles = cycles - (window_end_cycle > result_cycle ? window_end_cycle : result_cycle);
        if (wait_cycles > fine_wait_max) fine_wait_max = wait_cycles;
        $display("fine estimate %0d cycles after the window end and the search result",
                 wait_cycles);
      end
      fine_seen = 1'b1;
      fine_pulses++;
      if (magnitude(real'($signed(status.fine_freq)) - expected) > tolerance) begin
        fail($sformatf("fine frequency %0d, model %0f", $signed(status.fine_freq), expected));
      end
      if (magnitude(real'($signed(status.fine_freq)) - residual) > 0.02 * 4294967296.0 / n) begin
        fail(
            $sformatf(
            "fine frequency %0d far from the true residual %0f", $signed(status.fine_freq), residual
            ));
      end
      // both copies and the data symbols run on the anchor placed at copy 1
      reference = phase_at(search_start, 32'd0, coarse_word, first_path);
      anchor_index = first_path - index_t'(b.backoff);
      anchor_freq = coarse_word + fine_word;
      anchor_phase = phase_at(first_path, reference, anchor_freq, anchor_index);
      $display("fine frequency %0d over %0d samples, float model %0.1f, true residual %0.1f",
               $signed(status.fine_freq), window, expected, residual);
    end
  end

  // arrival of each job's window, for the latency figure
  always @(posedge clk) begin
    if (rst_n && burst_open && next_job >= 2 && next_job < b.nsym + 2 && !window_arrival.exists(
            next_job
        ) && pending_refresh < 0 && $signed(
            written - (window_of(next_job) + index_t'(n))
        ) >= 0) begin
      window_arrival[next_job] = cycles;
    end
  end

  // status and re-arm
  index_t plan_end;
  int timeout_cycle;
  index_t timeout_index;
  index_t acq_fall_index;

  function automatic bit search_outcome();
    return !b.timeout && !coarse_rejection && !word_missing &&
        (!b.accept || b.offset > path_limit(b) || b.overrun == FAULT_SEARCH);
  endfunction

  function automatic bit acquisition_outcome();
    return expected_end == END_REJECT || word_missing || b.overrun == FAULT_SEARCH ||
        b.overrun == FAULT_FINE;
  endfunction

  // the detector resumes at this sample after a burst that ends in the acquisition half
  function automatic index_t rearm_sample();
    return coarse_rejection ? acq_fall_index + index_t'(48) : search_start + index_t'(n + 95);
  endfunction

  function automatic bit acq_search_rejected();
    return !acq_b.accept || acq_b.offset > path_limit(acq_b) || acq_b.overrun == FAULT_SEARCH;
  endfunction

  // plan end of the burst in the acquisition side, with no correction decided yet
  function automatic index_t queued_plan_end();
    int queued_words;
    queued_words = acq_b.sync_len != 0 && acq_b.sync_period != 0 && acq_b.nsym > 0 ?
        (acq_b.nsym - 1) / acq_b.sync_period : 0;
    return acq_first_path + index_t'(2 * acq_n + acq_b.nsym * (acq_n + acq_b.guard) +
                                     queued_words * acq_b.sync_len);
  endfunction

  // the first sample the detector decides after the re-arm
  task automatic check_rearm_index();
    index_t expected;
    index_t plan;
    bit at_plan_end;
    plan = plan_end + index_t'(slip_total + sync_total);
    at_plan_end = !acquisition_outcome() && fine_seen && (expected_end == END_DONE || !marker_seen);
    if (b.timeout) begin
      expected = timeout_index + index_t'(17);
    end else if (coarse_rejection || search_outcome()) begin
      expected = rearm_sample() + index_t'(16);
    end else if (at_plan_end) begin
      // the plan end as the framer knew it, within the corrections still in flight
      expected = acq.rearm_index;
      if ($signed(
              written_before - (acq.rearm_index - index_t'(16))
          ) < 0 || abs_distance(
              acq.rearm_index - index_t'(16), plan
          ) > shifts_ahead()) begin
        fail($sformatf(
             "re-arm index %0d, plan end %0d, written %0d", acq.rearm_index, plan, written_before));
      end
    end else begin
      expected = written_before + index_t'(16);
    end
    if (acq.rearm_index != expected) begin
      fail($sformatf("re-arm index %0d, expected %0d", acq.rearm_index, expected));
    end
  endtask

  function automatic int abs_distance(index_t a, index_t b);
    int difference;
    difference = int'($signed(a - b));
    return difference < 0 ? -difference : difference;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq.rearm && burst_open && rearms > 0 && acq_id != burst_id) begin
        // a later burst that waits at the hand-over past its own plan end is re-armed there, and
        // one that ends in the acquisition half as it leaves
        queued_rearms++;
        $display("burst %0d re-armed at index %0d while burst %0d holds the plan half", acq_id,
                 acq.rearm_index, burst_id);
        if (acq_search_rejected() || acq_b.overrun == FAULT_FINE) begin
          if (acq.rearm_index != (acq_b.overrun == FAULT_FINE ? written_before :
                                      acq_search_start + index_t'(acq_n + 95)) + index_t'(16)) begin
            fail($sformatf(
                 "re-arm index %0d of burst %0d, which ended in the acquisition half",
                 acq.rearm_index,
                 acq_id
                 ));
          end
        end else begin
          if (acq.rearm_index != queued_plan_end() + index_t'(16)) begin
            fail($sformatf(
                 "queued re-arm index %0d, expected %0d",
                 acq.rearm_index,
                 queued_plan_end() + index_t'(16)
                 ));
          end
          if ($signed(written_before - queued_plan_end()) < 0) begin
            fail($sformatf(
                 "queued re-arm with %0d written, before its plan end %0d",
                 written_before,
                 queued_plan_end()
                 ));
          end
        end
      end else if (acq.rearm) begin
        rearms++;
        if (!burst_open) fail("re-arm outside a burst");
        if (expected_end == END_DONE && $signed(
                written_before - plan_end - index_t'(slip_total + sync_total)
            ) + shifts_ahead() < 0) begin
          fail($sformatf("re-arm before the plan end %0d (written %0d)", plan_end, written_before));
        end
        // an aborted burst can have been re-armed at its plan end before the abort, and one that
        // ends in the acquisition half is re-armed at its own sample whatever the marker does
        if (expected_end != END_DONE && !acquisition_outcome() && !marker_seen && (!fine_seen ||
                                                                                   $signed(
                written_before - plan_end - index_t'(slip_total + sync_total)
            ) < 0)) begin
          fail("re-arm before the end marker");
        end
        if (b.timeout && cycles - timeout_cycle > 4) begin
          fail($sformatf("re-arm %0d cycles after the timeout", cycles - timeout_cycle));
        end
        // a decision that comes after the re-arm sample re-arms a few cycles after it
        if (!b.timeout && (coarse_rejection || search_outcome()) && ($signed(
                written_before - rearm_sample()
            ) < 0 || ($signed(
                written_before - rearm_sample()
            ) >= granule && cycles - (coarse_rejection ? reject_cycle : result_cycle) > 8))) begin
          fail($sformatf(
               "re-arm with sample %0d written, expected %0d", written_before, rearm_sample()));
        end
        check_rearm_index();
        if (expected_end != END_DONE && sync_open) fail("re-arm while a sync job runs");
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
        if (status.peak_index != peak_sent || status.peak_magnitude != peak_magnitude_sent) begin
          fail("status peak");
        end
      end
      slip_status_sum += int'(status.slip);
      if (status.sync_valid) begin
        reported_found.push_back(status.sync_found);
        reported_shift.push_back(int'(status.sync_shift));
      end else if (status.sync_found || status.sync_shift != 0) begin
        fail("sync status fields without sync_valid");
      end
      // the plan can report a word before the model has decided it
      while (expected_found.size() != 0 && reported_found.size() != 0) begin
        bit found;
        int shift;
        found = expected_found.pop_front();
        shift = expected_shift.pop_front();
        if (reported_found[0] != found || reported_shift[0] != shift) begin
          fail($sformatf(
               "sync status found %0d shift %0d, expected %0d %0d",
               reported_found[0],
               reported_shift[0],
               found,
               shift
               ));
        end
        void'(reported_found.pop_front());
        void'(reported_shift.pop_front());
      end
    end
  end

  // fine window: copy 1 must pass its start check when it is read after the estimate
  function automatic int fine_length(burst_t setting);
    int size;
    int room;
    size = 1 << setting.log2n;
    room = 3880 - ((setting.two_ant ? 2 : 1) * size + 64) / 4 - size - setting.backoff;
    return room >= size ? size : room / 32 * 32;
  endfunction

  // search window: candidate 0 lies D + fall dwell + margin before the fall
  function automatic int search_margin(burst_t setting);
    int free_span = (1 << setting.log2n) - setting.repeat_len - setting.guard;
    return setting.repeat_len < free_span / 4 ? setting.repeat_len : free_span / 4;
  endfunction

  function automatic int path_limit(burst_t setting);
    return (setting.guard + setting.repeat_len + search_margin(setting) + (1 << setting.log2n)) / 2;
  endfunction

  // Scenarios hand their bursts to one player process, because a task is expanded at every call
  // and one process holding all of them took minutes to compile. A burst that a reset cuts short,
  // or that the next burst overlaps, is played in the scenario's own fork instead.
  burst_t burst_request;
  int bursts_requested = 0;
  int bursts_played = 0;

  task automatic run_burst(burst_t setting);
    burst_request = setting;
    bursts_requested++;
    wait (bursts_played == bursts_requested);
  endtask

  initial begin
    forever begin
      wait (bursts_played != bursts_requested);
      play_burst(burst_request);
      bursts_played++;
    end
  end

  // one burst from detection to re-arm
  task automatic play_burst(burst_t setting);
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
    cfg.mode[acq_bank].refresh_period = REFRESH_W'(acq_b.refresh_period);
    if (!overlap) cfg.mode[!acq_bank] = '1;
    // the staged bank holds a sync mode with another J, which the burst must not use
    if (!overlap && $test$plusargs("staged_mode")) begin
      cfg.mode[!acq_bank] = cfg.mode[acq_bank];
      cfg.mode[!acq_bank].guard = '0;
      cfg.mode[!acq_bank].sync_period = SYNC_PERIOD_W'(1);
      cfg.mode[!acq_bank].sync_len = SYNC_LEN_W'(31);
    end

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
    fall_index = acq_search_start +
        index_t'(acq_b.repeat_len + acq_b.fall_dwell + search_margin(acq_b));
    detect_index = acq_first_path - index_t'(acq_b.guard + 6 * acq_b.repeat_len);
    fault_enable = acq_b.overrun == FAULT_SEARCH || acq_b.overrun == FAULT_FINE;
    fall_cycle = -1;
    fault_index = acq_b.overrun == FAULT_SEARCH ?
        acq_search_start + index_t'(acq_b.offset + 7) : acq_first_path + index_t'(acq_n + 60);
    acq_open = 1'b1;
    acq_search_seen = 1'b0;
    sync_after_search = 1'b0;
    window_end_cycle = -1;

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

    reject_cycle = -1;
    if (acq_b.timeout) begin
      repeat (200) @(posedge clk);
      acq.timeout <= 1'b1;
      timeout_index = written - index_t'(5);
      acq.corr_index <= timeout_index;
      timeout_cycle = cycles;
      if (acq_b.coarse_reject == REJECT_AT_TIMEOUT) send_coarse_reject(acq_id);
      @(posedge clk);
      acq.timeout <= 1'b0;
      acq.coarse_reject <= 1'b0;
    end else begin
      while ($signed(written - fall_index) < 0) @(posedge clk);
      acq.fall <= 1'b1;
      acq.fall_index <= fall_index;
      acq_fall_index = fall_index;
      if (acq_b.coarse_reject == REJECT_AT_FALL) send_coarse_reject(acq_id);
      if (acq_b.coarse_reject == REJECT_STALE) send_coarse_reject(acq_id - 8'd1);
      @(posedge clk);
      fall_cycle = cycles - 1;
      acq.fall <= 1'b0;
      acq.coarse_reject <= 1'b0;
      // the word or the rejection is sampled coarse_delay cycles after the fall
      if (acq_b.coarse_reject != REJECT_AT_FALL) begin
        repeat (acq_b.coarse_delay - 1) @(posedge clk);
        if (acq_b.coarse_reject == REJECT_MATCH) send_coarse_reject(acq_id);
        if (acq_b.coarse_reject == REJECT_STALE) send_coarse_reject(acq_id - 8'd1);
        if (!acq_b.no_coarse && acq_b.coarse_reject != REJECT_MATCH) begin
          coarse.valid <= 1'b1;
          coarse.burst_id <= acq_id;
          coarse.freq <= acq_coarse;
        end
        @(posedge clk);
        coarse.valid <= 1'b0;
        acq.coarse_reject <= 1'b0;
      end
    end

    // job side, from the close of the previous burst
    wait (!burst_open);
    b = acq_b;
    n = acq_n;
    word_missing = coarse_missing(b);
    coarse_rejection = coarse_rejected(b);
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
    taken_sign = 0;
    slips_dropped = 0;
    sync_total = 0;
    rearms = queued_rearms;
    queued_rearms = 0;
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
    delayed_start = overlap || hold_grant || (prev_log2n >= 0 && prev_log2n != b.log2n);
    expected_end = (b.timeout || !b.accept || b.offset > path_limit(b) || coarse_rejection) ?
        END_REJECT :
        b.overrun != OVERRUN_NONE && b.overrun != FAULT_SYNC || word_missing ? END_ABORT : END_DONE;
    for (int w = 0; w < MAX_WORDS; w++) begin
      sync_seen[w] = 1'b0;
      word_noted[w] = 1'b0;
      due_in_search[w] = 1'b0;
    end
    sync_jobs = 0;
    sync_requests = 0;
    refreshes_seen = 0;
    pending_refresh = -1;
    clean_data_jobs = 0;
    burst_poisoned = 1'b0;
    window_arrival.delete();
    slip_status_sum = 0;
    expected_found.delete();
    expected_shift.delete();
    reported_found.delete();
    reported_shift.delete();
    plan_end = first_path + index_t'(2 * n + b.nsym * (n + b.guard));
    plan_words();
    plan_end = plan_end + index_t'(words * b.sync_len);

    start_cycle = cycles;
    fork
      begin
        wait (marker_seen && rearms > 0);
      end
      begin
        repeat (300000) @(posedge clk);
        $display(
            "FAIL burst %0d never ended (jobs %0d, plan state %0d, sync jobs %0d, refreshes %0d)",
            burst_id, jobs_done, dut.u_plan.plan_state, sync_jobs, refreshes_seen);
        $display("feeder %0d entries %b run_done %0d issued %0d kind %0d aborting %0d",
                 dut.u_fft_feeder.read_state, dut.u_fft_feeder.entry_valid, dut.u_plan.run_done,
                 dut.u_plan.job_issued, dut.u_plan.kind, dut.u_plan.aborting);
        $display(
            "job valid %0d ready %0d first %0d bubble %0d count %0d waiting %0d grant %0d/%0d stall %0d",
            job.valid, job.ready, job.first, job.bubble, dut.u_fft_feeder.buffer_count, waiting,
            grant_count, grant_wait, stall_next);
        $fatal(1);
      end
    join_any
    disable fork;
    stall_next = 1'b0;

    // every planned job, marker and pulse exactly once
    if (expected_end == END_DONE && jobs_done != b.nsym + 2) begin
      fail($sformatf("%0d jobs, expected %0d", jobs_done, b.nsym + 2));
    end
    if (expected_end == END_ABORT &&
        jobs_done != (b.overrun == FAULT_SEARCH || b.overrun == FAULT_FINE || word_missing ? 0 :
                      b.overrun_symbol + 3)) begin
      fail($sformatf("%0d jobs before the abort", jobs_done));
    end
    if (expected_end == END_DONE && sync_jobs != words) begin
      fail($sformatf("%0d sync jobs, expected %0d", sync_jobs, words));
    end
    if (expected_end == END_DONE && refreshes_seen != refreshes_expected) begin
      fail($sformatf("%0d refresh jobs, expected %0d", refreshes_seen, refreshes_expected));
    end
    if (sync_open) fail("sync job still open at the end of the burst");
    if (expected_end == END_DONE && (expected_found.size() != 0 || reported_found.size() != 0)) begin
      fail($sformatf(
           "%0d word reports expected and %0d seen without a match",
           expected_found.size(),
           reported_found.size()
           ));
    end
    if (b.word_offset != 0 && !b.time_loop && expected_end == END_DONE && word_decided(
            1
        ) && slip_total + sync_total != b.word_offset) begin
      fail($sformatf(
           "windows end %0d samples off, the signal moved %0d",
           slip_total + sync_total,
           b.word_offset
           ));
    end
    // a signal 1.5 samples late from word 1 on moves the windows once, and never back
    if (b.fraction) begin
      int moves;
      moves = 0;
      for (int w = 0; w < words; w++) moves += word_moved[w];
      if (moves > 1 || (moves == 1 && sync_total != 2) || (moves == 0 && sync_total != 0)) begin
        fail($sformatf("%0d word moves ending at %0d with a 1.5-sample delay", moves, sync_total));
      end
      $display("1.5-sample delay: %0d word moves, windows end %0d samples late", moves, sync_total);
    end
    if (slips_dropped != 0) $display("slips dropped after a taken word: %0d", slips_dropped);
    dropped_total += slips_dropped;
    if (slip_status_sum != slip_total) begin
      fail($sformatf("status slips sum to %0d, applied %0d", slip_status_sum, slip_total));
    end
    if (word_missing && !(marker_cycle - fall_cycle >= COARSE_WAIT_CYCLES &&
               marker_cycle - fall_cycle < COARSE_WAIT_CYCLES + 76)) begin
      fail($sformatf("coarse wait ended %0d cycles after the fall", marker_cycle - fall_cycle));
    end
    if (expected_end == END_REJECT && jobs_done != 0) fail("jobs sent for a rejected burst");
    if (coarse_rejection && acq_search_seen) fail("search run after a coarse rejection");
    if (coarse_rejection && !b.timeout && marker_cycle - reject_cycle > REJECT_MARKER_CYCLES) begin
      fail($sformatf("marker %0d cycles after the coarse rejection", marker_cycle - reject_cycle));
    end
    if (rearms != 1) fail($sformatf("%0d re-arms", rearms));
    if (rejects != (expected_end == END_REJECT)) fail("reject status");
    if (overruns != (expected_end == END_ABORT && !word_missing)) fail("overrun status");
    if (fine_pulses != (expected_end == END_REJECT || word_missing ||
                        b.overrun == FAULT_SEARCH || b.overrun == FAULT_FINE ? 0 : 1)) begin
      fail("fine pulses");
    end
    if (timing_pulses != (expected_end == END_REJECT || word_missing ||
                          b.overrun == FAULT_SEARCH || b.overrun == FAULT_FINE ? 0 : 1)) begin
      fail("timing status pulses");
    end
    // a later burst under acquisition keeps its own fault
    if (acq_id == burst_id) fault_enable = 1'b0;
    data_fault_enable = 1'b0;
    if (u_fft_ring.early_reads + u_corr_ring.early_reads != 0) fail("reads ahead of the stream");
    $display("burst %0d: end %0d, %0d jobs, %0d cycles", burst_id, expected_end, jobs_done,
             cycles - start_cycle);
    if (overlap) $display("burst %0d was acquired during the previous burst", burst_id);
    if (sync_on()) begin
      fork
        check_sets_taken(burst_id);
      join_none
    end
    burst_open = 1'b0;
  endtask

  // a rejection after the coarse wait comes too late and the burst is aborted
  function automatic bit coarse_rejected(burst_t setting);
    return setting.coarse_reject inside {REJECT_AT_FALL, REJECT_AT_TIMEOUT} ||
        (setting.coarse_reject == REJECT_MATCH && setting.coarse_delay < COARSE_WAIT_CYCLES);
  endfunction

  function automatic bit coarse_missing(burst_t setting);
    return setting.no_coarse ||
        (setting.coarse_reject == REJECT_MATCH && setting.coarse_delay >= COARSE_WAIT_CYCLES);
  endfunction

  task automatic send_coarse_reject(burst_id_t id);
    acq.coarse_reject <= 1'b1;
    acq.coarse_reject_id <= id;
    if (id == acq_id) reject_cycle = cycles;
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
    setting.refresh_period = 1;
    setting.miss_word = -1;
    setting.word_offset = 0;
    setting.cir_delay = 200;
    setting.refresh_stall = 0;
    setting.no_coarse = 1'b0;
    setting.coarse_reject = REJECT_NONE;
    setting.coarse_delay = 31;
    setting.fraction = 1'b0;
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
    if (!$value$plusargs("period=%d", sample_period)) sample_period = CYCLES_PER_SAMPLE;
    if (!$value$plusargs("bubble_ready=%d", bubble_percent)) bubble_percent = 85;
    if (!$value$plusargs("tail_stall=%d", tail_stall_cycles)) tail_stall_cycles = TAIL_STALL_CYCLES;
    if (!$value$plusargs("start=%d", start_index)) start_index = 1000;
    void'($urandom(seed));
    check_slot_table();
    stream_seed = seed;
    written = index_t'(start_index);
    cfg.mode = '0;
    acq.detect = 1'b0;
    acq.fall = 1'b0;
    acq.timeout = 1'b0;
    acq.corr_index = '0;
    acq.busy = 1'b0;
    acq.coarse_reject = 1'b0;
    acq.coarse_reject_id = '0;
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
        setting.offset = path_limit(setting);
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
        // a first path past the limit is taken as copy 2
        setting = basic(6);
        setting.offset = path_limit(setting) + 1;
        run_burst(setting);
        setting = basic(6);
        setting.offset = 63;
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
      "sync_words": begin
        // K, L, R and a missing word from plusargs
        setting = basic(6);
        setting.nsym = 12;
        void'($value$plusargs("nsym=%d", setting.nsym));
        void'($value$plusargs("sync_period=%d", setting.sync_period));
        void'($value$plusargs("sync_len=%d", setting.sync_len));
        void'($value$plusargs("refresh_period=%d", setting.refresh_period));
        void'($value$plusargs("miss_word=%d", setting.miss_word));
        void'($value$plusargs("word_offset=%d", setting.word_offset));
        void'($value$plusargs("cir_delay=%d", setting.cir_delay));
        void'($value$plusargs("refresh_stall=%d", setting.refresh_stall));
        void'($value$plusargs("guard=%d", setting.guard));
        void'($value$plusargs("backoff=%d", setting.backoff));
        setting.fraction = $test$plusargs("fraction");
        if ($test$plusargs("one_antenna")) setting.two_ant = 1'b0;
        if ($test$plusargs("loops")) begin
          setting.freq_loop = 1'b1;
          setting.time_loop = 1'b1;
        end
        if ($test$plusargs("large")) begin
          setting.log2n = 9;
          setting.guard = 128;
          setting.backoff = 40;
          setting.repeat_len = 64;
          setting.offset = 300;
          setting.residual = 0.2 / 512;
        end
        run_burst(setting);
        run_burst(setting);
        run_burst(basic(6));
      end
      "sync_fault": begin
        // a sync read is overwritten in the middle of the word, which misses the word only
        setting = basic(6);
        setting.nsym = 12;
        setting.sync_period = 2;
        setting.sync_len = 127;
        setting.overrun = FAULT_SYNC;
        setting.overrun_symbol = 1;
        run_burst(setting);
        run_burst(basic(6));
      end
      "sync_abort_held": begin
        // an abort while the framer holds a set for a slot J - 1 symbols ahead and the next set
        // waits on cir.ready, then bursts right behind it
        setting = basic(6);
        setting.guard = 0;
        setting.backoff = 0;
        setting.nsym = 12;
        setting.sync_period = 1;
        setting.sync_len = 31;
        setting.refresh_period = 1;
        setting.cir_delay = 0;
        setting.overrun = OVERRUN_MID;
        setting.overrun_symbol = 4;
        fork
          begin
            while (!status.overrun) @(posedge clk);
            if (!dut.u_sync.held || !cir.valid) begin
              fail($sformatf("abort with %0d set held and %0d offered", dut.u_sync.held, cir.valid
                   ));
            end
          end
        join_none
        run_burst(setting);
        setting.overrun = OVERRUN_NONE;
        setting.detect_now = 1'b1;
        run_burst(setting);
        run_burst(basic(6));
      end
      "sync_abort_owed": begin
        // an abort while the result of word 3 is held, so the end marker must wait for it
        setting = basic(6);
        setting.guard = 0;
        setting.backoff = 0;
        setting.nsym = 12;
        setting.sync_period = 1;
        setting.sync_len = 31;
        setting.refresh_period = 1;
        setting.cir_delay = 0;
        setting.overrun = OVERRUN_MID;
        setting.overrun_symbol = 4;
        hold_word = 3;
        hold_cycles = STALL_CYCLES + 4000;
        fork
          begin
            while (!status.overrun) @(posedge clk);
            if (results_owed == 0) fail("abort with no sync result owed");
          end
        join_none
        run_burst(setting);
        hold_word = -1;
        run_burst(basic(6));
      end
      "sync_reset": begin
        // reset in the middle of a sync correlation job
        setting = basic(6);
        setting.nsym = 12;
        setting.sync_period = 1;
        setting.sync_len = 255;
        fork
          play_burst(setting);
        join_none
        while (!(sync_open && sync_beat > 100 && sync_jobs >= 2)) @(posedge clk);
        disable fork;
        rst_n <= 1'b0;
        results_owed = 0;
        @(posedge clk);
        @(posedge clk);
        if (job.valid || corr.valid || acq.rearm || status.fine_valid || cir.ready ||
            status.sync_valid || status.slip != 0) begin
          fail("outputs active during reset");
        end
        rst_n <= 1'b1;
        burst_open = 1'b0;
        sync_open = 1'b0;
        pending_refresh = -1;
        prev_log2n = -1;
        bubbles_since_job = 0;
        overwritten_before = u_fft_ring.overwritten_reads;
        repeat (400) @(posedge clk);
        run_burst(setting);
        run_burst(basic(6));
      end
      "coarse_timeout": begin
        // no coarse word after the fall
        setting = basic(6);
        setting.no_coarse = 1'b1;
        run_burst(setting);
        run_burst(basic(6));
        setting.sync_period = 3;
        setting.sync_len = 31;
        run_burst(setting);
        setting.no_coarse = 1'b0;
        run_burst(setting);
      end
      "coarse_reject": begin
        setting = basic(6);
        setting.coarse_reject = REJECT_MATCH;
        run_burst(setting);
        run_burst(basic(6));
        setting.coarse_reject = REJECT_STALE;
        run_burst(setting);
        setting.coarse_reject = REJECT_AT_FALL;
        run_burst(setting);
        setting.coarse_reject = REJECT_AT_TIMEOUT;
        setting.timeout = 1'b1;
        run_burst(setting);
        // the last cycle of the coarse wait still takes a rejection or a word, the next is too late
        setting = basic(6);
        setting.coarse_delay = COARSE_WAIT_CYCLES - 1;
        setting.coarse_reject = REJECT_MATCH;
        run_burst(setting);
        setting.coarse_reject = REJECT_NONE;
        run_burst(setting);
        setting.coarse_delay  = COARSE_WAIT_CYCLES;
        setting.coarse_reject = REJECT_MATCH;
        run_burst(setting);
        run_burst(basic(6));
        setting = basic(6);
        setting.sync_period = 2;
        setting.sync_len = 63;
        setting.nsym = 8;
        setting.coarse_reject = REJECT_MATCH;
        run_burst(setting);
        setting.coarse_reject = REJECT_NONE;
        run_burst(setting);
      end
      "back_to_back": begin
        // every window is in the ring once copy 1 is granted, so jobs must follow with no gap
        grant_at_once = 1'b1;
        setting = basic(6);
        setting.nsym = 12;
        hold_grant = 1'b1;
        fork
          begin
            wait (job.valid && !job.bubble && !job.marker);
            repeat (4400) @(posedge clk);
            hold_grant <= 1'b0;
          end
        join_none
        measure_idle = 1'b1;
        run_burst(setting);
        measure_idle = 1'b0;
        $display("back to back: %0d idle cycles between jobs at most, %0d inside a job", idle_max,
                 stretch_max);
        if (idle_max != 0 || stretch_max != 0) fail("idle cycles between back-to-back jobs");
        run_burst(basic(6));
      end
      "latency": begin
        // cycles from a window's last sample to its job's last beat, with the FFT always ready
        grant_at_once = 1'b1;
        setting = basic(6);
        setting.nsym = 10;
        run_burst(setting);
        setting.guard   = 0;
        setting.backoff = 0;
        run_burst(setting);
        $display("window to last beat: %0d cycles at most over %0d jobs (2N = 128)", latency_max,
                 latency_jobs);
        if (latency_max > 2 * 64 + LATENCY_LIMIT) fail("job latency");
      end
      "fine_window": begin
        // first path at both ends of the search window at N = 64, G = 0, then the short windows
        // of 2,048 points
        grant_at_once = 1'b1;
        setting = basic(6);
        setting.guard = 0;
        setting.backoff = 0;
        setting.offset = 0;
        run_burst(setting);
        setting.offset = path_limit(setting);
        run_burst(setting);
        setting.offset  = 1;
        setting.two_ant = 1'b0;
        run_burst(setting);
        setting = basic(11);
        setting.repeat_len = 64;
        setting.guard = 512;
        setting.backoff = 512;
        setting.nsym = 1;
        setting.offset = 40;
        run_burst(setting);
        setting.two_ant = 1'b0;
        setting.backoff = 0;
        setting.offset  = 900;
        run_burst(setting);
        $display("MEASURE fine_wait_max_cycles %0d", fine_wait_max);
        if (fine_wait_max > FINE_WAIT_LIMIT) fail("fine estimate late");
      end
      "sync_pass": begin
        // The data job before word w of a 64-point burst is held until the 2,048-point search of
        // the next burst has begun, so word w becomes due while that search runs. It must wait for
        // the search result and may then run between the pass's word reads, with the search and
        // the lag sum of the pass as the model gives them.
        int wait_word;
        int hold_cycles;
        burst_t later;
        setting = basic(6);
        setting.nsym = 16;
        setting.sync_period = 1;
        setting.sync_len = 31;
        setting.refresh_period = 16;
        wait_word = 7;
        void'($value$plusargs("nsym=%d", setting.nsym));
        void'($value$plusargs("sync_period=%d", setting.sync_period));
        void'($value$plusargs("sync_len=%d", setting.sync_len));
        void'($value$plusargs("wait_word=%d", wait_word));
        if ($test$plusargs("word_fault")) begin
          setting.overrun = FAULT_SYNC;
          setting.overrun_symbol = wait_word;
        end
        // the data job issued once word w has started, read while w runs
        if ($test$plusargs("plan_abort")) begin
          setting.overrun = FAULT_DATA;
          setting.overrun_symbol = (wait_word + 2) * setting.sync_period;
        end
        later = basic(11);
        later.repeat_len = 64;
        later.guard = 512;
        later.backoff = 256;
        later.nsym = 2;
        later.offset = 1300;
        later.residual = 0.31 / 2048;
        void'($value$plusargs("pass_offset=%d", later.offset));
        later.accept = !$test$plusargs("pass_reject");
        if ($test$plusargs("pass_fault")) later.overrun = FAULT_FINE;
        search_hold_burst = acq_id + 8'd1;
        search_hold_job   = (wait_word + 1) * setting.sync_period;
        // or until a fixed time after the next detection, so the words end before c0 + N/2
        if ($value$plusargs("hold_cycles=%d", hold_cycles)) begin
          fork
            begin
              wait (acq_id == search_hold_burst + 8'd1);
              while (!acq.detect) @(posedge clk);
              repeat (hold_cycles) @(posedge clk);
              search_hold_released <= 1'b1;
            end
          join_none
        end
        if (setting.overrun == FAULT_DATA) begin
          fork
            begin
              while (!status.overrun) @(posedge clk);
              if (sync_requests == sync_jobs) fail("abort with no sync job in flight");
            end
          join_none
        end
        fork
          play_burst(setting);
        join_none
        wait (burst_open && rearms > 0);
        run_burst(later);
        run_burst(basic(6));
        $display("sync jobs: %0d due during a search, %0d inside a pass", sync_waited,
                 sync_inside_pass);
        $display("searches: %0d at c0 + N/2 with words left, %0d after the last word",
                 pass_at_deadline, pass_after_words);
        if ($test$plusargs("hold_cycles")) begin
          if (pass_after_words == 0) fail("no search waited for the last sync word");
        end else begin
          // an aborted burst has no words left to wait for
          if (setting.overrun != FAULT_DATA && pass_at_deadline == 0) begin
            fail("no search waited for c0 + N/2");
          end
          if (sync_waited == 0) fail("no sync job became due during a search");
          if (later.accept && sync_inside_pass == 0) fail("no sync job ran inside a pass");
        end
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
          play_burst(setting);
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
          play_burst(setting);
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
        setting.offset = 1300;
        setting.residual = 0.31 / 2048;
        run_burst(setting);
        run_burst(basic(6));
      end
      "reset": begin
        setting = basic(6);
        setting.nsym = 12;
        fork
          play_burst(setting);
        join_none
        while (jobs_done < 5 || !in_job) @(posedge clk);
        disable fork;
        rst_n <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        if (job.valid || corr.valid || acq.rearm || status.fine_valid ||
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

    if ($test$plusargs("slip_drop") && dropped_total == 0) begin
      fail("no slip followed a taken word in its direction");
    end
    if (errors != 0) begin
      $display("FAIL %0d errors", errors);
      $fatal(1);
    end
    $display("PASS scenario %s", scenario);
    $finish;
  end

endmodule
