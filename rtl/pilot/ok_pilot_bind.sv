bind ok_pilot ok_pilot_checker u_ok_pilot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pilot_valid(pilots.pilot_valid),
    .pilot_last(pilots.pilot_last),
    .pilot_none(pilots.pilot_none),
    .post_valid(pilots.post_valid),
    .collecting(state == COLLECT),
    .update_valid(loop_update.valid),
    .first_pilot(first_beat),
    .sums_clear(count == '0 && offset_sum == '0 && sum_re == '0 && sum_im == '0 && cross_re == '0
        && cross_im == '0),
    .quotient_taken(cordic_out_valid && (state == PHASE || state == ANGLES && have_sum_angle && sloped)),
    .divide_busy(divide_busy || divide_start),
    .update_slip(loop_update.slip)
);
