module crs_front_end_checker (
    input        clk,
    input        rst_n,
    input        keep,
    input        fe_ready,
    input        fe_valid,
    input [ 3:0] fe_channel,
    input [13:0] fe_sample,
    input        fe_clip,
    input        fe_frame_start,
    input [31:0] fe_seq,
    input        fe_ue_valid,
    input [ 3:0] fe_ue_channel,
    input        wd_fire,
    input        cnt_watchdog,
    input        cnt_frame_error,
    input        ms_wr_valid,
    input        filter_wr_valid,
    input [ 8:0] take_main_next,
    input [ 8:0] take_alt_next,
    input [ 3:0] fe_take_main,
    input [ 4:0] fe_take_alt,
    input [ 8:0] flight_undecided,
    input [35:0] flight_ages,
    input [13:0] fe_sample_alt
);

  logic        seen_word;
  logic [31:0] last_seq;
  logic [ 3:0] last_channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_word <= 1'b0;
    end else if (fe_valid) begin
      seen_word    <= 1'b1;
      last_seq     <= fe_seq;
      last_channel <= fe_channel;
    end
  end

  // state arrays
  a_no_read_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) keep |-> fe_ready);
  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) (ms_wr_valid || filter_wr_valid) |-> fe_ready);

  // output stream
  a_start_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) fe_frame_start |-> fe_valid);
  a_ue_with_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_ue_valid |-> fe_valid && fe_ue_channel == fe_channel);
  a_wd_alone :
  assert property (@(posedge clk) disable iff (!rst_n) wd_fire |-> !fe_valid);
  a_wd_counted :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_watchdog == wd_fire);
  a_frame_error_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_frame_error |-> fe_frame_start || wd_fire);
  a_first_word_starts :
  assert property (@(posedge clk) disable iff (!rst_n) fe_valid && !seen_word |-> fe_frame_start && fe_seq == 0);
  a_seq_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_valid && seen_word |-> (fe_frame_start ? fe_seq == last_seq + 1 : fe_seq == last_seq));
  a_channels_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_valid && seen_word && !fe_frame_start |-> fe_channel > last_channel);
  // pending apply
  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) (take_main_next & take_alt_next) == 9'd0);
  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((take_main_next[8:1] | take_alt_next[8:1]) & ~flight_undecided[7:0]) == 8'd0);
  genvar stage;
  for (stage = 0; stage < 9; stage++) begin : g_stage
    // a word undecided at a stage is younger than its frame's last countable age
    a_young :
    assert property (@(posedge clk) disable iff (!rst_n)
      flight_undecided[stage] |-> flight_ages[4*stage+:4] >= 4'(stage + 1) && flight_ages[4*stage+:4] <= 4'd9);
  end
  a_taken_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_valid && (fe_take_main[0] || fe_take_alt[0]) |-> fe_sample == fe_sample_alt);

  a_clip_on_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_valid && fe_clip |-> fe_sample == 14'h2000 || fe_sample == 14'h1FFF);

endmodule

module crs_front_end_errq_checker (
    input       clk,
    input       rst_n,
    input [3:0] entry_valid
);

  a_error_queue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(entry_valid) <= 3);

endmodule

bind crs_front_end crs_front_end_checker u_front_end_checker (
    .clk(clk),
    .rst_n(rst_n),
    .keep(keep),
    .fe_ready(fe_ready),
    .fe_valid(fe_valid),
    .fe_channel(fe_channel),
    .fe_sample(fe_sample),
    .fe_clip(fe_clip),
    .fe_frame_start(fe_frame_start),
    .fe_seq(fe_seq),
    .fe_ue_valid(fe_ue_valid),
    .fe_ue_channel(fe_ue_channel),
    .wd_fire(wd_fire),
    .cnt_watchdog(cnt_watchdog),
    .cnt_frame_error(cnt_frame_error),
    .ms_wr_valid(ms_wr_valid),
    .filter_wr_valid(filter_wr_valid),
    .take_main_next(take_main_next),
    .take_alt_next(take_alt_next),
    .fe_take_main(fe_take_main),
    .fe_take_alt(fe_take_alt),
    .flight_undecided(flight_undecided),
    .flight_ages({flight_age[8], flight_age[7], flight_age[6], flight_age[5], flight_age[4],
                  flight_age[3], flight_age[2], flight_age[1], flight_age[0]}),
    .fe_sample_alt(fe_sample_alt)
);

bind crs_front_end_errq crs_front_end_errq_checker u_errq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid(entry_valid)
);
