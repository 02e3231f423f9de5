module ok_tb_sync_tap
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic corr_valid,
    input logic corr_first,
    input logic corr_last,
    input job_header_t corr_header,
    input logic taps_valid,
    input logic taps_ready,
    input logic taps_last,
    input logic cir_valid,
    input logic cir_ready,
    input logic cir_last,
    input logic job_valid,
    input logic job_ready,
    input logic job_first,
    input logic job_bubble,
    input logic job_marker,
    input job_header_t job_header,
    input index_t job_index,
    input logic rearm,
    input index_t rearm_index,
    input logic live_valid,
    input index_t live_index
);

  typedef enum int {
    SYNC_JOB_FIRST = 0,
    SYNC_JOB_LAST = 1,
    SYNC_TAPS_LAST = 2,
    CIR_LAST = 3,
    REFRESH_FIRST = 4,
    TAPS_HELD = 5,
    END_MARKER = 6
  } sync_event_e;

  import "DPI-C" function void tb_sync_event(
    input int kind,
    input int burst_id,
    input int word
  );

  import "DPI-C" function void tb_rearm(input int resume_index);

  import "DPI-C" function void tb_live_beat(input int sample_index);

  import "DPI-C" function void tb_data_window(
    input int burst_id,
    input int symbol_index,
    input int start
  );

  logic sync_corr;
  logic refresh_job;
  logic data_job;

  assign sync_corr = corr_valid && corr_header.job_type == JOB_SYNC_CORR;
  assign refresh_job = job_valid && job_ready && job_first && !job_bubble && !job_marker &&
      job_header.job_type == JOB_SYNC_REFRESH;
  assign data_job = job_valid && job_ready && job_first && !job_bubble && !job_marker &&
      job_header.job_type == JOB_DATA;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (sync_corr && corr_first) begin
        tb_sync_event(SYNC_JOB_FIRST, int'(corr_header.burst_id), int'(corr_header.symbol));
      end
      if (sync_corr && corr_last) begin
        tb_sync_event(SYNC_JOB_LAST, int'(corr_header.burst_id), int'(corr_header.symbol));
      end
      if (taps_valid && taps_ready && taps_last) tb_sync_event(SYNC_TAPS_LAST, 0, 0);
      if (taps_valid && !taps_ready) tb_sync_event(TAPS_HELD, 0, 0);
      if (rearm) tb_rearm(int'(rearm_index));
      if (live_valid) tb_live_beat(int'(live_index));
      if (cir_valid && cir_ready && cir_last) tb_sync_event(CIR_LAST, 0, 0);
      if (refresh_job) begin
        tb_sync_event(REFRESH_FIRST, int'(job_header.burst_id), int'(job_header.symbol));
      end
      if (job_valid && job_ready && job_marker)
        tb_sync_event(END_MARKER, int'(job_header.burst_id), 0);
      if (data_job) begin
        tb_data_window(int'(job_header.burst_id), int'(job_header.symbol), int'(job_index));
      end
    end
  end

endmodule

bind ok_ofdm_rx ok_tb_sync_tap u_tb_sync_tap (
    .clk(clk),
    .rst_n(datapath_rst_n),
    .corr_valid(corr.valid),
    .corr_first(corr.first),
    .corr_last(corr.last),
    .corr_header(corr.header),
    .taps_valid(sync_taps.valid),
    .taps_ready(sync_taps.ready),
    .taps_last(sync_taps.last),
    .cir_valid(cir_taps.valid),
    .cir_ready(cir_taps.ready),
    .cir_last(cir_taps.last),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_first(job.first),
    .job_bubble(job.bubble),
    .job_marker(job.marker),
    .job_header(job.header),
    .job_index(job.index),
    .rearm(acq.rearm),
    .rearm_index(acq.rearm_index),
    .live_valid(live.valid),
    .live_index(live.index)
);
