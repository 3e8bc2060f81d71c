module crs_dwt97_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         event_clear,
    input logic         slot_valid,
    input logic [  3:0] slot_channel,
    input logic         slot_first,
    input logic         slot_last,
    input logic         slot_has_sample,
    input logic [ 11:0] slot_w,
    input logic         init_busy,
    input logic         c97_valid,
    input logic [  2:0] c97_band,
    input logic         a5_valid,
    input logic         c97_done,
    input logic         c97_ue,
    input logic         err_valid,
    input logic         err_ue,
    input logic [  5:0] err_mem,
    input logic [  2:0] err_ce_count,
    input logic [  2:0] err_ue_count,
    input logic         err_lost,
    input logic         step,
    input logic         consume,
    input logic [  2:0] step_index,
    input logic [ 14:0] count_reg,
    input logic [  4:0] landed_reg,
    input logic [  9:0] finish_reg,
    input logic [ 21:1] step_pipe,
    input logic [ 21:1] out_pipe,
    input logic [  4:1] queue_read,
    input logic [  5:0] queue_rd_addr,
    input logic [  7:0] queue_write,
    input logic [  5:0] queue_wr_addr,
    input logic         event_ue_next,
    input logic [171:0] lift_wide,
    input logic [ 41:0] detail_product,
    input logic [ 41:0] low_product,
    input logic [ 16:0] report_valid,
    input logic [ 16:0] report_ue,
    input logic [  9:0] unlogged,
    input logic [ 16:0] dropped,
    input logic [ 16:0] dropped_ue,
    input logic         flag_check,
    input logic [  9:0] written_ce,
    input logic [  9:0] written_ue,
    input logic [ 79:0] written_set,
    input logic [ 79:0] written_fixed,
    input logic [  7:0] ce_pending_reg,
    input logic [  7:0] ue_pending_reg,
    input logic [  7:0] lost_pending_reg,
    input logic [  1:0] queue_count
);

  localparam int LEVELS = 5;
  localparam int VAL_W = 26;
  localparam int WIDE_W = 43;
  localparam int PROD_W = 42;
  localparam int OUT_STAGE = 21;
  localparam int DRAIN_FRAMES = 20;
  localparam int MEM_BASE = `CRS_MEM_DWT97;

  // set by a testbench from a control flip until the next event's first slot
  bit control_upset = 1'b0;

  // an event clear leaves no coefficient and no done in the next cycle
  a_clear_idle :
  assert property (@(posedge clk) disable iff (!rst_n) event_clear |=> !c97_valid && !a5_valid && !c97_done)
  else fail("a_clear_idle");

  // failures are counted so that the testbench can report them in its result line
  int failures = 0;
  function automatic void fail(string name);
    failures++;
    $error("%m: %s", name);
  endfunction

  // the dropped top bits of a wide value are copies of the kept sign bit
  function automatic bit fits(logic [WIDE_W-1:0] value, int width);
    logic [WIDE_W-1:0] top;
    top = value >> (width - 1);
    return top == '0 || top == {WIDE_W{1'b1}} >> (width - 1);
  endfunction

  function automatic bit rounded_fits(logic [PROD_W-1:0] product, int shift, int width);
    logic signed [PROD_W:0] rounded;
    rounded = ($signed({product[PROD_W-1], product}) + (43'sd1 <<< (shift - 1))) >>> shift;
    return rounded >= -(44'sd1 <<< (width - 1)) && rounded < (44'sd1 <<< (width - 1));
  endfunction

  // a token whose event has read an uncorrectable word carries data that may be anything
  logic [OUT_STAGE:3] suspect;
  always_ff @(posedge clk) suspect <= {suspect[OUT_STAGE-1:3], event_ue_next};

  a_no_slot_in_init :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) init_busy |-> !slot_valid)
  else fail("a_no_slot_in_init");

  // each lifting result stays in the 26-bit path (a at stage 6, b at 10, d at 14, s at 18)
  for (genvar lift = 0; lift < 4; lift++) begin : g_lift
    a_lift_in_range :
    assert property (@(posedge clk) disable iff (!rst_n || control_upset)
        step_pipe[6+4*lift] && !suspect[6+4*lift] |-> fits(
        lift_wide[lift*WIDE_W+:WIDE_W], VAL_W
    ))
    else fail($sformatf("a_lift_in_range %0d", lift));
  end

  // scaled outputs fit their widths, the low its 26 bits
  a_detail_fits :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      out_pipe[OUT_STAGE-1] && !suspect[OUT_STAGE-1] |-> rounded_fits(
      detail_product, 23, 16
  ) && rounded_fits(
      detail_product, 16, 23
  ))
  else fail("a_detail_fits");

  a_low_fits :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      out_pipe[OUT_STAGE-1] && !suspect[OUT_STAGE-1] |-> rounded_fits(
      low_product, 15, VAL_W
  ) && rounded_fits(
      low_product, 24, 16
  ) && rounded_fits(
      low_product, 16, 23
  ))
  else fail("a_low_fits");

  a_band_range :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_valid |-> c97_band <= 3'd4)
  else fail("a_band_range");

  a_a5_with_d5 :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) a5_valid |-> c97_valid && c97_band == 3'd4)
  else fail("a_a5_with_d5");

  a_d5_with_a5 :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_valid && c97_band == 3'd4 |-> a5_valid)
  else fail("a_d5_with_a5");

  // done exactly once per event, a fixed latency after the last slot
  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      slot_valid && slot_last |-> ##(OUT_STAGE) c97_done)
  else fail("a_done_after_last");

  a_done_needs_last :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_done |-> $past(
      slot_valid && slot_last, OUT_STAGE
  ))
  else fail("a_done_needs_last");

  // a done that no last slot made is flagged
  a_stray_done_flagged :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      c97_done && !$past(slot_valid && slot_last, OUT_STAGE) |-> c97_ue)
  else fail("a_stray_done_flagged");

  a_ue_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) c97_ue |-> c97_done)
  else fail("a_ue_with_done");

  // no coefficient between an event's done and the next event's first slot at the output
  logic [OUT_STAGE:1] first_pipe;
  logic               done_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_pipe <= '0;
      done_seen  <= 1'b0;
    end else begin
      first_pipe <= {first_pipe[OUT_STAGE-1:1], slot_valid && slot_first};
      if (c97_done) done_seen <= 1'b1;
      else if (first_pipe[OUT_STAGE]) done_seen <= 1'b0;
    end
  end

  a_quiet_after_done :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) done_seen |-> !c97_valid)
  else fail("a_quiet_after_done");

  // a slot of a channel is at least 16 cycles after the channel's previous slot, which the
  // context and queue timing rely on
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
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) slot_valid |-> spacing_ok)
  else fail("a_channel_spacing");

  // queues stay inside their pair slots, and a low is never consumed in the frame after its push
  for (genvar level = 1; level < LEVELS; level++) begin : g_queue
    localparam int CAPACITY = (level == 1) ? 4 : 6;
    a_queue_capacity :
    assert property (@(posedge clk) disable iff (!rst_n || control_upset) count_reg[level*3+:3] <= CAPACITY)
    else fail($sformatf("a_queue_capacity level %0d", level + 1));

    a_consume_settled :
    assert property (@(posedge clk) disable iff (!rst_n || control_upset)
        slot_valid && step && consume && step_index == level |->
        count_reg[level*3+:3] - 3'(landed_reg[level]) >= 3'd2)
    else fail($sformatf("a_consume_settled level %0d", level + 1));
  end

  // Every low written to a queue word is read by a consume step before the word is written again,
  // and before the next event's first slot, so no queue write is dead. A reset or a control flip
  // with its clear abandons the lows.
  bit low_unread[2*(LEVELS-1)][64];
  always @(posedge clk) begin
    if (!rst_n || control_upset) begin
      foreach (low_unread[bank, word]) low_unread[bank][word] = 1'b0;
    end else begin
      if (slot_valid && slot_first)
        foreach (low_unread[bank, word])
          if (low_unread[bank][word]) begin
            fail($sformatf("a_low_consumed bank %0d word %0d left unread at the next event", bank, word));
            low_unread[bank][word] = 1'b0;
          end
      for (int level = 1; level < LEVELS; level++) begin
        if (queue_read[level]) begin
          low_unread[2*(level-1)][queue_rd_addr]   = 1'b0;
          low_unread[2*(level-1)+1][queue_rd_addr] = 1'b0;
        end
      end
      for (int bank = 0; bank < 2 * (LEVELS - 1); bank++) begin
        if (queue_write[bank]) begin
          if (low_unread[bank][queue_wr_addr])
            fail($sformatf("a_low_consumed bank %0d word %0d written again before a read", bank,
                           queue_wr_addr));
          low_unread[bank][queue_wr_addr] = 1'b1;
        end
      end
    end
  end

  // the edge pairs are drained by frame W + 20, and every level has finished by the last slot
  int frame;
  always_ff @(posedge clk) begin
    if (!rst_n) frame <= 0;
    else if (slot_valid && slot_first) frame <= 0;
    else if (slot_valid && slot_channel == 4'd15) frame <= frame + 1;
  end

  a_drain_bound :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      slot_valid && step && !slot_first |-> frame <= int'(slot_w) + DRAIN_FRAMES)
  else fail("a_drain_bound");

  a_levels_done_at_last :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      slot_valid && slot_last |-> finish_reg == 10'b1010101010)
  else fail("a_levels_done_at_last");

  // error port: counts carry every report, the log queue is one report a cycle
  int ce_reports;
  int ue_reports;
  int ce_counted;
  int ue_counted;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ce_reports <= 0;
      ue_reports <= 0;
      ce_counted <= 0;
      ue_counted <= 0;
    end else begin
      ce_reports <= ce_reports + $countones(report_valid & ~report_ue) + $countones(unlogged) +
          $countones(dropped & ~dropped_ue);
      ue_reports <= ue_reports + $countones(report_valid & report_ue) +
          $countones(dropped & dropped_ue);
      ce_counted <= ce_counted + int'(err_ce_count);
      ue_counted <= ue_counted + int'(err_ue_count);
    end
  end

  a_ce_counts :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      ce_reports == ce_counted + int'(err_ce_count) + int'(ce_pending_reg))
  else fail("a_ce_counts");

  a_ue_counts :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      ue_reports == ue_counted + int'(err_ue_count) + int'(ue_pending_reg))
  else fail("a_ue_counts");

  a_tally_bound :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      ce_pending_reg < 8'd200 && ue_pending_reg < 8'd200 && lost_pending_reg < 8'd200)
  else fail("a_tally_bound");

  a_err_mem_range :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      err_valid |-> (err_mem >= MEM_BASE && err_mem <= MEM_BASE + 5) ||
      err_mem == `CRS_MEM_STG_DWT97_FLAGS || err_mem == `CRS_MEM_DWT97_LEVELS ||
      err_mem == `CRS_MEM_CTL_LIFT)
  else fail("a_err_mem_range");

  a_err_ue_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) err_ue |-> err_valid)
  else fail("a_err_ue_needs_valid");

  // every report is logged, waits in the queue, or is owed or given one err_lost pulse
  int reports;
  int logged;
  int lost;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reports <= 0;
      logged <= 0;
      lost <= 0;
    end else begin
      reports <= reports + $countones(report_valid) + $countones(unlogged) + $countones(dropped);
      logged <= logged + int'(err_valid);
      lost <= lost + int'(err_lost);
    end
  end

  a_reports_accounted :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      reports == logged + int'(err_valid) + int'(queue_count) + lost + int'(err_lost) +
      int'(lost_pending_reg))
  else fail("a_reports_accounted");

  a_queue_depth :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset) queue_count <= 2'd2)
  else fail("a_queue_depth");

  // a corrected flag group holds a clean code in the next cycle, and a flag set stays set
  // unless its group is uncorrectable
  logic [79:0] ue_flags;
  always_comb begin
    for (int i = 0; i < 80; i++) ue_flags[i] = written_ue[i/8];
  end

  a_flag_written_back :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      flag_check && written_ce != '0 |=> ($past(written_ce) & (written_ce | written_ue)) == '0)
  else fail("a_flag_written_back");

  a_flag_set_kept :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      written_set != '0 && !(slot_valid && slot_first) |=>
      ($past(written_set) & ~written_fixed & ~ue_flags) == '0)
  else fail("a_flag_set_kept");

  // every corrected group of a check is counted, one of them in the report unless an
  // uncorrectable group takes it
  a_flag_counts :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      $countones(unlogged) + int'(report_valid[14] && !report_ue[14]) ==
      $countones($past(written_ce & {10{flag_check}})))
  else fail("a_flag_counts");

  // one uncorrectable flag report per event, a cycle after the check that found it
  logic first_past;
  int   flag_ue_reports;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_past <= 1'b0;
      flag_ue_reports <= 0;
    end else begin
      first_past <= slot_valid && slot_first;
      if (first_past) flag_ue_reports <= 0;
      else if (report_valid[14] && report_ue[14]) flag_ue_reports <= flag_ue_reports + 1;
    end
  end

  a_flag_ue_once :
  assert property (@(posedge clk) disable iff (!rst_n || control_upset)
      report_valid[14] && report_ue[14] |-> flag_ue_reports == 0 && !first_past)
  else fail("a_flag_ue_once");

  c_flag_corrected :
  cover property (@(posedge clk) flag_check && written_ce != '0);

  c_flag_uncorrectable :
  cover property (@(posedge clk) report_valid[14] && report_ue[14]);

  c_drain_step :
  cover property (@(posedge clk) slot_valid && step && !slot_has_sample);

  c_err_lost :
  cover property (@(posedge clk) err_lost);

  c_queue_full :
  cover property (@(posedge clk) count_reg[2*3+:3] == 3'd6);

  c_done_with_ue :
  cover property (@(posedge clk) c97_done && c97_ue);

endmodule

bind crs_dwt97 crs_dwt97_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .event_clear(event_clear),
    .slot_valid(slot_valid),
    .slot_channel(slot_channel),
    .slot_first(slot_first),
    .slot_last(slot_last),
    .slot_has_sample(slot_has_sample),
    .slot_w(slot_w),
    .init_busy(init_busy),
    .c97_valid(c97_valid),
    .c97_band(c97_band),
    .a5_valid(a5_valid),
    .c97_done(c97_done),
    .c97_ue(c97_ue),
    .err_valid(err_valid),
    .err_ue(err_ue),
    .err_mem(err_mem),
    .err_ce_count(err_ce_count),
    .err_ue_count(err_ue_count),
    .err_lost(err_lost),
    .step(step),
    .consume(consume),
    .step_index(step_index),
    .count_reg(count_reg),
    .landed_reg(landed_reg),
    .finish_reg(finish_reg),
    .step_pipe(step_pipe),
    .out_pipe(out_pipe),
    .queue_read(queue_read),
    .queue_rd_addr(queue_rd_addr),
    .queue_write(queue_write),
    .queue_wr_addr(queue_wr_addr),
    .event_ue_next(event_ue_next),
    .lift_wide(u_path.lift_wide),
    .detail_product(u_path.detail_product),
    .low_product(u_path.low_product),
    .report_valid(u_errq.report_valid),
    .report_ue(u_errq.report_ue),
    .unlogged(u_errq.unlogged),
    .dropped(u_errq.dropped),
    .dropped_ue(u_errq.dropped_ue),
    .flag_check(flag_check),
    .written_ce(u_flags.written_ce),
    .written_ue(written_ue),
    .written_set(u_flags.written_set),
    .written_fixed(written_fixed),
    .ce_pending_reg(u_errq.ce_pending_reg),
    .ue_pending_reg(u_errq.ue_pending_reg),
    .lost_pending_reg(u_errq.lost_pending_reg),
    .queue_count(u_errq.count_reg)
);
