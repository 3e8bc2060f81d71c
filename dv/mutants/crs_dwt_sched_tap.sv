// the window length and the slot output's copy of it count once the first readout sample has
// loaded them
bind crs_dwt_sched_view crs_mutant_tap #(
    .WIDTH(39)
) u_tap_w (
    .valid(started_reg),
    .value({
      u_sched.u_w.g_copy[0].u_copy.word_reg,
      u_sched.u_w.g_copy[1].u_copy.word_reg,
      u_sched.u_w.g_copy[2].u_copy.word_reg
    }),
    .tap()
);

bind crs_dwt_sched_view crs_mutant_tap #(
    .WIDTH(12)
) u_tap_slot_w (
    .valid(started_reg),
    .value(u_sched.slot_w_reg),
    .tap()
);

// Before the first readout sample the schedule neither drains nor gives a slot, so the window
// length is read nowhere. Induction needs this as an invariant of each copy.
module crs_dwt_sched_quiet (
    input rst_n,
    input started,
    input drain,
    input slot_valid
);

  always @(*) begin
    if (rst_n && !started) assert (!drain && !slot_valid);
  end

endmodule

bind crs_dwt_sched_view crs_dwt_sched_quiet u_quiet (
    .rst_n(rst_n),
    .started(started_reg),
    .drain(u_sched.drain),
    .slot_valid(u_sched.slot_valid_voted)
);
