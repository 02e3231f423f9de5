module ok_framer
  import ok_pkg::*;
  import ok_framer_pkg::*;
(
    input logic clk,
    input logic rst_n,
    ok_cfg_if.reader cfg,
    ok_acq_if.framer acq,
    ok_phase_if.sink coarse,
    ok_phase_if.sink loop_update,
    ok_ring_rd_if.reader fft_ring,
    ok_ring_rd_if.reader corr_ring,
    ok_corr_if.source corr,
    ok_timing_if.sink timing,
    ok_tap_if.sink cir,
    ok_job_if.source job,
    ok_status_if.framer status
);

  localparam int SUM_W = 40;

  logic acq_cmd_valid;
  logic acq_cmd_ready;
  job_header_t acq_cmd_header;
  index_t acq_cmd_start;
  logic signed [PHASE_W-1:0] acq_cmd_freq;
  logic pass_decide;
  logic pass_go;
  index_t window_first;
  index_t window_last;
  logic search_done;
  logic search_poison;
  logic acq_rearm;
  logic plan_rearm;
  index_t acq_rearm_index;
  index_t plan_rearm_index;
  logic pass_ready;
  logic pass_decided;
  logic pass_may_start;
  logic corr_done;
  logic corr_done_poison;
  logic sync_cmd_valid;
  logic sync_cmd_ready;
  logic sync_result_owed;
  job_header_t sync_cmd_header;
  index_t sync_cmd_start;
  logic [RING_COUNT_W-1:0] sync_cmd_count;
  logic [PHASE_W-1:0] sync_cmd_phase;
  logic signed [PHASE_W-1:0] sync_cmd_freq;
  logic sync_may_start;
  logic sync_read_ready;
  logic sync_done;
  logic sync_running;
  logic sync_left;
  logic pass_deadline;
  logic signed [SUM_W-1:0] lag_re;
  logic signed [SUM_W-1:0] lag_im;
  logic fft_cmd_valid;
  logic fft_cmd_ready;
  logic fft_cmd_marker;
  logic fft_cmd_refresh;
  job_header_t fft_cmd_header;
  index_t fft_cmd_start;
  logic [PHASE_W-1:0] fft_cmd_phase;
  logic signed [PHASE_W-1:0] fft_cmd_freq;
  logic fft_done;
  logic fft_poisoned;
  logic tap_antenna;
  logic [$clog2(CIR_TAPS)-1:0] tap_index;
  dero_t tap_value;

  logic acq_handoff_valid;
  logic acq_handoff;
  handover_t acq_handoff_burst;
  logic handoff_valid;
  logic handoff;
  handover_t handoff_burst;
  logic handoff_rearmed;
  logic queue_rearm;
  index_t queue_rearm_index;
  logic plan_open;
  burst_id_t plan_burst;
  logic sync_clear;
  logic sync_request;
  job_header_t sync_header;
  index_t sync_start;
  logic [RING_COUNT_W-1:0] sync_count;
  logic [PHASE_W-1:0] sync_phase;
  logic signed [PHASE_W-1:0] sync_freq;
  logic sync_pending;
  logic result_valid;
  logic [NSYM_W-1:0] result_word;
  logic result_found;
  logic signed [7:0] result_shift;
  logic result_pop;
  logic set_valid;
  burst_id_t set_burst;
  logic [NSYM_W-1:0] set_word;
  logic set_release;

  ok_framer_acq #(
      .SUM_W(SUM_W)
  ) u_acq (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .coarse(coarse),
      .timing(timing),
      .detect(acq.detect),
      .detect_index(acq.detect_index),
      .detect_burst(acq.burst_id),
      .detect_bank(acq.bank),
      .fall(acq.fall),
      .fall_index(acq.fall_index),
      .timeout(acq.timeout),
      .timeout_index(acq.corr_index),
      .coarse_reject(acq.coarse_reject),
      .coarse_reject_id(acq.coarse_reject_id),
      .corr_written(corr_ring.wr_index),
      .corr_cmd_valid(acq_cmd_valid),
      .corr_cmd_ready(acq_cmd_ready),
      .corr_cmd_header(acq_cmd_header),
      .corr_cmd_start(acq_cmd_start),
      .corr_cmd_freq(acq_cmd_freq),
      .pass_decide(pass_decide),
      .pass_go(pass_go),
      .window_first(window_first),
      .window_last(window_last),
      .search_done(search_done),
      .search_poison(search_poison),
      .corr_done(corr_done),
      .corr_done_poison(corr_done_poison),
      .lag_re(lag_re),
      .lag_im(lag_im),
      .handoff_valid(acq_handoff_valid),
      .handoff(acq_handoff),
      .handoff_burst(acq_handoff_burst),
      .rearm(acq_rearm),
      .rearm_index(acq_rearm_index)
  );

  ok_framer_handover u_handover (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(acq_handoff_valid),
      .in_ready(acq_handoff),
      .in_burst(acq_handoff_burst),
      .out_valid(handoff_valid),
      .out_ready(handoff),
      .out_burst(handoff_burst),
      .out_rearmed(handoff_rearmed),
      .written(fft_ring.wr_index),
      .rearm(queue_rearm),
      .rearm_index(queue_rearm_index)
  );

  ok_framer_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .loop_update(loop_update),
      .status(status),
      .rearm(plan_rearm),
      .rearm_index(plan_rearm_index),
      .handoff_valid(handoff_valid),
      .handoff(handoff),
      .handoff_burst(handoff_burst),
      .handoff_rearmed(handoff_rearmed),
      .fft_written(fft_ring.wr_index),
      .fft_cmd_valid(fft_cmd_valid),
      .fft_cmd_ready(fft_cmd_ready),
      .fft_cmd_marker(fft_cmd_marker),
      .fft_cmd_refresh(fft_cmd_refresh),
      .fft_cmd_header(fft_cmd_header),
      .fft_cmd_start(fft_cmd_start),
      .fft_cmd_phase(fft_cmd_phase),
      .fft_cmd_freq(fft_cmd_freq),
      .fft_done(fft_done),
      .fft_poisoned(fft_poisoned),
      .open(plan_open),
      .open_burst(plan_burst),
      .sync_clear(sync_clear),
      .sync_request(sync_request),
      .sync_header(sync_header),
      .sync_start(sync_start),
      .sync_count(sync_count),
      .sync_phase(sync_phase),
      .sync_freq(sync_freq),
      .sync_pending(sync_pending),
      .sync_running(sync_running),
      .sync_owed(sync_result_owed),
      .result_valid(result_valid),
      .result_word(result_word),
      .result_found(result_found),
      .result_shift(result_shift),
      .result_pop(result_pop),
      .set_valid(set_valid),
      .set_burst(set_burst),
      .set_word(set_word),
      .set_release(set_release)
  );

  ok_framer_sync u_sync (
      .clk(clk),
      .rst_n(rst_n),
      .timing(timing),
      .cir(cir),
      .burst(plan_burst),
      .open(plan_open),
      .clear(sync_clear),
      .request(sync_request),
      .request_header(sync_header),
      .request_start(sync_start),
      .request_count(sync_count),
      .request_phase(sync_phase),
      .request_freq(sync_freq),
      .pending(sync_pending),
      .result_owed(sync_result_owed),
      .corr_written(corr_ring.wr_index),
      .cmd_valid(sync_cmd_valid),
      .cmd_ready(sync_cmd_ready),
      .cmd_header(sync_cmd_header),
      .cmd_start(sync_cmd_start),
      .cmd_count(sync_cmd_count),
      .cmd_phase(sync_cmd_phase),
      .cmd_freq(sync_cmd_freq),
      .result_valid(result_valid),
      .result_word(result_word),
      .result_found(result_found),
      .result_shift(result_shift),
      .result_pop(result_pop),
      .set_valid(set_valid),
      .set_burst(set_burst),
      .set_word(set_word),
      .set_release(set_release),
      .tap_antenna(tap_antenna),
      .tap_index(tap_index),
      .tap_value(tap_value)
  );

  // sync jobs the burst in the plan half has still to issue, word w after data symbol (w + 1)K - 1
  // while that lies before the last
  logic words_on;
  logic [NSYM_W:0] word_end;
  logic [NSYM_W:0] word_stop;
  logic [SYNC_PERIOD_W-1:0] word_period;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_on <= 1'b0;
    end else if (handoff) begin
      words_on <= handoff_burst.outcome == OUTCOME_GO && handoff_burst.mode.sync_len != '0 &&
          handoff_burst.mode.sync_period != '0;
      word_period <= handoff_burst.mode.sync_period;
      word_end <= (NSYM_W + 1)'(handoff_burst.mode.sync_period);
      word_stop <= (NSYM_W + 1)'(handoff_burst.mode.nsym);
    end else if (sync_cmd_valid && sync_cmd_ready) begin
      word_end <= word_end + (NSYM_W + 1)'(word_period);
    end
  end

  assign sync_left = plan_open && !sync_clear && words_on && word_end < word_stop;

  // the pass holds back for those jobs only until sample c0 + N/2 has arrived, from where it still
  // catches up with the stream before its search ends
  index_t deadline_distance;

  ok_framer_distance u_pass_deadline (
      .minuend(corr_ring.wr_index),
      .subtrahend(acq_cmd_start),
      .addend(~(length_of(acq_cmd_header.log2n) >> 1)),
      .distance(deadline_distance)
  );

  always_ff @(posedge clk) begin
    pass_deadline <= !deadline_distance[INDEX_W-1];
  end

  // A pass starts only with no sync job waiting, running or owed, so a sync job goes ahead of a
  // waiting pass. A sync job starts once no result is owed, on an idle feeder or inside a pass whose
  // search result has been taken, because the fine timing unit takes one job at a time.
  assign pass_may_start = !sync_cmd_valid && !sync_running && !sync_result_owed &&
      (!sync_left || pass_deadline);
  assign sync_may_start = (pass_ready || pass_decided) && !sync_running && !sync_result_owed;
  assign acq_cmd_ready = pass_ready && pass_may_start;
  assign sync_cmd_ready = sync_read_ready && sync_may_start;

  // the plan half re-arms at a plan end or an abort, the hand-over queue at the plan end of a
  // burst still waiting for the plan half, and the acquisition half after its own outcomes
  assign acq.rearm = plan_rearm || queue_rearm || acq_rearm;
  assign acq.rearm_index = plan_rearm ? plan_rearm_index
      : queue_rearm ? queue_rearm_index : acq_rearm_index;

  // a sync job that has started runs to its last beat, alone or inside a pass
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_running <= 1'b0;
    end else if (sync_cmd_valid && sync_cmd_ready) begin
      sync_running <= 1'b1;
    end else if (sync_done) begin
      sync_running <= 1'b0;
    end
  end

  ok_framer_corr_feeder #(
      .SUM_W(SUM_W)
  ) u_corr_feeder (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(acq_cmd_valid && pass_may_start),
      .cmd_ready(pass_ready),
      .cmd_header(acq_cmd_header),
      .cmd_start(acq_cmd_start),
      .cmd_freq(acq_cmd_freq),
      .decide(pass_decide),
      .decide_go(pass_go),
      .window_first(window_first),
      .window_last(window_last),
      .pass_decided(pass_decided),
      .search_done(search_done),
      .search_poison(search_poison),
      .done(corr_done),
      .done_poison(corr_done_poison),
      .lag_re(lag_re),
      .lag_im(lag_im),
      .sync_valid(sync_cmd_valid && sync_may_start),
      .sync_ready(sync_read_ready),
      .sync_header(sync_cmd_header),
      .sync_start(sync_cmd_start),
      .sync_count(sync_cmd_count),
      .sync_phase(sync_cmd_phase),
      .sync_freq(sync_cmd_freq),
      .sync_done(sync_done),
      .ring(corr_ring),
      .corr(corr)
  );

  ok_framer_fft_feeder u_fft_feeder (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(fft_cmd_valid),
      .cmd_ready(fft_cmd_ready),
      .cmd_marker(fft_cmd_marker),
      .cmd_refresh(fft_cmd_refresh),
      .cmd_header(fft_cmd_header),
      .cmd_start(fft_cmd_start),
      .cmd_phase(fft_cmd_phase),
      .cmd_freq(fft_cmd_freq),
      .done(fft_done),
      .poisoned(fft_poisoned),
      .tap_antenna(tap_antenna),
      .tap_index(tap_index),
      .tap_value(tap_value),
      .ring(fft_ring),
      .job(job)
  );

endmodule
