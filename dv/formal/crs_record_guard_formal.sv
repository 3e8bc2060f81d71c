`include "crs_defs.vh"

module crs_record_guard_formal (
    input                                 clk,
    input                                 rst_n,
    input  [                         1:0] instance_id,
    input                                 ctrl_ring_en,
    input  [                        31:0] desc_base,
    input  [                         3:0] desc_count,
    input  [                        15:0] desc_cons,
    input  [                        31:0] pay_base,
    input  [                        15:0] pay_pages,
    input  [                        31:0] pay_cons,
    input                                 scrub_en,
    input                                 scrub_tick,
    input                                 ev_start,
    input                                 ev_slot,
    input  [           2*`CRS_SLOT_W-1:0] slot_info,
    input                                 pay_valid,
    input  [                        63:0] pay_data,
    input                                 pay_last,
    input                                 pay_ue,
    input                                 fv_valid,
    input  [                         5:0] fv_index,
    input  [                        15:0] fv_data,
    input                                 fv_slot,
    input                                 fv_last,
    input                                 fv_ue,
    input                                 res_valid,
    input                                 res_slot,
    input  [                         3:0] res_class,
    input  [             `CRS_SCORE_W-1:0] res_margin,
    input  [`CRS_CLASSES*`CRS_SCORE_W-1:0] res_scores,
    input  [                         7:0] res_flags,
    input  [                         1:0] slot_held,
    input  [                         1:0] slot_capturing,
    input                                 slot_oldest,
    input                                 fe_frame_start,
    input                                 rd_last,
    input                                 rd_slot,
    input                                 ctl_abort,
    input                                 m_axi_awready,
    input                                 m_axi_wready,
    input                                 m_axi_bvalid,
    input  [                         1:0] m_axi_bresp
);

  localparam GUARD_FRAMES = 3;
  localparam GUARD_CYCLES = 4;
  localparam GUARD_REARM = 3;

  wire        desc_avail;
  wire        ring_busy;
  wire        pay_hwm;
  wire [ 1:0] slot_free;
  wire [15:0] desc_prod;
  wire [31:0] pay_prod;
  wire        cnt_record;
  wire        cnt_drop_desc_err;
  wire        cnt_truncated;
  wire        cnt_payload_err;
  wire        axi_err_valid;
  wire [31:0] axi_err_addr;
  wire [ 2:0] axi_err_info;
  wire        err_valid;
  wire        err_ue;
  wire [ 5:0] err_mem;
  wire [15:0] err_addr;
  wire [ 2:0] err_ce_count;
  wire [ 2:0] err_ue_count;
  wire        err_lost;
  wire        tmr_fix;
  wire        m_axi_awvalid;
  wire [31:0] m_axi_awaddr;
  wire [ 7:0] m_axi_awlen;
  wire [ 2:0] m_axi_awsize;
  wire [ 1:0] m_axi_awburst;
  wire [ 3:0] m_axi_awcache;
  wire [ 2:0] m_axi_awprot;
  wire        m_axi_wvalid;
  wire [63:0] m_axi_wdata;
  wire [ 7:0] m_axi_wstrb;
  wire        m_axi_wlast;
  wire        m_axi_bready;

  wire        event_clear;
  wire [ 1:0] slot_reserved;
  wire        guard_drop;
  wire        guard_drop_slot;

  crs_record #(
      .GUARD_FRAMES(GUARD_FRAMES),
      .GUARD_CYCLES(GUARD_CYCLES),
      .GUARD_REARM (GUARD_REARM)
  ) u_record (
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
      .rd_valid(rd_last),
      .rd_first(1'b0),
      .rd_last(rd_last),
      .rd_slot(rd_slot),
      .rd_ue(1'b0),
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
      .slot_free(slot_free),
      .desc_prod(desc_prod),
      .pay_prod(pay_prod),
      .cnt_record(cnt_record),
      .cnt_drop_desc_err(cnt_drop_desc_err),
      .cnt_truncated(cnt_truncated),
      .cnt_payload_err(cnt_payload_err),
      .axi_err_valid(axi_err_valid),
      .axi_err_addr(axi_err_addr),
      .axi_err_info(axi_err_info),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(tmr_fix),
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

  // The guard's reference: ticks of the watched slot as the interface specification counts them.
  // Frame starts until the slot's readout has ended, bus cycles that wait on nothing after it, and
  // every cycle of the short count after a clear without a reservation. The count restarts when
  // the slot is freed, taken again or still capturing, and holds while its descriptor streams.
  reg        first_reg = 1'b1;
  reg  [1:0] started_reg;
  reg  [1:0] ended_reg;
  reg  [4:0] ticks_reg;
  reg        stage_reg;
  reg        rearm_reg;
  reg        fired_reg;
  reg        slot_reg;
  reg        clear_due_reg;
  reg        drop_due_reg;
  reg        drop_slot_reg;

  wire       oldest = slot_oldest;
  wire       watched = slot_held[oldest] && !slot_capturing[oldest];
  // a drop meets a readout that starts or runs, so the guard watches the slot again
  wire       refused = drop_due_reg &&
      ((started_reg[drop_slot_reg] && !slot_free[drop_slot_reg]) ||
       (ev_start && ev_slot == drop_slot_reg));
  wire       restart = !watched || oldest != slot_reg || (refused && drop_slot_reg == oldest);
  wire       stage = started_reg[oldest] && ended_reg[oldest];
  wire       streaming = u_record.streaming[oldest];
  wire       bus_wait = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      m_axi_bready;
  wire       tick = rearm_reg ? 1'b1 : stage ? !bus_wait : fe_frame_start;
  wire [4:0] limit = rearm_reg ? GUARD_REARM : stage ? GUARD_CYCLES : GUARD_FRAMES;
  wire       freed = slot_free[oldest];
  wire       due = !restart && stage == stage_reg && !fired_reg && !streaming && tick &&
      ticks_reg + 5'd1 == limit && !freed;
  wire       starting = ev_start && ev_slot == oldest;
  wire       booked = started_reg[oldest] || starting;

  always @(posedge clk) begin : reference
    integer slot;
    first_reg <= 1'b0;
    if (!rst_n) begin
      started_reg   <= 2'b00;
      ended_reg     <= 2'b00;
      ticks_reg     <= 5'd0;
      stage_reg     <= 1'b0;
      rearm_reg     <= 1'b0;
      fired_reg     <= 1'b0;
      slot_reg      <= 1'b0;
      clear_due_reg <= 1'b0;
      drop_due_reg  <= 1'b0;
      drop_slot_reg <= 1'b0;
    end else begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (ev_start && ev_slot == slot[0]) begin
          started_reg[slot] <= 1'b1;
          ended_reg[slot]   <= 1'b0;
        end
        if (slot_free[slot]) started_reg[slot] <= 1'b0;
        if ((rd_last && rd_slot == slot[0]) || u_record.ev_abort[slot]) ended_reg[slot] <= 1'b1;
      end
      slot_reg      <= oldest;
      stage_reg     <= stage;
      clear_due_reg <= due && (booked || (!started_reg[!oldest] && !rearm_reg));
      drop_due_reg  <= due && !booked && (started_reg[!oldest] || rearm_reg);
      drop_slot_reg <= oldest;
      if (restart) begin
        ticks_reg <= 5'd0;
        fired_reg <= 1'b0;
        rearm_reg <= 1'b0;
      end else if (stage != stage_reg) begin
        ticks_reg <= 5'd0;
        rearm_reg <= 1'b0;
      end else if (rearm_reg && booked) begin
        ticks_reg <= 5'd0;
        rearm_reg <= 1'b0;
      end else if (due && !booked && !started_reg[!oldest] && !rearm_reg) begin
        ticks_reg <= 5'd0;
        rearm_reg <= 1'b1;
      end else if (due) begin
        ticks_reg <= 5'd0;
        fired_reg <= 1'b1;
        rearm_reg <= 1'b0;
      end else if (tick && !fired_reg && !streaming && ticks_reg + 5'd1 != limit) begin
        ticks_reg <= ticks_reg + 5'd1;
      end
    end
  end

  // environment: reset first, the trigger's slot state consistent, one event per slot
  always @(*) begin
    if (first_reg) assume (!rst_n);
    if (slot_held == 2'b00) assume (!slot_oldest);
    if (slot_held != 2'b00) assume (slot_held[slot_oldest]);
    assume ((slot_capturing & ~slot_held) == 2'b00);
    if (ev_start) assume (desc_avail && slot_held[ev_slot] && !started_reg[ev_slot]);
    if (rd_last) assume (started_reg[rd_slot]);
    assume (!ctl_abort);

    // no upset, so the writer's register checks never fail
    assume (!u_record.plan_check_bad && !u_record.desc_addr_bad);
  end

  // the guard fires exactly when the reference reaches its limit, and every fire is logged
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      assert (u_record.guard_fire == due);
      assert (event_clear == clear_due_reg);
      if (guard_drop) assert (drop_due_reg && guard_drop_slot == drop_slot_reg);
      if (drop_due_reg && !slot_reserved[drop_slot_reg]) assert (guard_drop);
      assert (ticks_reg < limit || restart || stage != stage_reg);
      assert (u_record.guard_count == ticks_reg || restart || stage != stage_reg);
      assert (u_record.guard_rearm == rearm_reg && u_record.guard_fired == fired_reg);
      assert (u_record.guard_slot == slot_reg && u_record.guard_stage == stage_reg);
      assert (u_record.reserved == started_reg);
      assert (u_record.readout_done[0] == ended_reg[0] || !started_reg[0]);
      assert (u_record.readout_done[1] == ended_reg[1] || !started_reg[1]);
    end
  end

  // reach a fire with a reservation and a drop after the short count
  always @(*) begin
    cover (rst_n && !first_reg && event_clear && started_reg != 2'b00);
    cover (rst_n && !first_reg && guard_drop);
  end

endmodule
