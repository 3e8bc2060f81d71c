module crs_feature_checker (
    input        clk,
    input        rst_n,
    input        event_clear,
    input        rd_valid,
    input [ 3:0] rd_channel,
    input [10:0] rd_frame,
    input        rd_first,
    input        rd_last,
    input        rd_ue,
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

  // set by a testbench while a flipped control register and its event clear are in flight
  bit control_upset = 1'b0;

  // an event clear leaves the unit idle with no vector entry in the next cycle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !fv_valid)
  else $error("crs_feature: vector entry after an event clear");

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_COLLECT = 2'd1;
  localparam [1:0] ST_WAIT = 2'd2;
  localparam [1:0] ST_SEND = 2'd3;

  reg       stream_open_reg;
  reg [3:0] next_channel_reg;

  // a clear ends the readout without a last sample, so the stream closes with it
  always @(posedge clk) begin
    if (!rst_n || event_clear) begin
      stream_open_reg  <= 1'b0;
      next_channel_reg <= 4'd0;
    end else if (rd_valid) begin
      stream_open_reg  <= ~rd_last;
      next_channel_reg <= rd_channel + 4'd1;
    end
  end

  // readout stream
  a_first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) rd_valid && rd_first |-> feat_ready)
  else $error("crs_feature: readout started while feat_ready was low");

  a_samples_inside_event :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      rd_valid && !rd_first |-> state_reg == ST_COLLECT)
  else $error("crs_feature: sample outside an event");

  a_first_at_frame_zero :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      rd_valid && rd_first |-> rd_frame == 11'd0 && rd_channel == 4'd0)
  else $error("crs_feature: first sample is not frame 0 of channel 0");

  // an early end gives its last sample on the channel where the readout stopped
  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      rd_valid && stream_open_reg && !(rd_last && rd_ue) |-> rd_channel == next_channel_reg)
  else $error("crs_feature: channel %0d out of order, %0d expected", rd_channel, next_channel_reg);

  // a readout ended by its bound or checks gives its last sample early, marked uncorrectable
  a_last_is_channel_15 :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      rd_valid && rd_last && !rd_ue |-> rd_channel == 4'd15)
  else $error("crs_feature: last sample is not channel 15");

  a_threshold_follows_samples :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) thr_rd_valid |-> rd_valid)
  else $error("crs_feature: threshold read without a sample");

  // channel state memory
  a_no_access_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) init_busy |-> !mem_rd_valid && !s3_valid_reg)
  else $error("crs_feature: state memory used during its init sweep");

  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      mem_rd_valid && !send_issue && !(rd_valid && rd_last && rd_ue) |->
      !(s1_valid_reg && s1_channel_reg == rd_channel) &&
      !(s2_valid_reg && s2_channel_reg == rd_channel) &&
      !(s3_valid_reg && s3_channel_reg == rd_channel))
  else $error("crs_feature: channel %0d read while its update is in flight", rd_channel);

  a_send_after_updates :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) send_issue |-> !s3_valid_reg && !s2_valid_reg)
  else $error("crs_feature: vector read while samples are still updating");

  // vector stream
  a_feat_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) feat_ready |-> state_reg == ST_IDLE)
  else $error("crs_feature: feat_ready high with an event in flight");

  a_feat_ready_drops :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) rd_valid && rd_first |=> !feat_ready)
  else $error("crs_feature: feat_ready still high after the first sample");

  a_send_on_tree_ready :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      state_reg == ST_WAIT ##1 state_reg == ST_SEND |-> $past(
      tree_ready
  ))
  else $error("crs_feature: vector started without tree_ready");

  a_vector_in_send :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) fv_valid |-> state_reg == ST_SEND)
  else $error("crs_feature: vector entry outside the send state");

  a_vector_starts_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) fv_valid && !$past(
      fv_valid
  ) |-> fv_index == 6'd0)
  else $error("crs_feature: vector started at entry %0d", fv_index);

  a_vector_continuous :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      fv_valid && !fv_last && !event_clear |=> fv_valid && fv_index == $past(
      fv_index
  ) + 6'd1)
  else $error("crs_feature: vector entries not consecutive");

  a_last_entry :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) fv_valid |-> fv_last == (fv_index == 6'd63))
  else $error("crs_feature: fv_last on entry %0d", fv_index);

  a_ready_after_vector :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) fv_valid && fv_last |=> state_reg == ST_IDLE)
  else $error("crs_feature: event not closed after its vector");

endmodule

bind crs_feature crs_feature_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .event_clear   (event_clear),
    .rd_valid      (rd_valid),
    .rd_channel    (rd_channel),
    .rd_frame      (rd_frame),
    .rd_first      (rd_first),
    .rd_last       (rd_last),
    .rd_ue         (rd_ue),
    .thr_rd_valid  (thr_rd_valid),
    .tree_ready    (tree_ready),
    .feat_ready    (feat_ready),
    .fv_valid      (fv_valid),
    .fv_index      (fv_index),
    .fv_last       (fv_last),
    .state_reg     (state),
    .init_busy     (init_busy),
    .mem_rd_valid  (mem_rd_valid),
    .send_issue    (send_issue),
    .s1_valid_reg  (s1_valid),
    .s1_channel_reg(s1_channel_reg),
    .s2_valid_reg  (s2_valid),
    .s2_channel_reg(s2_channel_reg),
    .s3_valid_reg  (s3_valid),
    .s3_channel_reg(s3_channel_reg)
);

module crs_feature_energy_checker (
    input        clk,
    input        rst_n,
    input        event_clear,
    input        event_start,
    input        samples_done,
    input        slot_last,
    input        c97_valid,
    input [ 3:0] c97_channel,
    input [ 2:0] c97_band,
    input        a5_valid,
    input        c97_done,
    input        init_busy,
    input [ 1:0] s1_valid_reg,
    input [ 3:0] s1_channel_reg,
    input [ 2:0] s1_band_reg,
    input [63:0] s1_lanes_reg,
    input [ 1:0] s2_valid_reg,
    input [ 3:0] s2_channel_reg,
    input [ 2:0] s2_band_reg,
    input [ 1:0] s3_valid_reg,
    input [ 3:0] s3_channel_reg,
    input [ 2:0] s3_band_reg,
    input [ 1:0] s4_valid_reg,
    input [ 3:0] s4_channel_reg,
    input [ 2:0] s4_band_reg,
    input [ 1:0] s5_valid_reg,
    input [ 3:0] s5_channel_reg,
    input [ 2:0] s5_band_reg,
    input [ 1:0] s6_valid_reg,
    input [ 3:0] s6_channel_reg,
    input [ 2:0] s6_band_reg,
    input [ 2:0] pass_state_reg,
    input        samples_seen_reg,
    input        done_seen_reg,
    input        waiting,
    input        energy_ready,
    input        flag_check,
    input [11:0] written_ce,
    input [11:0] written_ue,
    input [95:0] written_set,
    input [95:0] written_fixed,
    input        flag_report_valid,
    input        flag_report_ue,
    input [11:0] flag_unlogged
);

  // set by a testbench while a flipped control register and its event clear are in flight
  bit control_upset = 1'b0;

  localparam [2:0] PASS_IDLE = 3'd0;
  localparam [2:0] PASS_READ = 3'd1;
  localparam [2:0] BAND_D5 = 3'd4;
  localparam [15:0] RAIL_HIGH = 16'h7FFF;
  localparam [15:0] RAIL_LOW = 16'h8000;

  function automatic logic at_rail(input logic [15:0] lane);
    return lane == RAIL_HIGH || lane == RAIL_LOW;
  endfunction

  // An update meets an update of the same accumulator still in the pipeline. The stages go in
  // as arguments, because an assertion samples those but not what a function reads itself.
  // A stage's fields are compared only under its valid, which reset clears, so fields still X
  // from the start match nothing, while an unknown field of a valid stage counts as a match.
  function automatic logic in_flight(input logic [5:0] valid, input logic [23:0] channels,
                                     input logic [17:0] bands, input logic [3:0] channel,
                                     input logic [2:0] band, input logic match_band);
    logic found = 1'b0;
    logic match;
    for (int i = 0; i < 6; i++) begin
      if (valid[i]) begin
        match = channels[4*i+:4] == channel && (!match_band || bands[3*i+:3] == band);
        if (match !== 1'b0) found = 1'b1;
      end
    end
    return found;
  endfunction

  wire [23:0] stage_channels = {
    s6_channel_reg, s5_channel_reg, s4_channel_reg, s3_channel_reg, s2_channel_reg, s1_channel_reg
  };
  wire [17:0] stage_bands = {
    s6_band_reg, s5_band_reg, s4_band_reg, s3_band_reg, s2_band_reg, s1_band_reg
  };
  wire [5:0] stage_detail_valid = {
    s6_valid_reg[0], s5_valid_reg[0], s4_valid_reg[0], s3_valid_reg[0], s2_valid_reg[0], s1_valid_reg[0]
  };
  wire [5:0] stage_a5_valid = {
    s6_valid_reg[1], s5_valid_reg[1], s4_valid_reg[1], s3_valid_reg[1], s2_valid_reg[1], s1_valid_reg[1]
  };

  // input stream
  a_detail_band :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_valid |-> c97_band <= BAND_D5)
  else $error("crs_feature_energy: detail coefficient of band %0d", c97_band);

  a_a5_with_d5 :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      a5_valid |-> c97_valid && c97_band == BAND_D5)
  else $error("crs_feature_energy: A5 coefficient without the D5 coefficient of its channel");

  a_no_coefficient_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) init_busy |-> !c97_valid && !a5_valid)
  else $error("crs_feature_energy: coefficient during the accumulator init sweep");

  a_no_coefficient_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      (c97_valid || a5_valid) |-> !done_seen_reg && pass_state_reg == PASS_IDLE)
  else $error("crs_feature_energy: coefficient after c97_done or during the pass");

  a_one_done_per_event :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_done |-> !done_seen_reg)
  else $error("crs_feature_energy: second c97_done in one event");

  a_one_samples_done_per_event :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) samples_done |-> !samples_seen_reg)
  else $error("crs_feature_energy: second end of samples in one event");

  // read-modify-write spacing
  a_detail_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      c97_valid |-> !in_flight(stage_detail_valid, stage_channels, stage_bands, c97_channel, c97_band, 1'b1))
  else
    $error(
        "crs_feature_energy: channel %0d band %0d updated again within the pipeline",
        c97_channel,
        c97_band
    );

  a_a5_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      a5_valid |-> !in_flight(stage_a5_valid, stage_channels, stage_bands, c97_channel, BAND_D5, 1'b0))
  else $error("crs_feature_energy: channel %0d A5 updated again within the pipeline", c97_channel);

  // lanes
  a_detail_lanes_unsaturated :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) s1_valid_reg[0] |-> !at_rail(
      s1_lanes_reg[15:0]
  ) && !at_rail(
      s1_lanes_reg[31:16]
  ))
  else $error("crs_feature_energy: detail lane at its rail (%h)", s1_lanes_reg[31:0]);

  a_a5_lanes_unsaturated :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) s1_valid_reg[1] |-> !at_rail(
      s1_lanes_reg[47:32]
  ) && !at_rail(
      s1_lanes_reg[63:48]
  ))
  else $error("crs_feature_energy: A5 lane at its rail (%h)", s1_lanes_reg[63:32]);

  // pass
  a_pass_after_both :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      pass_state_reg == PASS_IDLE ##1 pass_state_reg == PASS_READ |->
      $past(
      samples_seen_reg
  ) && $past(
      done_seen_reg
  ))
  else $error("crs_feature_energy: pass started before both ends were seen");

  a_pass_after_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      pass_state_reg == PASS_READ |->
      !(|s6_valid_reg) && !(|s5_valid_reg) && !(|s4_valid_reg) && !(|s3_valid_reg))
  else $error("crs_feature_energy: pass reads while an update is in flight");

  // bounded wait after the last slot
  localparam int WAIT_CYCLES = 256;

  a_done_inside_wait :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) $rose(done_seen_reg) |-> $past(waiting))
  else $error("crs_feature_energy: c97_done taken outside the wait after the last slot");

  // a clear drops the wait with the event
  a_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      slot_last && !event_start && !event_clear |->
      ##[1:WAIT_CYCLES+1] (energy_ready || event_clear))
  else $error("crs_feature_energy: energies not final %0d cycles after the last slot", WAIT_CYCLES);

  a_ready_cleared_at_start :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) event_start |=> !energy_ready)
  else $error("crs_feature_energy: energies still ready after an event start");

  // written flags: a corrected group holds a clean code in the next cycle, and a flag set
  // stays set unless its group is uncorrectable or the event ends
  logic [95:0] ue_flags;
  always_comb begin
    for (int i = 0; i < 96; i++) ue_flags[i] = written_ue[i/8];
  end

  a_flag_written_back :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      flag_check && written_ce != '0 |=> ($past(written_ce) & (written_ce | written_ue)) == '0)
  else $error("crs_feature_energy: corrected flag group not written back clean");

  a_flag_set_kept :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      written_set != '0 && !event_start && !event_clear |=>
      ($past(written_set) & ~written_fixed & ~ue_flags) == '0)
  else $error("crs_feature_energy: written flag lost after its set");

  a_flag_counts :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      $countones(flag_unlogged) + int'(flag_report_valid && !flag_report_ue) ==
      $countones($past(written_ce & {12{flag_check}})))
  else $error("crs_feature_energy: corrected flag groups and their count differ");

  // one uncorrectable flag report per event, or per part of it before and after a clear
  logic start_past;
  int   flag_ue_reports;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_past <= 1'b0;
      flag_ue_reports <= 0;
    end else begin
      start_past <= event_start | event_clear;
      if (start_past) flag_ue_reports <= 0;
      else if (flag_report_valid && flag_report_ue) flag_ue_reports <= flag_ue_reports + 1;
    end
  end

  a_flag_ue_once :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      flag_report_valid && flag_report_ue |-> flag_ue_reports == 0)
  else $error("crs_feature_energy: second uncorrectable flag report in one event");

  c_flag_corrected :
  cover property (@(posedge clk) flag_check && written_ce != '0);

  c_flag_uncorrectable :
  cover property (@(posedge clk) flag_report_valid && flag_report_ue);

endmodule

bind crs_feature_energy crs_feature_energy_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .event_clear     (event_clear),
    .event_start     (event_start),
    .samples_done    (samples_done),
    .slot_last       (slot_last),
    .c97_valid       (c97_valid),
    .c97_channel     (c97_channel),
    .c97_band        (c97_band),
    .a5_valid        (a5_valid),
    .c97_done        (c97_done),
    .init_busy       (init_busy),
    .s1_valid_reg    (s1_valid_reg),
    .s1_channel_reg  (s1_channel_reg),
    .s1_band_reg     (s1_band_reg),
    .s1_lanes_reg    (s1_lanes_reg),
    .s2_valid_reg    (s2_valid_reg),
    .s2_channel_reg  (s2_channel_reg),
    .s2_band_reg     (s2_band_reg),
    .s3_valid_reg    (s3_valid_reg),
    .s3_channel_reg  (s3_channel_reg),
    .s3_band_reg     (s3_band_reg),
    .s4_valid_reg    (s4_valid_reg),
    .s4_channel_reg  (s4_channel_reg),
    .s4_band_reg     (s4_band_reg),
    .s5_valid_reg    (s5_valid_reg),
    .s5_channel_reg  (s5_channel_reg),
    .s5_band_reg     (s5_band_reg),
    .s6_valid_reg    (s6_valid_reg),
    .s6_channel_reg  (s6_channel_reg),
    .s6_band_reg     (s6_band_reg),
    .pass_state_reg  (pass_state_reg),
    .samples_seen_reg(samples_seen_reg),
    .done_seen_reg   (done_seen_reg),
    .waiting         (waiting),
    .energy_ready    (energy_ready),
    .flag_check      (flag_check),
    .written_ce      (written_ce),
    .written_ue      (written_ue),
    .written_set     (written_set),
    .written_fixed   (written_fixed),
    .flag_report_valid(flag_report_valid),
    .flag_report_ue  (flag_report_ue),
    .flag_unlogged   (flag_unlogged)
);

module crs_feature_errq_checker #(
    parameter DEPTH = 2
) (
    input       clk,
    input       rst_n,
    input [3:0] count_reg,
    input       err_lost,
    input       err_valid
);

  a_count_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH)
  else $error("crs_feature_errq: %0d reports held, %0d places", count_reg, DEPTH);

  a_lost_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) err_lost |=> count_reg == DEPTH)
  else $error("crs_feature_errq: report lost with room in the queue");

  a_drains :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg != 0 |=> err_valid)
  else $error("crs_feature_errq: held report not sent");

endmodule

bind crs_feature_errq crs_feature_errq_checker #(
    .DEPTH(DEPTH)
) u_checker (
    .clk      (clk),
    .rst_n    (rst_n),
    .count_reg(count_reg),
    .err_lost (err_lost),
    .err_valid(err_valid)
);
