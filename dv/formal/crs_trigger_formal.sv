`include "crs_defs.vh"

module crs_trigger_formal (
    input                            clk,
    input                            rst_n,
    input                            fe_valid,
    input      [                3:0] fe_channel,
    input      [  `CRS_SAMPLE_W-1:0] fe_sample,
    input      [      `CRS_MS_W-1:0] fe_ms,
    input                            fe_frame_start,
    input      [  `CRS_CHANNELS-1:0] fe_end_mask,
    input      [     `CRS_SEQ_W-1:0] fe_seq,
    input                            fe_ue_valid,
    input      [                3:0] fe_ue_channel,
    input                            wd_fire,
    input      [    `CRS_TIME_W-1:0] time_frame,
    input      [`CRS_CHANNELS*8-1:0] cfg_thresh,
    input      [                4:0] cfg_coinc_count,
    input      [               15:0] cfg_coinc_window,
    input      [               15:0] cfg_holdoff,
    input      [               11:0] cfg_w,
    input      [               10:0] cfg_p,
    input      [                7:0] cfg_generation,
    input                            cfg_bank_sel,
    input      [               23:0] cfg_lowconf,
    input      [                3:0] cfg_hp_shift,
    input      [      `CRS_MS_W-1:0] cfg_ms_min,
    input                            cfg_apply,
    input                            cfg_commit,
    input      [               31:0] bank_id,
    input      [               13:0] bank_trees,
    input      [                7:0] bank_classes,
    input                            ctrl_trig_en,
    input                            cap_ready,
    input      [     `CRS_SEQ_W-1:0] cap_first_seq,
    input      [                1:0] slot_free,
    input                            time_late,
    input      [               31:0] triggers_count,
    input                            cnt_clear,
    input                            scrub_en,
    input                            scrub_tick,
    input                            thr_rd_valid,
    input                            thr_rd_slot,
    input      [                3:0] thr_rd_channel
);

  localparam SLOT_W = `CRS_SLOT_W;

  wire [  `CRS_CHANNELS-1:0] freeze_mask;
  wire                       boundary;
  wire                       settings_hold;
  wire                       trig_valid;
  wire                       trig_slot;
  wire [  2*SLOT_W-1:0]      slot_info;
  wire                       thr_rsp_valid;
  wire [     `CRS_THR_W-1:0] thr_rsp_data;
  wire                       thr_rsp_ue;
  wire                       cnt_trigger;
  wire                       cnt_drop_slot;
  wire                       cnt_retrigger;
  wire                       cnt_cand_expired;
  wire                       tmr_fix;
  wire                       err_valid;
  wire                       err_ue;
  wire [                5:0] err_mem;
  wire [               15:0] err_addr;
  wire [                2:0] err_ce_count;
  wire [                2:0] err_ue_count;
  wire                       err_lost;

  crs_trigger u_trigger (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_ms(fe_ms),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .fe_ue_valid(fe_ue_valid),
      .fe_ue_channel(fe_ue_channel),
      .wd_fire(wd_fire),
      .time_frame(time_frame),
      .cfg_thresh(cfg_thresh),
      .cfg_coinc_count(cfg_coinc_count),
      .cfg_coinc_window(cfg_coinc_window),
      .cfg_holdoff(cfg_holdoff),
      .cfg_w(cfg_w),
      .cfg_p(cfg_p),
      .cfg_generation(cfg_generation),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_lowconf(cfg_lowconf),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_apply(cfg_apply),
      .cfg_commit(cfg_commit),
      .bank_id(bank_id),
      .bank_trees(bank_trees),
      .bank_classes(bank_classes),
      .ctrl_trig_en(ctrl_trig_en),
      .cap_ready(cap_ready),
      .cap_first_seq(cap_first_seq),
      .slot_free(slot_free),
      .time_late(time_late),
      .triggers_count(triggers_count),
      .cnt_clear(cnt_clear),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .freeze_mask(freeze_mask),
      .boundary(boundary),
      .settings_hold(settings_hold),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .thr_rd_valid(thr_rd_valid),
      .thr_rd_slot(thr_rd_slot),
      .thr_rd_channel(thr_rd_channel),
      .thr_rsp_valid(thr_rsp_valid),
      .thr_rsp_data(thr_rsp_data),
      .thr_rsp_ue(thr_rsp_ue),
      .cnt_trigger(cnt_trigger),
      .cnt_drop_slot(cnt_drop_slot),
      .cnt_retrigger(cnt_retrigger),
      .cnt_cand_expired(cnt_cand_expired),
      .tmr_fix(tmr_fix),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost)
  );

  // events by slot: owned from the take, announced once, freed by the record writer or the capture
  reg        first_reg = 1'b1;
  reg  [1:0] owned_reg;
  reg  [1:0] announced_reg;
  reg        older_reg;

  wire       both_owned = owned_reg[0] && owned_reg[1];
  wire       take_slot = owned_reg[0];
  wire [1:0] take_mask = (cnt_trigger && !both_owned) ? (2'b01 << take_slot) : 2'b00;
  wire [1:0] owned_now = owned_reg | take_mask;
  wire [1:0] valid_bits = {slot_info[SLOT_W+`CRS_SLOT_VALID], slot_info[`CRS_SLOT_VALID]};
  wire [1:0] waiting = owned_reg & ~announced_reg;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      owned_reg     <= 2'b00;
      announced_reg <= 2'b00;
      older_reg     <= 1'b0;
    end else begin
      owned_reg     <= owned_now & ~slot_free;
      announced_reg <= (announced_reg | (trig_valid ? (2'b01 << trig_slot) : 2'b00)) & ~slot_free &
          ~take_mask;
      if (take_mask != 2'b00 && waiting[!take_slot]) older_reg <= !take_slot;
      else if (take_mask != 2'b00) older_reg <= take_slot;
    end
  end

  // environment: a slot is freed only after its event was announced
  always @(*) begin
    if (first_reg) assume (!rst_n);
    assume ((slot_free & ~(owned_reg & announced_reg)) == 2'b00);
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      if (cnt_drop_slot) assert (cnt_trigger);
      if (cnt_trigger) assert (cnt_drop_slot == both_owned);
      assert (valid_bits == owned_now);
      if (trig_valid) assert (waiting[trig_slot]);
      if (trig_valid && waiting == 2'b11) assert (trig_slot == older_reg);
    end
  end

  // reach slot 1 taken while slot 0 is held, and a drop
  always @(*) begin
    cover (rst_n && !first_reg && take_mask == 2'b10 && owned_reg[0]);
    cover (rst_n && !first_reg && cnt_drop_slot);
  end

endmodule
