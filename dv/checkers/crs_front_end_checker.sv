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
    input        fe_take_main,
    input        fe_take_alt,
    input        window_open,
    input [ 3:0] window_age,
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
  assert property (@(posedge clk) disable iff (!rst_n) !(fe_take_main && fe_take_alt));
  a_take_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_take_main || fe_take_alt) |-> window_open);
  a_window_ends :
  assert property (@(posedge clk) disable iff (!rst_n) window_open |-> window_age >= 4'd1 && window_age <= 4'd9);
  a_taken_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    fe_valid && (fe_take_main || fe_take_alt) |-> fe_sample == fe_sample_alt);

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
    .fe_take_main(fe_take_main),
    .fe_take_alt(fe_take_alt),
    .window_open(window_open),
    .window_age(window_age),
    .fe_sample_alt(fe_sample_alt)
);

bind crs_front_end_errq crs_front_end_errq_checker u_errq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .entry_valid(entry_valid)
);
