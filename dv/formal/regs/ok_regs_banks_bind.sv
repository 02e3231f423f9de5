bind ok_regs_state ok_regs_banks u_ok_regs_banks (
    .clk(clk),
    .rst_n(rst_n),
    .soft_reset(soft_reset),
    .commit_done(commit_done),
    .commit_bank(commit_bank),
    .commit_passed(commit_passed),
    .burst_open(burst_open),
    .burst_open_bank(burst_open_bank),
    .burst_close(burst_close),
    .burst_close_bank(burst_close_bank),
    .detector_busy(detector_busy),
    .state(state),
    .open_count(open_count),
    .active_bank(active_bank),
    .active_valid(active_valid),
    .active_full(active_full)
);
