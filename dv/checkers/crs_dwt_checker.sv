module crs_dwt_sched_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       rd_valid,
    input logic [3:0] rd_channel,
    input logic       rd_first,
    input logic       rd_last,
    input logic       rd_ue,
    input logic       pay_hwm,
    input logic       slot_valid,
    input logic [3:0] slot_channel,
    input logic [2:0] slot_level,
    input logic       slot_has_sample,
    input logic       slot_first,
    input logic       slot_last,
    input logic       sched_idle,
    input logic       drain_reg,
    input logic       event_clear,
    input logic       ctl_abort
);

  // failures are counted so that the testbench can report them in its result line
  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // readout samples arrive only between events or inside the event's input frames
  a_no_sample_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid |-> !drain_reg)
  else fail("a_no_sample_while_draining");

  a_first_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid && sched_idle |-> rd_first)
  else fail("a_first_when_idle");

  a_first_on_channel0 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid && rd_first |-> rd_channel == 0)
  else fail("a_first_on_channel0");

  // a readout ended early sends its last sample flagged, on any channel
  a_last_on_channel15 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid && rd_last && !rd_ue |-> rd_channel == 15)
  else fail("a_last_on_channel15");

  // virtual frames stop while the payload fifo is above its high-water mark
  a_hwm_holds_drain :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) pay_hwm && !rd_valid |=> !slot_valid)
  else fail("a_hwm_holds_drain");

  a_slot_follows_sample :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid && !event_clear |=> slot_valid && slot_has_sample)
  else fail("a_slot_follows_sample");

  a_first_is_frame0 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      slot_valid && slot_first |-> slot_level == 0 && slot_channel == 0 && slot_has_sample)
  else fail("a_first_is_frame0");

  a_last_is_level5 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      slot_valid && slot_last |-> slot_level == 5 && slot_channel == 15 && !slot_has_sample)
  else fail("a_last_is_level5");

  a_idle_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) slot_valid && slot_last |-> sched_idle)
  else fail("a_idle_after_last");

  // the drain runs only while the schedule is busy
  a_drain_busy :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) drain_reg |-> !sched_idle)
  else fail("a_drain_busy");

  a_busy_after_first :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) rd_valid && !event_clear |=> !sched_idle)
  else fail("a_busy_after_first");

  a_no_slot_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) sched_idle && !rd_valid |=> !slot_valid)
  else fail("a_no_slot_when_idle");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) slot_valid |-> slot_level <= 5)
  else fail("a_level_range");

  // nothing of a cleared event leaves after the clear, and the schedule is idle
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !slot_valid && sched_idle)
  else fail("a_clear_quiet");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort)
  else fail("a_abort_pulse");

  // channels step in order inside an event
  logic [3:0] prev_channel;
  logic       prev_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) prev_seen <= 1'b0;
    else if (slot_valid) begin
      prev_seen <= !slot_last;
      prev_channel <= slot_channel;
    end
  end

  a_channel_order :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      slot_valid && prev_seen && !slot_first |-> slot_channel == prev_channel + 4'd1)
  else fail("a_channel_order");

endmodule

module crs_dwt53_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        slot_valid,
    input logic [ 3:0] slot_channel,
    input logic        slot_first,
    input logic        init_busy,
    input logic        coef_valid,
    input logic [ 2:0] coef_band,
    input logic        coef_first,
    input logic        coef_last,
    input logic        coef_ue,
    input logic        data_suspect,
    input logic        err_valid,
    input logic [ 5:0] err_mem,
    input logic [17:0] detail_wide,
    input logic [17:0] low_wide,
    input logic        s3_valid_reg,
    input logic        s3_out_reg,
    input logic [ 1:0] push_pos,
    input logic        push,
    input logic [ 2:0] slot_level,
    input logic [ 2:0] avail_eff,
    input logic        consume,
    input logic        finish,
    input logic        s2_valid_reg,
    input logic        s2_out_reg,
    input logic [ 5:0] outq_count,
    input logic [ 1:0] stage_count,
    input logic        outq_push,
    input logic [ 9:0] group_fix,
    input logic [ 9:0] group_ce,
    input logic [ 9:0] group_ue,
    input logic        event_clear,
    input logic        ctl_abort,
    input logic [ 4:0] level_avail,
    input logic        idle_state
);

  // failures are counted so that the testbench can report them in its result line
  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // in the cycle after a clear no coefficient leaves and no event state is left
  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !coef_valid && idle_state)
  else fail("a_clear_quiet");

  a_clear_levels :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> level_avail == 5'd0)
  else fail("a_clear_levels");

  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_abort |=> !ctl_abort)
  else fail("a_abort_pulse");

  a_no_slot_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) init_busy |-> !slot_valid)
  else fail("a_no_slot_in_init");

  // every value stays in 16 bits
  a_detail_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      s2_valid_reg && s2_out_reg && !data_suspect |-> detail_wide[17:15] == 3'b000 || detail_wide[17:15] == 3'b111)
  else fail("a_detail_in_range");

  a_low_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      s2_valid_reg && s2_out_reg && !data_suspect |-> low_wide[17:15] == 3'b000 || low_wide[17:15] == 3'b111)
  else fail("a_low_in_range");

  // level queues never hold more than the context word has room for
  a_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      push |-> (slot_level == 2 ? push_pos <= 2'd2 : push_pos <= 2'd1))
  else fail("a_push_fits");

  a_avail_bound :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      slot_valid && slot_level != 0 |-> avail_eff <= 3)
  else fail("a_avail_bound");

  a_step_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) !(consume && finish))
  else fail("a_step_exclusive");

  // a slot of a channel is at least 16 cycles after the channel's previous slot, so the
  // read-modify-write of a context word needs no bypass
  logic [14:0] history_valid;
  logic [ 3:0] history_channel[15];
  logic        spacing_ok;
  always_ff @(posedge clk) begin
    if (!rst_n) history_valid <= '0;
    else history_valid <= {history_valid[13:0], slot_valid};
    history_channel[0] <= slot_channel;
    for (int i = 1; i < 15; i++) history_channel[i] <= history_channel[i-1];
  end
  always_comb begin
    spacing_ok = 1'b1;
    for (int i = 0; i < 15; i++)
    if (history_valid[i] && history_channel[i] == slot_channel) spacing_ok = 1'b0;
  end

  a_channel_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) slot_valid |-> spacing_ok)
  else fail("a_channel_spacing");

  // output queue
  a_outq_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) outq_count <= 6'd32)
  else fail("a_outq_no_overflow");

  a_outq_push_room :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) outq_push |-> outq_count < 6'd32)
  else fail("a_outq_push_room");

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) stage_count <= 2'd3)
  else fail("a_stage_bound");

  a_band_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) coef_valid && !coef_ue |-> coef_band <= 3'd5)
  else fail("a_band_range");

  a_first_is_d1 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) coef_valid && coef_first && !coef_ue |-> coef_band == 0)
  else fail("a_first_is_d1");

  a_last_is_a5 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) coef_valid && coef_last && !coef_ue |-> coef_band == 5)
  else fail("a_last_is_a5");

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) !coef_valid |-> !coef_first && !coef_last)
  else fail("a_flags_need_valid");

  a_err_mem_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      err_valid |-> (err_mem >= `CRS_MEM_DWT53 && err_mem <= `CRS_MEM_DWT53 + 3) ||
      err_mem == `CRS_MEM_STG_DWT53 || err_mem == `CRS_MEM_CTL_LIFT)
  else fail("a_err_mem_range");

  a_entry_needs_slot :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) s3_out_reg |-> s3_valid_reg)
  else fail("a_entry_needs_slot");

  // D5 and A5 leave as a pair
  a_a5_follows_d5 :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      coef_valid && coef_band == 4 |=> coef_valid && coef_band == 5)
  else fail("a_a5_follows_d5");

  // a corrected flag group is written back with a clean code
  a_flags_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window)
      group_fix != 10'd0 |=> ($past(group_fix) & (group_ce | group_ue)) == 10'd0)
  else fail("a_flags_rewritten");

  c_first :
  cover property (@(posedge clk) slot_valid && slot_first);

  c_flags_fixed :
  cover property (@(posedge clk) group_fix != 10'd0);

endmodule

bind crs_dwt_sched crs_dwt_sched_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rd_valid(rd_valid),
    .rd_channel(rd_channel),
    .rd_first(rd_first),
    .rd_last(rd_last),
    .rd_ue(rd_ue),
    .pay_hwm(pay_hwm),
    .slot_valid(slot_valid),
    .slot_channel(slot_channel),
    .slot_level(slot_level),
    .slot_has_sample(slot_has_sample),
    .slot_first(slot_first),
    .slot_last(slot_last),
    .sched_idle(sched_idle),
    .drain_reg(drain),
    .event_clear(event_clear),
    .ctl_abort(ctl_abort)
);

bind crs_dwt53 crs_dwt53_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .slot_valid(slot_valid),
    .slot_channel(slot_channel),
    .slot_first(slot_first),
    .init_busy(init_busy),
    .coef_valid(coef_valid),
    .coef_band(coef_band),
    .coef_first(coef_first),
    .coef_last(coef_last),
    .coef_ue(coef_ue),
    // values after an uncorrectable word are not bounded
    .data_suspect(ue_event | s2_rsp_ue | s3_ue | ctl_seen),
    .err_valid(err_valid),
    .err_mem(err_mem),
    .detail_wide(detail_wide),
    .low_wide(low_wide),
    .s3_valid_reg(s3_valid_reg),
    .s3_out_reg(s3_out_reg),
    .push_pos(push_pos),
    .push(u_levels.push),
    .slot_level(slot_level),
    .avail_eff(u_levels.avail_eff),
    .consume(u_levels.consume),
    .finish(finish),
    .s2_valid_reg(s2_valid_reg),
    .s2_out_reg(s2_out_reg),
    .outq_count(u_outq.wr_ptr - u_outq.rd_ptr),
    .stage_count(u_outq.stage_count),
    .outq_push(entry_valid),
    .group_fix(group_fix),
    .group_ce(group_ce),
    .group_ue(group_ue),
    .event_clear(event_clear),
    .ctl_abort(ctl_abort),
    .level_avail({
      |u_levels.avail_reg[9:8],
      |u_levels.avail_reg[7:6],
      |u_levels.avail_reg[5:4],
      |u_levels.avail_reg[3:2],
      |u_levels.avail_reg[1:0]
    }),
    .idle_state(!s1_valid_reg && !s2_valid_reg && !s3_valid_reg && written1_reg == 16'd0 &&
                written24_reg == 32'd0 && written35_reg == 32'd0 && !ue_event && !first_pending &&
                u_outq.wr_ptr == 6'd0 && u_outq.rd_ptr == 6'd0 && u_outq.stage_count == 2'd0 &&
                u_levels.pairs_reg == 55'd0 && u_levels.done_reg == 5'd0)
);

module crs_dwt53_errq_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] count_reg,
    input logic [5:0] total,
    input logic       err_valid,
    input logic       err_lost
);

  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // a burst of reports beyond the queue loses the last ones and says so
  a_lost_report_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) total > 6'd8 |=> err_lost)
  else fail("a_lost_report_flagged");

  a_no_false_loss :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) total <= 6'd8 |=> !err_lost)
  else fail("a_no_false_loss");

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) count_reg <= 4'd8)
  else fail("a_count_range");

  a_report_leaves :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) count_reg != 4'd0 |=> err_valid)
  else fail("a_report_leaves");

endmodule

module crs_dwt53_outq_checker (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_first,
    input logic push_last,
    input logic first_held_reg,
    input logic last_held_reg,
    input logic issue,
    input logic ram_empty,
    input logic rsp_valid,
    input logic take,
    input logic [1:0] stage_count_reg,
    input logic pop
);

  int failures = 0;
  // set by a testbench from a control upset until its event clear, because the event is
  // known to be spoiled in that time
  bit upset_window = 1'b0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // at most one event's first and last entries wait in the queue
  a_one_first :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) push_valid && push_first |-> !first_held_reg)
  else fail("a_one_first");

  a_one_last :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) push_valid && push_last |-> !last_held_reg)
  else fail("a_one_last");

  a_issue_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) issue |-> !ram_empty)
  else fail("a_issue_not_empty");

  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) issue |-> ##2 rsp_valid)
  else fail("a_read_returns");

  a_staging_room :
  assert property (@(posedge clk) disable iff (!rst_n || upset_window) take |-> stage_count_reg - pop < 2'd3)
  else fail("a_staging_room");

endmodule

bind crs_dwt53_errq crs_dwt53_errq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .count_reg(count),
    .total(total),
    .err_valid(err_valid),
    .err_lost(err_lost)
);

bind crs_dwt53_outq crs_dwt53_outq_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .push_first(push_entry[39]),
    .push_last(push_entry[40]),
    .first_held_reg(first_held),
    .last_held_reg(last_held),
    .issue(issue),
    .ram_empty(ram_empty),
    .rsp_valid(rsp_valid),
    .take(take),
    .stage_count_reg(stage_count),
    .pop(pop)
);
