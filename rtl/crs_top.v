`include "crs_defs.vh"

module crs_top (
    input clk,
    input rst_n,
    input [1:0] instance_id,
    input time_sync,

    input s_adc_valid,
    input [3:0] s_adc_channel,
    input [`CRS_SAMPLE_W-1:0] s_adc_data,

    input s_axil_awvalid,
    output s_axil_awready,
    input [17:0] s_axil_awaddr,
    input [2:0] s_axil_awprot,
    input s_axil_wvalid,
    output s_axil_wready,
    input [31:0] s_axil_wdata,
    input [3:0] s_axil_wstrb,
    output s_axil_bvalid,
    input s_axil_bready,
    output [1:0] s_axil_bresp,
    input s_axil_arvalid,
    output s_axil_arready,
    input [17:0] s_axil_araddr,
    input [2:0] s_axil_arprot,
    output s_axil_rvalid,
    input s_axil_rready,
    output [31:0] s_axil_rdata,
    output [1:0] s_axil_rresp,

    output m_axi_awvalid,
    input m_axi_awready,
    output [31:0] m_axi_awaddr,
    output [7:0] m_axi_awlen,
    output [2:0] m_axi_awsize,
    output [1:0] m_axi_awburst,
    output [3:0] m_axi_awcache,
    output [2:0] m_axi_awprot,
    output m_axi_wvalid,
    input m_axi_wready,
    output [63:0] m_axi_wdata,
    output [7:0] m_axi_wstrb,
    output m_axi_wlast,
    input m_axi_bvalid,
    output m_axi_bready,
    input [1:0] m_axi_bresp,

    output irq
);

  localparam ERR_PORTS = 9;
  localparam FIX_PORTS = 9;
  localparam SLOTS_W = 2 * `CRS_SLOT_W;

  // configuration
  wire [11:0] cfg_w;
  wire [10:0] cfg_p;
  wire [15:0] cfg_holdoff;
  wire [4:0] cfg_coinc_count;
  wire [15:0] cfg_coinc_window;
  wire [3:0] cfg_hp_shift;
  wire [3:0] cfg_ms_shift;
  wire [`CRS_MS_W-1:0] cfg_ms_min;
  wire [23:0] cfg_watchdog;
  wire cfg_bank_sel;
  wire [23:0] cfg_lowconf;
  wire [`CRS_CHANNELS*12-1:0] cfg_gain;
  wire [`CRS_CHANNELS*8-1:0] cfg_thresh;
  wire [7:0] cfg_generation;
  wire cfg_apply;
  wire cfg_commit;
  wire ctrl_trig_en;
  wire ctrl_ring_en;
  wire scrub_en;
  wire scrub_tick;
  wire [31:0] triggers_count;
  wire cnt_clear;

  // rings
  wire [31:0] desc_base;
  wire [3:0] desc_count;
  wire [15:0] desc_cons;
  wire [31:0] pay_base;
  wire [15:0] pay_pages;
  wire [31:0] pay_cons;
  wire [15:0] desc_prod;
  wire [31:0] pay_prod;
  wire ring_busy;
  wire axi_err_valid;
  wire [31:0] axi_err_addr;
  wire [2:0] axi_err_info;

  // time
  wire [47:0] time_load;
  wire [47:0] time_now;
  wire [47:0] time_frame;
  wire time_late;

  // banks
  wire [31:0] bank_id;
  wire [13:0] bank_trees;
  wire [7:0] bank_classes;
  wire [1:0] bank_bad;
  wire [1:0] bank_clear;
  wire [1:0] bank_bad_set;
  wire [1:0] bank_init_busy;
  wire bank_req_valid;
  wire bank_req_ready;
  wire bank_req_write;
  wire bank_req_bank;
  wire bank_req_root;
  wire [12:0] bank_req_addr;
  wire [55:0] bank_req_data;
  wire bank_rsp_valid;
  wire [55:0] bank_rsp_data;
  wire bank_rsp_ue;

  // front end stream
  wire fe_valid;
  wire [3:0] fe_channel;
  wire [`CRS_SAMPLE_W-1:0] fe_sample;
  wire fe_clip;
  wire [`CRS_MS_W-1:0] fe_ms;
  wire fe_frame_start;
  wire [`CRS_CHANNELS-1:0] fe_end_mask;
  wire [`CRS_SEQ_W-1:0] fe_seq;
  wire fe_ue_valid;
  wire [3:0] fe_ue_channel;
  wire wd_fire;
  wire fe_ready;
  wire [`CRS_CHANNELS-1:0] freeze_mask;
  wire settings_hold;
  wire [4:0] settings_lag;
  wire [3:0] shadow_hp_shift;
  wire [3:0] shadow_ms_shift;
  wire [31:0] shadow_ms_min;
  wire [16*12-1:0] shadow_gain;
  wire shadow_write;
  wire [`CRS_SAMPLE_W-1:0] fe_sample_alt;
  wire [3:0] fe_take_main;
  wire [4:0] fe_take_alt;
  wire fe_take_alt_now;

  // trigger and slots
  wire boundary;
  wire trig_valid;
  wire trig_slot;
  wire [SLOTS_W-1:0] slot_info;
  wire [1:0] slot_free;
  wire [1:0] record_slot_free;
  wire [1:0] drop_free;
  wire [1:0] slot_held;
  wire [1:0] slot_capturing;
  wire slot_oldest;
  wire thr_rd_valid;
  wire thr_rd_slot;
  wire [3:0] thr_rd_channel;
  wire thr_rsp_valid;
  wire [`CRS_THR_W-1:0] thr_rsp_data;
  wire thr_rsp_ue;

  // capture and readout
  wire cap_ready;
  wire [`CRS_SEQ_W-1:0] cap_first_seq;
  wire ring_init_busy;
  wire ev_start;
  wire ev_drop;
  wire ev_slot;
  wire rd_valid;
  wire [3:0] rd_channel;
  wire [`CRS_SAMPLE_W-1:0] rd_sample;
  wire [10:0] rd_frame;
  wire rd_first;
  wire rd_last;
  wire rd_slot;
  wire rd_ue;
  wire rd_active;
  wire rd_pause;

  // lifting and coder
  wire slot_valid;
  wire [3:0] slot_channel;
  wire [2:0] slot_level;
  wire [`CRS_SAMPLE_W-1:0] slot_sample;
  wire slot_has_sample;
  wire slot_first;
  wire slot_last;
  wire [11:0] slot_w;
  wire slot_ue;
  wire sched_idle;
  wire dwt_init_busy;
  wire dwt53_init_busy;
  wire dwt97_init_busy;
  wire coef_valid;
  wire [3:0] coef_channel;
  wire [2:0] coef_band;
  wire [`CRS_COEF_W-1:0] coef_data;
  wire coef_first;
  wire coef_last;
  wire coef_ue;
  wire c97_valid;
  wire [3:0] c97_channel;
  wire [2:0] c97_band;
  wire [`CRS_COEF_W-1:0] c97_data;
  wire [22:0] c97_fine;
  wire a5_valid;
  wire [`CRS_COEF_W-1:0] a5_data;
  wire [22:0] a5_fine;
  wire c97_done;
  wire c97_ue;
  wire rice_init_busy;
  wire rice_idle;
  wire pay_valid;
  wire [63:0] pay_data;
  wire pay_last;
  wire pay_ue;
  wire pay_hwm;
  wire desc_avail;

  // classification
  wire feat_ready;
  wire tree_ready;
  wire fv_valid;
  wire [5:0] fv_index;
  wire [`CRS_FEATURE_W-1:0] fv_data;
  wire fv_slot;
  wire fv_last;
  wire fv_ue;
  wire res_valid;
  wire res_slot;
  wire [3:0] res_class;
  wire [`CRS_SCORE_W-1:0] res_margin;
  wire [`CRS_CLASSES*`CRS_SCORE_W-1:0] res_scores;
  wire [7:0] res_flags;

  // counts
  wire cnt_trigger;
  wire cnt_record;
  wire cnt_drop_slot;
  wire cnt_drop_desc;
  wire cnt_drop_desc_err;
  wire cnt_retrigger;
  wire cnt_frame_error;
  wire cnt_watchdog;
  wire cnt_truncated;
  wire cnt_payload_err;
  wire cnt_cand_expired;
  wire trigger_tmr_fix;
  wire record_tmr_fix;
  wire feature_tmr_fix;
  wire sched_tmr_fix;
  wire tree_tmr_fix;
  wire capture_tmr_fix;
  wire rice_tmr_fix;
  wire dwt53_tmr_fix;
  wire dwt97_tmr_fix;
  wire front_end_tmr_fix;
  wire timebase_tmr_fix;
  wire sched_ctl_abort;
  wire dwt53_ctl_abort;
  wire rice_ctl_abort;


  // error reports, one port per unit
  wire [ERR_PORTS-1:0] err_valid;
  wire [ERR_PORTS-1:0] err_ue;
  wire [6*ERR_PORTS-1:0] err_mem;
  wire [16*ERR_PORTS-1:0] err_addr;
  wire [3*ERR_PORTS-1:0] err_ce_count;
  wire [3*ERR_PORTS-1:0] err_ue_count;
  wire [ERR_PORTS-1:0] err_lost;

  // a slot is freed by its record or by a drop at readout start
  assign slot_free = record_slot_free | drop_free;

  // progress guard and event clear
  wire event_clear;
  wire guard_drop;
  wire guard_drop_slot;
  wire [1:0] slot_reserved;
  wire ctl_abort;
  wire capture_ctl_abort;
  wire dwt97_ctl_abort;
  wire feature_ctl_abort;
  wire tree_ctl_abort;

  assign ctl_abort = capture_ctl_abort | sched_ctl_abort | dwt53_ctl_abort | dwt97_ctl_abort |
      rice_ctl_abort | feature_ctl_abort | tree_ctl_abort;

  // readout waits for the context init sweeps of both lifting engines
  assign dwt_init_busy = dwt53_init_busy | dwt97_init_busy;

  crs_regfile #(
      .ERR_PORTS(ERR_PORTS),
      .FIX_PORTS(FIX_PORTS)
  ) u_regfile (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .irq(irq),
      .cfg_w(cfg_w),
      .cfg_p(cfg_p),
      .cfg_holdoff(cfg_holdoff),
      .cfg_coinc_count(cfg_coinc_count),
      .cfg_coinc_window(cfg_coinc_window),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_shift(cfg_ms_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_watchdog(cfg_watchdog),
      .cfg_bank_sel(cfg_bank_sel),
      .cfg_lowconf(cfg_lowconf),
      .cfg_gain(cfg_gain),
      .cfg_thresh(cfg_thresh),
      .cfg_generation(cfg_generation),
      .cfg_apply(cfg_apply),
      .cfg_commit(cfg_commit),
      .boundary(boundary),
      .shadow_hp_shift(shadow_hp_shift),
      .shadow_ms_shift(shadow_ms_shift),
      .shadow_ms_min(shadow_ms_min),
      .shadow_gain(shadow_gain),
      .shadow_write(shadow_write),
      .ctrl_trig_en(ctrl_trig_en),
      .ctrl_ring_en(ctrl_ring_en),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .desc_base(desc_base),
      .desc_count(desc_count),
      .desc_cons(desc_cons),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_cons(pay_cons),
      .desc_prod(desc_prod),
      .pay_prod(pay_prod),
      .ring_busy(ring_busy),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr(axi_err_addr),
      .axi_err_info(axi_err_info),
      .time_load(time_load),
      .time_now(time_now),
      .time_late(time_late),
      .ring_init_busy(ring_init_busy),
      .rd_active(rd_active),
      .slot_info(slot_info),
      .cnt_trigger(cnt_trigger),
      .cnt_record(cnt_record),
      .cnt_drop_slot(cnt_drop_slot),
      .cnt_drop_desc(cnt_drop_desc),
      .cnt_drop_desc_err(cnt_drop_desc_err),
      .cnt_retrigger(cnt_retrigger),
      .cnt_frame_error(cnt_frame_error),
      .cnt_watchdog(cnt_watchdog),
      .cnt_truncated(cnt_truncated),
      .cnt_payload_err(cnt_payload_err),
      .cnt_cand_expired(cnt_cand_expired),
      .tmr_fix({
        front_end_tmr_fix | timebase_tmr_fix,
        dwt53_tmr_fix,
        rice_tmr_fix,
        capture_tmr_fix,
        tree_tmr_fix,
        sched_tmr_fix | dwt97_tmr_fix,
        feature_tmr_fix,
        trigger_tmr_fix,
        record_tmr_fix
      }),
      .triggers_count(triggers_count),
      .cnt_clear(cnt_clear),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .bank_id(bank_id),
      .bank_trees(bank_trees),
      .bank_classes(bank_classes),
      .bank_bad(bank_bad),
      .bank_clear(bank_clear),
      .bank_bad_set(bank_bad_set),
      .bank_init_busy(bank_init_busy),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(bank_req_ready),
      .bank_req_write(bank_req_write),
      .bank_req_bank(bank_req_bank),
      .bank_req_root(bank_req_root),
      .bank_req_addr(bank_req_addr),
      .bank_req_data(bank_req_data),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_data(bank_rsp_data),
      .bank_rsp_ue(bank_rsp_ue)
  );

  crs_timebase u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .frame_start(fe_frame_start),
      .time_sync(time_sync),
      .load_value(time_load),
      .time_frame(time_frame),
      .time_now(time_now),
      .time_late(time_late),
      .tmr_fix(timebase_tmr_fix)
  );

  crs_front_end u_front_end (
      .clk(clk),
      .rst_n(rst_n),
      .s_adc_valid(s_adc_valid),
      .s_adc_channel(s_adc_channel),
      .s_adc_data(s_adc_data),
      .cfg_hp_shift(cfg_hp_shift),
      .cfg_ms_shift(cfg_ms_shift),
      .cfg_ms_min(cfg_ms_min),
      .cfg_gain(cfg_gain),
      .cfg_apply(cfg_apply),
      .shadow_hp_shift(shadow_hp_shift),
      .shadow_ms_shift(shadow_ms_shift),
      .shadow_ms_min(shadow_ms_min),
      .shadow_gain(shadow_gain),
      .shadow_write(shadow_write),
      .settings_lag(settings_lag),
      .cfg_watchdog(cfg_watchdog),
      .freeze_mask(freeze_mask),
      .settings_hold(settings_hold),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_sample_alt(fe_sample_alt),
      .fe_take_main(fe_take_main),
      .fe_take_alt(fe_take_alt),
      .fe_take_alt_now(fe_take_alt_now),
      .fe_clip(fe_clip),
      .fe_ms(fe_ms),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .fe_ue_valid(fe_ue_valid),
      .fe_ue_channel(fe_ue_channel),
      .wd_fire(wd_fire),
      .fe_ready(fe_ready),
      .cnt_frame_error(cnt_frame_error),
      .cnt_watchdog(cnt_watchdog),
      .tmr_fix(front_end_tmr_fix),
      .err_valid(err_valid[2]),
      .err_ue(err_ue[2]),
      .err_mem(err_mem[2*6+:6]),
      .err_addr(err_addr[2*16+:16]),
      .err_ce_count(err_ce_count[2*3+:3]),
      .err_ue_count(err_ue_count[2*3+:3]),
      .err_lost(err_lost[2])
  );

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
      .settings_lag(settings_lag),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .slot_held(slot_held),
      .slot_capturing(slot_capturing),
      .slot_oldest(slot_oldest),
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
      .tmr_fix(trigger_tmr_fix),
      .err_valid(err_valid[3]),
      .err_ue(err_ue[3]),
      .err_mem(err_mem[3*6+:6]),
      .err_addr(err_addr[3*16+:16]),
      .err_ce_count(err_ce_count[3*3+:3]),
      .err_ue_count(err_ue_count[3*3+:3]),
      .err_lost(err_lost[3])
  );

  crs_capture u_capture (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_channel(fe_channel),
      .fe_sample(fe_sample),
      .fe_sample_alt(fe_sample_alt),
      .fe_take_main(fe_take_main),
      .fe_take_alt(fe_take_alt),
      .fe_take_alt_now(fe_take_alt_now),
      .fe_frame_start(fe_frame_start),
      .fe_end_mask(fe_end_mask),
      .fe_seq(fe_seq),
      .wd_fire(wd_fire),
      .trig_valid(trig_valid),
      .trig_slot(trig_slot),
      .slot_info(slot_info),
      .pay_hwm(pay_hwm),
      .sched_idle(sched_idle),
      .feat_ready(feat_ready),
      .dwt_init_busy(dwt_init_busy),
      .rice_init_busy(rice_init_busy),
      .rice_idle(rice_idle),
      .desc_avail(desc_avail),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .event_clear(event_clear),
      .guard_drop(guard_drop),
      .guard_drop_slot(guard_drop_slot),
      .slot_held(slot_held),
      .slot_oldest(slot_oldest),
      .slot_reserved(slot_reserved),
      .ctl_abort(capture_ctl_abort),
      .cap_ready(cap_ready),
      .cap_first_seq(cap_first_seq),
      .ring_init_busy(ring_init_busy),
      .ev_start(ev_start),
      .ev_drop(ev_drop),
      .ev_slot(ev_slot),
      .drop_free(drop_free),
      .cnt_drop_desc(cnt_drop_desc),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .rd_active(rd_active),
      .rd_pause(rd_pause),
      .err_valid(err_valid[0]),
      .err_ue(err_ue[0]),
      .err_mem(err_mem[0*6+:6]),
      .err_addr(err_addr[0*16+:16]),
      .err_ce_count(err_ce_count[0*3+:3]),
      .err_ue_count(err_ue_count[0*3+:3]),
      .err_lost(err_lost[0]),
      .tmr_fix(capture_tmr_fix)
  );

  crs_dwt_sched u_dwt_sched (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .slot_info(slot_info),
      // the drain pauses under the capture's pause rule, which keeps the next window young
      .pay_hwm(rd_pause),
      .event_clear(event_clear),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .sched_idle(sched_idle),
      .ctl_abort(sched_ctl_abort),
      .tmr_fix(sched_tmr_fix)
  );

  crs_dwt53 u_dwt53 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .event_clear(event_clear),
      .sched_abort(sched_ctl_abort),
      .init_busy(dwt53_init_busy),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .err_valid(err_valid[4]),
      .err_ue(err_ue[4]),
      .err_mem(err_mem[4*6+:6]),
      .err_addr(err_addr[4*16+:16]),
      .err_ce_count(err_ce_count[4*3+:3]),
      .err_ue_count(err_ue_count[4*3+:3]),
      .err_lost(err_lost[4]),
      .ctl_abort(dwt53_ctl_abort),
      .tmr_fix(dwt53_tmr_fix)
  );

  crs_dwt97 u_dwt97 (
      .clk(clk),
      .rst_n(rst_n),
      .slot_valid(slot_valid),
      .slot_channel(slot_channel),
      .slot_level(slot_level),
      .slot_sample(slot_sample),
      .slot_has_sample(slot_has_sample),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .slot_w(slot_w),
      .slot_ue(slot_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .init_busy(dwt97_init_busy),
      .c97_valid(c97_valid),
      .c97_channel(c97_channel),
      .c97_band(c97_band),
      .c97_data(c97_data),
      .c97_fine(c97_fine),
      .a5_valid(a5_valid),
      .a5_data(a5_data),
      .a5_fine(a5_fine),
      .c97_done(c97_done),
      .c97_ue(c97_ue),
      .err_valid(err_valid[8]),
      .err_ue(err_ue[8]),
      .err_mem(err_mem[8*6+:6]),
      .err_addr(err_addr[8*16+:16]),
      .err_ce_count(err_ce_count[8*3+:3]),
      .err_ue_count(err_ue_count[8*3+:3]),
      .err_lost(err_lost[8]),
      .event_clear(event_clear),
      .ctl_abort(dwt97_ctl_abort),
      .tmr_fix(dwt97_tmr_fix)
  );

  crs_rice u_rice (
      .clk(clk),
      .rst_n(rst_n),
      .coef_valid(coef_valid),
      .coef_channel(coef_channel),
      .coef_band(coef_band),
      .coef_data(coef_data),
      .coef_first(coef_first),
      .coef_last(coef_last),
      .coef_ue(coef_ue),
      .slot_first(slot_first),
      .slot_last(slot_last),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .event_clear(event_clear),
      .init_busy(rice_init_busy),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .rice_idle(rice_idle),
      .err_valid(err_valid[5]),
      .err_ue(err_ue[5]),
      .err_mem(err_mem[5*6+:6]),
      .err_addr(err_addr[5*16+:16]),
      .err_ce_count(err_ce_count[5*3+:3]),
      .err_ue_count(err_ue_count[5*3+:3]),
      .err_lost(err_lost[5]),
      .ctl_abort(rice_ctl_abort),
      .tmr_fix(rice_tmr_fix)
  );

  crs_feature u_feature (
      .clk(clk),
      .rst_n(rst_n),
      .rd_valid(rd_valid),
      .rd_channel(rd_channel),
      .rd_sample(rd_sample),
      .rd_frame(rd_frame),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .slot_last(slot_last),
      .c97_valid(c97_valid),
      .c97_channel(c97_channel),
      .c97_band(c97_band),
      .c97_data(c97_data),
      .c97_fine(c97_fine),
      .a5_valid(a5_valid),
      .a5_data(a5_data),
      .a5_fine(a5_fine),
      .c97_done(c97_done),
      .c97_ue(c97_ue),
      .thr_rd_valid(thr_rd_valid),
      .thr_rd_slot(thr_rd_slot),
      .thr_rd_channel(thr_rd_channel),
      .thr_rsp_data(thr_rsp_data),
      .thr_rsp_ue(thr_rsp_ue),
      .tree_ready(tree_ready),
      .feat_ready(feat_ready),
      .fv_valid(fv_valid),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .fv_last(fv_last),
      .fv_ue(fv_ue),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .err_valid(err_valid[7]),
      .err_ue(err_ue[7]),
      .err_mem(err_mem[7*6+:6]),
      .err_addr(err_addr[7*16+:16]),
      .err_ce_count(err_ce_count[7*3+:3]),
      .err_ue_count(err_ue_count[7*3+:3]),
      .err_lost(err_lost[7]),
      .tmr_fix(feature_tmr_fix),
      .event_clear(event_clear),
      .ctl_abort(feature_ctl_abort)
  );

  crs_tree u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .fv_valid(fv_valid),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .fv_last(fv_last),
      .fv_ue(fv_ue),
      .tree_ready(tree_ready),
      .slot_info(slot_info),
      .bank_bad(bank_bad),
      .bank_clear(bank_clear),
      .bank_req_valid(bank_req_valid),
      .bank_req_ready(bank_req_ready),
      .bank_req_write(bank_req_write),
      .bank_req_bank(bank_req_bank),
      .bank_req_root(bank_req_root),
      .bank_req_addr(bank_req_addr),
      .bank_req_data(bank_req_data),
      .bank_rsp_valid(bank_rsp_valid),
      .bank_rsp_data(bank_rsp_data),
      .bank_rsp_ue(bank_rsp_ue),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_class(res_class),
      .res_margin(res_margin),
      .res_scores(res_scores),
      .res_flags(res_flags),
      .bank_bad_set(bank_bad_set),
      .bank_init_busy(bank_init_busy),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .err_valid(err_valid[1]),
      .err_ue(err_ue[1]),
      .err_mem(err_mem[1*6+:6]),
      .err_addr(err_addr[1*16+:16]),
      .err_ce_count(err_ce_count[1*3+:3]),
      .err_ue_count(err_ue_count[1*3+:3]),
      .err_lost(err_lost[1]),
      .tmr_fix(tree_tmr_fix),
      .event_clear(event_clear),
      .ctl_abort(tree_ctl_abort)
  );

  crs_record u_record (
      .clk(clk),
      .rst_n(rst_n),
      .instance_id(instance_id),
      .ctrl_ring_en(ctrl_ring_en),
      .desc_base(desc_base),
      .desc_count(desc_count),
      .desc_cons(desc_cons),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_cons(pay_cons),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .ev_start(ev_start),
      .ev_slot(ev_slot),
      .slot_info(slot_info),
      .desc_avail(desc_avail),
      .ring_busy(ring_busy),
      .slot_held(slot_held),
      .slot_capturing(slot_capturing),
      .slot_oldest(slot_oldest),
      .fe_frame_start(fe_frame_start),
      .rd_valid(rd_valid),
      .rd_first(rd_first),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(rd_ue),
      .ctl_abort(ctl_abort),
      .event_clear(event_clear),
      .slot_reserved(slot_reserved),
      .guard_drop(guard_drop),
      .guard_drop_slot(guard_drop_slot),
      .pay_valid(pay_valid),
      .pay_data(pay_data),
      .pay_last(pay_last),
      .pay_ue(pay_ue),
      .pay_hwm(pay_hwm),
      .fv_valid(fv_valid),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .fv_last(fv_last),
      .fv_ue(fv_ue),
      .res_valid(res_valid),
      .res_slot(res_slot),
      .res_class(res_class),
      .res_margin(res_margin),
      .res_scores(res_scores),
      .res_flags(res_flags),
      .slot_free(record_slot_free),
      .tmr_fix(record_tmr_fix),
      .desc_prod(desc_prod),
      .pay_prod(pay_prod),
      .cnt_record(cnt_record),
      .cnt_drop_desc_err(cnt_drop_desc_err),
      .cnt_truncated(cnt_truncated),
      .cnt_payload_err(cnt_payload_err),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr(axi_err_addr),
      .axi_err_info(axi_err_info),
      .err_valid(err_valid[6]),
      .err_ue(err_ue[6]),
      .err_mem(err_mem[6*6+:6]),
      .err_addr(err_addr[6*16+:16]),
      .err_ce_count(err_ce_count[6*3+:3]),
      .err_ue_count(err_ue_count[6*3+:3]),
      .err_lost(err_lost[6]),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bresp(m_axi_bresp)
  );

endmodule
