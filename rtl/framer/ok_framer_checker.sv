module ok_framer_checker
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input mode_t [1:0] mode,

    input logic job_valid,
    input logic job_ready,
    input job_header_t job_header,
    input logic job_bubble,
    input logic job_marker,
    input logic job_antenna,
    input index_t job_index,
    input dero_t job_sample,
    input logic job_first,
    input logic job_last,

    input logic fft_req_valid,
    input logic fft_req_ready,
    input index_t fft_req_start,
    input logic [RING_COUNT_W-1:0] fft_req_count,
    input logic [NANT-1:0] fft_req_antennas,
    input index_t fft_written,
    input logic fft_rsp_valid,
    input logic fft_rsp_last,

    input logic corr_valid,
    // only the job fields are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input job_header_t corr_header,
    /* verilator lint_on UNUSEDSIGNAL */
    input index_t corr_index,
    input logic corr_first,
    input logic corr_last,

    input logic cir_valid,
    input logic cir_ready,
    input logic cir_last,
    /* verilator lint_off UNUSEDSIGNAL */
    input job_header_t cir_header,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic corr_req_valid,
    input logic corr_req_ready,
    input index_t corr_req_start,
    input logic [RING_COUNT_W-1:0] corr_req_count,
    input logic [NANT-1:0] corr_req_antennas,
    input index_t corr_written,
    input logic corr_rsp_valid,
    input logic corr_rsp_last,

    input logic pass_start,
    input logic pass_running,
    input logic pass_decided,
    input logic sync_waiting,
    input logic sync_start,
    input logic sync_running,
    input logic result_owed,
    input logic sync_left,
    input logic pass_deadline,
    input logic pass_done,

    input logic head_push,
    input logic head_ready,
    input logic update_push,
    input logic update_ready,

    input logic detect,
    input logic rearm,
    input logic fine_valid,
    input logic reject,
    input logic overrun,
    input logic timing_valid,

    input logic slot_busy,
    input logic slot_reached,
    input logic [2:0] slot,
    input logic [NSYM_W-1:0] wait_word,
    input logic [NSYM_W-1:0] word_count,

    input logic queue_push,
    // only the outcome, first path and mode are read
    /* verilator lint_off UNUSEDSIGNAL */
    input handover_t queue_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic queue_pop,
    input logic queue_rearm,
    input index_t queue_rearm_index,
    input logic plan_rearm
);

  localparam int SLOT_MAX = 6;

  localparam int FFT_REQUESTS_MAX = 4;
  localparam int CORR_REQUESTS_MAX = 3;

  logic [2:0] fft_outstanding;
  logic [2:0] corr_outstanding;
  logic job_open;
  logic job_poisoned;
  index_t job_start;
  index_t next_index;
  logic next_antenna;
  logic [LOG2N_MAX+1:0] beats_left;
  logic search_open;
  index_t search_next;
  logic [LOG2N_W-1:0] job_log2n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fft_outstanding <= '0;
      corr_outstanding <= '0;
      job_open <= 1'b0;
      job_poisoned <= 1'b0;
      search_open <= 1'b0;
    end else begin
      fft_outstanding <= fft_outstanding + 3'(fft_req_valid && fft_req_ready) -
          3'(fft_rsp_valid && fft_rsp_last);
      corr_outstanding <= corr_outstanding + 3'(corr_req_valid && corr_req_ready) -
          3'(corr_rsp_valid && corr_rsp_last);
      if (job_valid && job_ready && !job_bubble && !job_marker) begin
        job_open <= !job_last;
        job_poisoned <= !job_last && (job_poisoned || job_header.poison);
      end
      if (corr_valid) begin
        search_open <= !corr_last;
      end
    end
  end

  // window bookkeeping
  always_ff @(posedge clk) begin
    if (job_valid && job_ready && !job_bubble && !job_marker) begin
      if (job_first) begin
        job_start <= job_index;
        job_log2n <= job_header.log2n;
      end else begin
        beats_left <= beats_left - 1'b1;
      end
      next_antenna <= job_antenna;
      next_index   <= job_index + 1'b1;
      if (job_first) begin
        beats_left <= (((LOG2N_MAX + 2)'(1) << job_header.log2n) <<< job_header.two_ant) - 1'b1;
      end
    end
    if (corr_valid) begin
      search_next <= corr_index + 1'b1;
    end
  end

  // every window is read in order, once, from its start
  window_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_valid && !job_antenna |-> job_index == next_index);

  second_antenna_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_valid && job_antenna && !next_antenna |-> job_index == job_start &&
      next_index == job_start + (index_t'(1) << job_log2n));

  second_antenna_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_valid && job_antenna && next_antenna |-> job_index == next_index);

  first_beat_is_antenna_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_first && !job_bubble && !job_marker |-> !job_antenna);

  last_beat_ends_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_valid && !job_bubble && !job_marker |-> job_last == (beats_left == 1));

  search_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_open && corr_valid |-> !corr_first && corr_index == search_next);

  // FFT feed handshake
  job_held_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_ready |=> job_valid && $stable(
      job_header
  ) && $stable(
      job_bubble
  ) && $stable(
      job_marker
  ) && $stable(
      job_antenna
  ) && $stable(
      job_index
  ) && $stable(
      job_sample
  ) && $stable(
      job_first
  ) && $stable(
      job_last
  ));

  no_bubble_inside_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_valid |-> !job_bubble && !job_marker && !job_first);

  job_starts_with_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_open && job_valid && !job_bubble && !job_marker |-> job_first);

  poison_is_sticky :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_poisoned && job_valid |-> job_header.poison);

  marker_is_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && job_marker |-> job_header.job_type == JOB_END && !job_bubble);

  // ring requests
  fft_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_req_valid && !fft_req_ready |=> fft_req_valid && $stable(
      fft_req_start
  ) && $stable(
      fft_req_count
  ) && $stable(
      fft_req_antennas
  ));

  corr_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_req_valid && !corr_req_ready |=> corr_req_valid && $stable(
      corr_req_start
  ) && $stable(
      corr_req_count
  ) && $stable(
      corr_req_antennas
  ));

  // the FFT feeder queues requests behind one another, never more than its tag queue holds
  fft_requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      fft_outstanding == 3'(FFT_REQUESTS_MAX) |-> !fft_req_valid);

  // the acquisition pass queues word reads, a sync job makes one request
  corr_requests_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_outstanding == 3'(CORR_REQUESTS_MAX) |-> !corr_req_valid);

  fft_reads_behind_stream :
  assert property (@(posedge clk) disable iff (!rst_n) fft_req_valid |-> $signed(
      fft_written - fft_req_start - index_t'(fft_req_count)
  ) >= 0);

  corr_reads_behind_stream :
  assert property (@(posedge clk) disable iff (!rst_n) corr_req_valid |-> $signed(
      corr_written - corr_req_start - index_t'(corr_req_count)
  ) >= 0);

  // queues
  head_never_overflows :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> head_ready);

  updates_never_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) update_push |-> update_ready);

  // event pulses
  rearm_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rearm |=> !rearm);

  fine_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) fine_valid |=> !fine_valid);

  reject_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) reject |=> !reject);

  overrun_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) overrun |=> !overrun);

  // one re-arm per detection, even when the burst aborts after its plan end
  logic rearm_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rearm_owed <= 1'b0;
    end else if (detect) begin
      rearm_owed <= 1'b1;
    end else if (rearm) begin
      rearm_owed <= 1'b0;
    end
  end

  rearm_once_per_burst :
  assert property (@(posedge clk) disable iff (!rst_n) rearm |-> rearm_owed);

  timing_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) timing_valid |=> !timing_valid);

  // correlator jobs: a search carries N + 63 beats and a sync word L + 63, one job type each
  localparam int CORR_BEATS_W = LOG2N_MAX + 2;

  logic [CORR_BEATS_W-1:0] corr_beats;
  logic [CORR_BEATS_W-1:0] corr_expected;
  job_type_e corr_type;
  // only the sync length and back-off are read
  /* verilator lint_off UNUSEDSIGNAL */
  mode_t corr_mode;
  mode_t job_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  assign corr_mode = mode[corr_header.bank];
  assign corr_expected = corr_header.job_type == JOB_SYNC_CORR ?
      CORR_BEATS_W'(corr_mode.sync_len) + CORR_BEATS_W'(LTS_REF_TAPS - 1) :
      (CORR_BEATS_W'(1) << corr_header.log2n) + CORR_BEATS_W'(LTS_REF_TAPS - 1);

  always_ff @(posedge clk) begin
    if (corr_valid) begin
      corr_beats <= corr_first ? CORR_BEATS_W'(1) : corr_beats + 1'b1;
      if (corr_first) begin
        corr_type <= corr_header.job_type;
      end
    end
  end

  corr_job_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && corr_last |-> (corr_first ? CORR_BEATS_W'(1) : corr_beats + 1'b1) ==
      corr_expected);

  corr_job_keeps_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_open && corr_valid |-> corr_header.job_type == corr_type);

  corr_job_type_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid |-> corr_header.job_type inside {JOB_LTS_SEARCH, JOB_SYNC_CORR});

  // the fine timing unit takes one job at a time, and a sync job enters a pass only after its search
  corr_jobs_never_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_open && corr_valid |-> !corr_first && corr_header.job_type == corr_type);

  pass_waits_for_sync :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_start |-> !sync_waiting && !sync_running && !result_owed);

  pass_waits_for_words :
  assert property (@(posedge clk) disable iff (!rst_n) pass_start |-> !sync_left || pass_deadline);

  pass_done_is_its_own :
  assert property (@(posedge clk) disable iff (!rst_n) pass_done |-> !sync_running);

  sync_waits_for_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      sync_start |-> !sync_running && !result_owed);

  sync_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n) sync_start && pass_running |-> pass_decided);

  sync_beat_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      corr_valid && corr_header.job_type == JOB_SYNC_CORR && pass_running |-> pass_decided);

  sync_inside_pass :
  cover property (@(posedge clk) disable iff (!rst_n) sync_start && pass_running);

  pass_at_deadline :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && sync_left);

  // a refresh job carries the held CIR set at positions B to B + 31 modulo N, zero elsewhere
  index_t refresh_position;
  logic cir_complete;
  burst_id_t cir_burst;
  logic [NSYM_W-1:0] cir_word;
  logic job_is_refresh;
  logic refresh_first;

  assign job_mode = mode[job_header.bank];
  assign refresh_position = (job_index - index_t'(job_mode.backoff) + index_t'(SYNC_PRE_TAPS)) &
      ((index_t'(1) << job_header.log2n) - 1'b1);
  assign job_is_refresh = job_valid && !job_bubble && !job_marker &&
      job_header.job_type == JOB_SYNC_REFRESH;
  assign refresh_first = job_is_refresh && job_ready && job_first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cir_complete <= 1'b0;
    end else begin
      if (cir_valid && cir_ready && cir_last) begin
        cir_complete <= 1'b1;
        cir_burst <= cir_header.burst_id;
        cir_word <= cir_header.symbol;
      end
      if (refresh_first) begin
        cir_complete <= 1'b0;
      end
    end
  end

  refresh_index_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_is_refresh |-> job_index < (index_t'(1) << job_header.log2n));

  refresh_zero_off_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_is_refresh && refresh_position >= index_t'(CIR_TAPS) |-> job_sample == '0);

  refresh_uses_its_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      refresh_first |-> cir_complete && cir_burst == job_header.burst_id &&
      cir_word == job_header.symbol);

  refresh_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      job_is_refresh && job_ready && refresh_position == index_t'(CIR_TAPS - 1));

  // every mode reaches its slot by j = 6, and no more than J word references are in flight
  slot_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy && !slot_reached |-> slot < 3'(SLOT_MAX));

  words_in_flight_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
      !slot_busy |-> word_count - wait_word <= NSYM_W'(slot));

  sync_job_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      corr_valid && corr_last && corr_header.job_type == JOB_SYNC_CORR);

  // re-arms of accepted bursts, from the hand-over queue or from the plan half
  localparam int QUEUED_W = $clog2(HANDOVER_DEPTH + 1);

  index_t queued_length;
  index_t queued_words;
  index_t queued_end;
  logic push_go;
  logic [QUEUED_W-1:0] queued;
  logic queue_owed;
  logic [QUEUED_W-1:0] owed_ahead;
  index_t owed_end;
  logic owed_taken;
  logic plan_owed;
  logic plan_taken;
  logic queue_credit;
  logic plan_credit;

  // plan end E of a burst entering the queue, with no correction decided yet
  assign queued_length = index_t'(1) << queue_in.mode.log2n;
  assign queued_words = queue_in.mode.nsym != '0 && queue_in.mode.sync_len != '0 &&
      queue_in.mode.sync_period != '0 ?
      (index_t'(queue_in.mode.nsym) - 1'b1) / index_t'(queue_in.mode.sync_period) : '0;
  assign queued_end = queue_in.first_path + 2 * queued_length +
      index_t'(queue_in.mode.nsym) * (queued_length + index_t'(queue_in.mode.guard)) +
      queued_words * index_t'(queue_in.mode.sync_len);

  assign push_go = queue_push && queue_in.outcome == OUTCOME_GO;
  assign owed_taken = queue_owed && queue_pop && owed_ahead == '0;

  // A queue re-arm pulses in the cycle after its decision. For a burst that the plan half takes in
  // the cycle of that decision, the pulse comes in the cycle after the hand-over.
  assign queue_credit = queue_rearm && queue_owed;
  assign plan_credit = queue_rearm && !queue_owed && plan_owed && plan_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
      queue_owed <= 1'b0;
      plan_owed <= 1'b0;
      plan_taken <= 1'b0;
    end else begin
      queued <= queued + QUEUED_W'(queue_push) - QUEUED_W'(queue_pop);
      plan_taken <= owed_taken && !queue_credit;
      if (push_go) begin
        queue_owed <= 1'b1;
        owed_ahead <= queued - QUEUED_W'(queue_pop);
      end else if (queue_credit || owed_taken) begin
        queue_owed <= 1'b0;
      end else if (queue_pop) begin
        owed_ahead <= owed_ahead - 1'b1;
      end
      if (queue_pop) begin
        plan_owed <= owed_taken && !queue_credit;
      end else if (plan_rearm || plan_credit) begin
        plan_owed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_go) begin
      owed_end <= queued_end;
    end
  end

  // the detector holds from a detection to its re-arm
  accepted_push_none_owed :
  assert property (@(posedge clk) disable iff (!rst_n) push_go |-> !queue_owed || queue_credit);

  accepted_push_plan_rearmed :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_go |-> !plan_owed || plan_rearm || plan_credit);

  queue_rearm_owed :
  assert property (@(posedge clk) disable iff (!rst_n) queue_rearm |-> queue_credit || plan_credit);

  queue_rearm_at_plan_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_rearm |-> queue_rearm_index == owed_end + index_t'(REARM_LEAD) && $signed(
      $past(fft_written) - owed_end
  ) >= 0);

  plan_rearm_owed :
  assert property (@(posedge clk) disable iff (!rst_n) plan_rearm |-> plan_owed && !plan_credit);

  plan_rearm_before_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_pop |-> !plan_owed || plan_rearm || plan_credit);

endmodule
