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
    ok_fine_if.source fine,
    ok_status_if.framer status
);

  localparam int SUM_W = 40;

  logic corr_cmd_valid;
  logic corr_cmd_ready;
  logic corr_cmd_fine;
  job_header_t corr_cmd_header;
  index_t corr_cmd_start;
  logic [PHASE_W-1:0] corr_cmd_phase;
  logic signed [PHASE_W-1:0] corr_cmd_freq;
  logic corr_done;
  logic corr_done_poison;
  logic signed [SUM_W-1:0] lag_re;
  logic signed [SUM_W-1:0] lag_im;
  logic fft_cmd_valid;
  logic fft_cmd_ready;
  logic fft_cmd_marker;
  job_header_t fft_cmd_header;
  index_t fft_cmd_start;
  logic [PHASE_W-1:0] fft_cmd_phase;
  logic signed [PHASE_W-1:0] fft_cmd_freq;
  logic fft_done;
  logic fft_done_poison;

  logic handoff_valid;
  logic handoff;
  outcome_e outcome;
  burst_id_t acq_burst;
  logic acq_bank;
  burst_mode_t acq_mode;
  index_t search_start;
  index_t first_path;
  logic signed [PHASE_W-1:0] coarse_freq;
  logic fine_busy;
  logic fine_ready;
  logic fine_poison;
  logic signed [PHASE_W-1:0] fine_freq;
  logic [PHASE_W-1:0] fine_copy_phase;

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
      .corr_written(corr_ring.wr_index),
      .corr_cmd_valid(corr_cmd_valid),
      .corr_cmd_ready(corr_cmd_ready),
      .corr_cmd_fine(corr_cmd_fine),
      .corr_cmd_header(corr_cmd_header),
      .corr_cmd_start(corr_cmd_start),
      .corr_cmd_phase(corr_cmd_phase),
      .corr_cmd_freq(corr_cmd_freq),
      .corr_done(corr_done),
      .corr_done_poison(corr_done_poison),
      .lag_re(lag_re),
      .lag_im(lag_im),
      .handoff_valid(handoff_valid),
      .handoff(handoff),
      .outcome(outcome),
      .acq_burst(acq_burst),
      .acq_bank(acq_bank),
      .acq_mode(acq_mode),
      .search_start(search_start),
      .first_path(first_path),
      .coarse_freq(coarse_freq),
      .fine_busy(fine_busy),
      .fine_ready(fine_ready),
      .fine_poison(fine_poison),
      .fine_freq(fine_freq),
      .fine_copy_phase(fine_copy_phase)
  );

  ok_framer_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .loop_update(loop_update),
      .fine(fine),
      .status(status),
      .rearm(acq.rearm),
      .handoff_valid(handoff_valid),
      .handoff(handoff),
      .outcome(outcome),
      .acq_burst(acq_burst),
      .acq_bank(acq_bank),
      .acq_mode(acq_mode),
      .search_start(search_start),
      .first_path(first_path),
      .coarse_freq(coarse_freq),
      .fine_busy(fine_busy),
      .fine_ready(fine_ready),
      .fine_poison(fine_poison),
      .fine_freq(fine_freq),
      .fine_copy_phase(fine_copy_phase),
      .fft_written(fft_ring.wr_index),
      .fft_cmd_valid(fft_cmd_valid),
      .fft_cmd_ready(fft_cmd_ready),
      .fft_cmd_marker(fft_cmd_marker),
      .fft_cmd_header(fft_cmd_header),
      .fft_cmd_start(fft_cmd_start),
      .fft_cmd_phase(fft_cmd_phase),
      .fft_cmd_freq(fft_cmd_freq),
      .fft_done(fft_done),
      .fft_done_poison(fft_done_poison)
  );

  ok_framer_corr_feeder #(
      .SUM_W(SUM_W)
  ) u_corr_feeder (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(corr_cmd_valid),
      .cmd_ready(corr_cmd_ready),
      .cmd_fine(corr_cmd_fine),
      .cmd_header(corr_cmd_header),
      .cmd_start(corr_cmd_start),
      .cmd_phase(corr_cmd_phase),
      .cmd_freq(corr_cmd_freq),
      .done(corr_done),
      .done_poison(corr_done_poison),
      .lag_re(lag_re),
      .lag_im(lag_im),
      .ring(corr_ring),
      .corr(corr)
  );

  ok_framer_fft_feeder u_fft_feeder (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_valid(fft_cmd_valid),
      .cmd_ready(fft_cmd_ready),
      .cmd_marker(fft_cmd_marker),
      .cmd_header(fft_cmd_header),
      .cmd_start(fft_cmd_start),
      .cmd_phase(fft_cmd_phase),
      .cmd_freq(fft_cmd_freq),
      .done(fft_done),
      .done_poison(fft_done_poison),
      .ring(fft_ring),
      .job(job)
  );

  // sync refresh taps are not used yet, so they are accepted and dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic cir_beat;
  /* verilator lint_on UNUSEDSIGNAL */

  assign cir.ready = 1'b1;
  assign cir_beat  = cir.valid || cir.last || |cir.header || |cir.tap || |cir.value;

endmodule
