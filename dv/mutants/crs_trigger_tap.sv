// the candidate's time counts while a candidate is open, and the hit that opens one loads it
bind crs_trigger crs_mutant_tap #(
    .WIDTH(TIME_W)
) u_tap_time (
    .valid(cand_open_reg),
    .value(cand_time_reg),
    .tap()
);
