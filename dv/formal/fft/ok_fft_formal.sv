module ok_fft_formal
  import ok_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic job_valid,
    input job_header_t job_header,
    input logic job_bubble,
    input logic job_marker,
    input logic job_antenna,
    input dero_t job_sample,
    input logic job_first,
    input logic job_last,
    input logic bins_ready,
    input mode_t [1:0] mode,
    input logic [BIN_IDX_W:0] list_rd_data
);

  logic started = 1'b0;

  ok_cfg_if cfg ();
  ok_job_if job ();
  ok_bin_if bin_stream ();

  // the proof starts in reset
  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // the two smallest sizes, so a size change is included
  always_comb begin
    assume (job_header.log2n == LOG2N_W'(LOG2N_MIN) || job_header.log2n == LOG2N_W'(LOG2N_MIN + 1));
  end

  assign cfg.mode = mode;
  assign cfg.list_rd_data = list_rd_data;
  assign job.valid = job_valid;
  assign job.header = job_header;
  assign job.bubble = job_bubble;
  assign job.marker = job_marker;
  assign job.antenna = job_antenna;
  assign job.index = '0;
  assign job.sample = job_sample;
  assign job.first = job_first;
  assign job.last = job_last;
  assign bin_stream.ready = bins_ready;

  ok_fft dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg.fft),
      .job    (job.sink),
      .bin_out(bin_stream.source)
  );

  ok_fft_flow flow (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_valid  (job.valid),
      .job_ready  (job.ready),
      .job_log2n  (job.header.log2n),
      .job_two_ant(job.header.two_ant),
      .job_bubble (job.bubble),
      .job_marker (job.marker),
      .job_first  (job.first),
      .job_last   (job.last)
  );

endmodule
