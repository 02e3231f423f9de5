bind ok_pilot ok_pilot_checker u_ok_pilot_checker (
    .clk(clk),
    .rst_n(rst_n),
    .pilot_valid(pilots.pilot_valid),
    .pilot_last(pilots.pilot_last),
    .pilot_none(pilots.pilot_none),
    .post_valid(pilots.post_valid),
    .collecting(state == COLLECT),
    .update_valid(loop_update.valid),
    .update_slip(loop_update.slip)
);
