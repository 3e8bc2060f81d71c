module crs_trigger_checker (
    input        clk,
    input        rst_n,
    input        trig_valid,
    input        trig_slot,
    input [ 1:0] taken_reg,
    input [ 1:0] announced_reg,
    input [ 1:0] capturing_reg,
    input [ 1:0] slot_free,
    input [15:0] pending_any,
    input        cnt_trigger,
    input        cnt_drop_slot,
    input        cnt_retrigger,
    input        cnt_cand_expired,
    input        boundary,
    input [15:0] freeze_mask,
    input        cand_open_reg,
    input [15:0] cand_mask_reg,
    input [ 4:0] cand_count_reg,
    input        thr_rd_valid,
    input        thr_rsp_valid,
    input [ 1:0] snap_write,
    input [ 1:0] snap_init_busy,
    input        fill_busy_reg,
    input        wd_fill_reg,
    input        fill_held_reg,
    input        check_bad,
    input        check_fail_reg,
    input        hit_fill,
    input        hit_valid
);

  // slots
  a_announce_taken :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> taken_reg[trig_slot]);
  a_free_after_announce :
  assert property (@(posedge clk) disable iff (!rst_n)
    (slot_free & ~(taken_reg & announced_reg)) == 2'b00);
  a_capturing_held :
  assert property (@(posedge clk) disable iff (!rst_n) (capturing_reg & ~taken_reg) == 2'b00);
  a_announce_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_valid |=> !trig_valid || trig_slot != $past(
      trig_slot
  ));

  // slot owners from the count pulses; the decision a cycle before the pulse saw the frees of its
  // own cycle, which the model has applied by then
  reg  [1:0] owned_reg;
  reg  [1:0] told_reg;
  reg        older_reg;

  wire       both_owned = owned_reg == 2'b11;
  wire       take_slot = owned_reg[0];
  wire [1:0] take_mask = (cnt_trigger && !both_owned) ? (2'b01 << take_slot) : 2'b00;
  wire [1:0] owned_now = owned_reg | take_mask;
  wire [1:0] waiting = owned_reg & ~told_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned_reg <= 2'b00;
      told_reg  <= 2'b00;
      older_reg <= 1'b0;
    end else begin
      owned_reg <= owned_now & ~slot_free;
      told_reg  <= (told_reg | (trig_valid ? (2'b01 << trig_slot) : 2'b00)) & ~slot_free & ~take_mask;
      if (take_mask != 2'b00) older_reg <= waiting[!take_slot] ? !take_slot : take_slot;
    end
  end

  a_drop_when_owned :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_trigger |-> cnt_drop_slot == both_owned)
  else $error("trigger: drop %b with slots owned %b", cnt_drop_slot, owned_reg);
  a_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) taken_reg == owned_now)
  else $error("trigger: slots taken %b, owners %b", taken_reg, owned_now);
  a_announce_owned :
  assert property (@(posedge clk) disable iff (!rst_n) trig_valid |-> waiting[trig_slot])
  else $error("trigger: slot %0d announced without an unannounced owner", trig_slot);
  a_announce_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig_valid && waiting == 2'b11 |-> trig_slot == older_reg)
  else $error("trigger: slot %0d announced ahead of the older event", trig_slot);

  // decisions
  a_drop_is_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_drop_slot |-> cnt_trigger);
  a_trigger_or_retrigger :
  assert property (@(posedge clk) disable iff (!rst_n) !(cnt_trigger && cnt_retrigger));
  // a flipped mask or count is left to the control check, which cancels the candidate
  a_candidate_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    cand_open_reg && !check_bad && !check_fail_reg |-> cand_count_reg == 5'($countones(
      cand_mask_reg
  )));
  a_boundary_unfrozen :
  assert property (@(posedge clk) disable iff (!rst_n) boundary |-> freeze_mask == 16'h0);
  a_boundary_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    boundary |-> !cand_open_reg && capturing_reg == 2'b00 && (pending_any == 16'h0 || wd_fill_reg));
  // the hold after an apply lasts only while the watchdog fill runs
  a_fill_held_in_fill :
  assert property (@(posedge clk) disable iff (!rst_n) fill_held_reg |-> wd_fill_reg);

  // snapshot array
  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) thr_rd_valid |-> ##2 thr_rsp_valid);
  a_response_requested :
  assert property (@(posedge clk) disable iff (!rst_n) thr_rsp_valid |-> $past(thr_rd_valid, 2));
  a_no_write_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) (snap_write & snap_init_busy) == 2'b00);
  a_fill_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(hit_fill && hit_valid));
  a_one_fill :
  assert property (@(posedge clk) disable iff (!rst_n) hit_fill |-> fill_busy_reg);

endmodule

bind crs_trigger crs_trigger_checker u_trigger_checker (
    .clk(clk),
    .rst_n(rst_n),
    .trig_valid(trig_valid),
    .trig_slot(trig_slot),
    .taken_reg(taken_reg),
    .announced_reg(announced_reg),
    .capturing_reg(capturing_reg),
    .slot_free(slot_free),
    .pending_any(pending_any),
    .cnt_trigger(cnt_trigger),
    .cnt_drop_slot(cnt_drop_slot),
    .cnt_retrigger(cnt_retrigger),
    .cnt_cand_expired(cnt_cand_expired),
    .boundary(boundary),
    .freeze_mask(freeze_mask),
    .cand_open_reg(cand_open_reg),
    .cand_mask_reg(cand_mask_reg),
    .cand_count_reg(cand_count_reg),
    .thr_rd_valid(thr_rd_valid),
    .thr_rsp_valid(thr_rsp_valid),
    .snap_write(snap_write),
    .snap_init_busy(snap_init_busy),
    .fill_busy_reg(fill_busy_reg),
    .wd_fill_reg(wd_fill_reg),
    .fill_held_reg(fill_held_reg),
    .check_bad(check_bad),
    .check_fail_reg(check_fail_reg),
    .hit_fill(hit_fill),
    .hit_valid(hit_valid)
);
