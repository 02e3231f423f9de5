bind ok_pilot ok_pilot_checker u_ok_pilot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pilot_valid(pilots.pilot_valid),
    .pilot_last(pilots.pilot_last),
    .pilot_none(pilots.pilot_none),
    .post_valid(pilots.post_valid),
    .collecting(!running),
    .update_valid(loop_update.valid),
    .first_pilot(first_beat),
    .sums_clear(count == '0 && freq_sum == '0 && square_sum == '0 && u_phase.phase_sum == '0
        && u_phase.moment == '0 && u_phase.reference == '0),
    .recip_taken(running && (step == ISSUE_SLOPE_K || step == ISSUE_PHASE || step == ISSUE_SLOPE)),
    .recip_busy(step == ISSUE_SLOPE ? den_busy : count_busy),
    .den_taken(running && step == TAKE_DEN),
    .den_negative(difference[DEN_W]),
    .update_slip(loop_update.slip)
);
