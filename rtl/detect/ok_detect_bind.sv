bind ok_detect ok_detect_checker u_ok_detect_checker (
    .clk(clk),
    .rst_n(rst_n),
    .live_valid(live.valid),
    .detect(acq.detect),
    .fall(acq.fall),
    .timeout(acq.timeout),
    .busy(acq.busy),
    .waiting(state == WAIT),
    .rearm(acq.rearm),
    .corr_valid(acq.corr_valid),
    .burst_id(acq.burst_id),
    .burst_open(status.burst_open),
    .detector_busy(status.detector_busy),
    .detector_deciding(status.detector_deciding),
    .active_bank(cfg.active_bank),
    .active_full(cfg.active_full)
);
