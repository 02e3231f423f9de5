bind ok_fft ok_fft_flow u_ok_fft_flow (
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
