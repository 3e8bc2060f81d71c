module crs_feature_checker (
    input        clk,
    input        rst_n,
    input        rd_valid,
    input [ 3:0] rd_channel,
    input [10:0] rd_frame,
    input        rd_first,
    input        rd_last,
    input        thr_rd_valid,
    input        tree_ready,
    input        feat_ready,
    input        fv_valid,
    input [ 5:0] fv_index,
    input        fv_last,
    input [ 1:0] state_reg,
    input        init_busy,
    input        mem_rd_valid,
    input        send_issue,
    input        s1_valid_reg,
    input [ 3:0] s1_channel_reg,
    input        s2_valid_reg,
    input [ 3:0] s2_channel_reg,
    input        s3_valid_reg,
    input [ 3:0] s3_channel_reg
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COLLECT = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_SEND = 2'd3;

  reg       stream_open_reg;
  reg [3:0] next_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_open_reg  <= 1'b0;
      next_channel_reg <= 4'd0;
    end else if (rd_valid) begin
      stream_open_reg  <= ~rd_last;
      next_channel_reg <= rd_channel + 4'd1;
    end
  end

  // readout stream
  a_first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_first |-> feat_ready)
  else $error("crs_feature: readout started while feat_ready was low");

  a_samples_inside_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_first |-> state_reg == ST_COLLECT)
  else $error("crs_feature: sample outside an event");

  a_first_at_frame_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && rd_first |-> rd_frame == 11'd0 && rd_channel == 4'd0)
  else $error("crs_feature: first sample is not frame 0 of channel 0");

  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && stream_open_reg |-> rd_channel == next_channel_reg)
  else $error("crs_feature: channel %0d out of order, %0d expected", rd_channel, next_channel_reg);

  a_last_is_channel_15 :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_last |-> rd_channel == 4'd15)
  else $error("crs_feature: last sample is not channel 15");

  a_threshold_follows_samples :
  assert property (@(posedge clk) disable iff (!rst_n) thr_rd_valid |-> rd_valid)
  else $error("crs_feature: threshold read without a sample");

  // channel state memory
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !mem_rd_valid && !s3_valid_reg)
  else $error("crs_feature: state memory used during its init sweep");

  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rd_valid && !send_issue |->
      !(s1_valid_reg && s1_channel_reg == rd_channel) &&
      !(s2_valid_reg && s2_channel_reg == rd_channel) &&
      !(s3_valid_reg && s3_channel_reg == rd_channel))
  else $error("crs_feature: channel %0d read while its update is in flight", rd_channel);

  a_send_after_updates :
  assert property (@(posedge clk) disable iff (!rst_n) send_issue |-> !s3_valid_reg && !s2_valid_reg)
  else $error("crs_feature: vector read while samples are still updating");

  // vector stream
  a_feat_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) feat_ready |-> state_reg == ST_IDLE)
  else $error("crs_feature: feat_ready high with an event in flight");

  a_feat_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid && rd_first |=> !feat_ready)
  else $error("crs_feature: feat_ready still high after the first sample");

  a_send_on_tree_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == ST_WAIT ##1 state_reg == ST_SEND |-> $past(
      tree_ready
  ))
  else $error("crs_feature: vector started without tree_ready");

  a_vector_in_send :
  assert property (@(posedge clk) disable iff (!rst_n) fv_valid |-> state_reg == ST_SEND)
  else $error("crs_feature: vector entry outside the send state");

  a_vector_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) fv_valid && !$past(
      fv_valid
  ) |-> fv_index == 6'd0)
  else $error("crs_feature: vector started at entry %0d", fv_index);

  a_vector_continuous :
  assert property (@(posedge clk) disable iff (!rst_n)
      fv_valid && !fv_last |=> fv_valid && fv_index == $past(
      fv_index
  ) + 6'd1)
  else $error("crs_feature: vector entries not consecutive");

  a_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fv_valid |-> fv_last == (fv_index == 6'd63))
  else $error("crs_feature: fv_last on entry %0d", fv_index);

  a_ready_after_vector :
  assert property (@(posedge clk) disable iff (!rst_n) fv_valid && fv_last |=> state_reg == ST_IDLE)
  else $error("crs_feature: event not closed after its vector");

endmodule

bind crs_feature crs_feature_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_valid      (rd_valid),
    .rd_channel    (rd_channel),
    .rd_frame      (rd_frame),
    .rd_first      (rd_first),
    .rd_last       (rd_last),
    .thr_rd_valid  (thr_rd_valid),
    .tree_ready    (tree_ready),
    .feat_ready    (feat_ready),
    .fv_valid      (fv_valid),
    .fv_index      (fv_index),
    .fv_last       (fv_last),
    .state_reg     (state_reg),
    .init_busy     (init_busy),
    .mem_rd_valid  (mem_rd_valid),
    .send_issue    (send_issue),
    .s1_valid_reg  (s1_valid_reg),
    .s1_channel_reg(s1_channel_reg),
    .s2_valid_reg  (s2_valid_reg),
    .s2_channel_reg(s2_channel_reg),
    .s3_valid_reg  (s3_valid_reg),
    .s3_channel_reg(s3_channel_reg)
);
