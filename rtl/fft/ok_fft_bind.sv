bind ok_fft ok_fft_checker #(
    .SLOTS(SLOTS)
) u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .job_valid(job.valid),
    .job_ready(job.ready),
    .job_header(job.header),
    .job_bubble(job.bubble),
    .job_marker(job.marker),
    .job_sample(job.sample),
    .job_first(job.first),
    .job_last(job.last),
    .bin_valid(\bins .valid),
    .bin_ready(\bins .ready),
    .bin_header(\bins .header),
    .bin_marker(\bins .marker),
    .bin_kind(\bins .kind),
    .bin_number(\bins .bin),
    .bin_pilot_negative(\bins .pilot_negative),
    .bin_data(\bins .data),
    .bin_first(\bins .first),
    .bin_last(\bins .last),
    .adv(adv),
    .clear(clear),
    .engine_ready(engine_ready),
    .writing(writing),
    .slot_state(u_reorder.slot_state),
    .ram_en(u_reorder.ram_en),
    .ram_we(u_reorder.ram_we),
    .queue_push(u_reorder.accept_job || u_reorder.accept_marker),
    .queue_ready(u_reorder.queue_ready),
    .out_push(u_reorder.out_push),
    .out_ready(u_reorder.out_ready),
    .reserve_slot(u_reorder.reserve_slot),
    .line_count({
      u_engine.u_pair4.u_first.g_ram.u_line.ahead_count,
      u_engine.u_pair4.u_second.g_ram.u_line.ahead_count,
      u_engine.u_pair3.u_first.g_ram.u_line.ahead_count,
      u_engine.u_pair3.u_second.g_ram.u_line.ahead_count
    }),
    .line_arrive({
      u_engine.u_pair4.u_first.g_ram.u_line.arrive,
      u_engine.u_pair4.u_second.g_ram.u_line.arrive,
      u_engine.u_pair3.u_first.g_ram.u_line.arrive,
      u_engine.u_pair3.u_second.g_ram.u_line.arrive
    })
);
