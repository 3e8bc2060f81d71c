// The guard's reference as the interface specification counts it, with the properties of the
// formal harness crs_record_guard_formal written as concurrent assertions for simulation.
module crs_record_guard_sva #(
    parameter GUARD_FRAMES = 4096,
    parameter GUARD_CYCLES = 8192,
    parameter GUARD_REARM  = 96
) (
    input       clk,
    input       rst_n,
    input [1:0] slot_held,
    input [1:0] slot_capturing,
    input       slot_oldest,
    input       fe_frame_start,
    input       rd_last,
    input       rd_slot,
    input       ev_start,
    input       ev_slot,
    input [1:0] slot_free,
    input [1:0] slot_reserved,
    input [1:0] streaming,
    input [1:0] ev_abort,
    input [1:0] complete,
    input [1:0] aborted,
    input       ctl_abort,
    input       guard_fire,
    input       event_clear,
    input       guard_drop,
    input       guard_drop_slot,
    input       m_axi_awvalid,
    input       m_axi_awready,
    input       m_axi_wvalid,
    input       m_axi_wready,
    input       m_axi_bready
);

  reg  [ 1:0] started_reg;
  reg  [ 1:0] ended_reg;
  reg  [13:0] ticks_reg;
  reg         stage_reg;
  reg         rearm_reg;
  reg         fired_reg;
  reg         slot_reg;
  reg         clear_due_reg;
  reg         drop_due_reg;
  reg         drop_slot_reg;
  int         checks = 0;
  int         fires = 0;

  wire        oldest = slot_oldest;
  wire        watched = slot_held[oldest] && !slot_capturing[oldest];
  wire        refused = drop_due_reg &&
      ((started_reg[drop_slot_reg] && !slot_free[drop_slot_reg]) ||
       (ev_start && ev_slot == drop_slot_reg));
  wire        restart = !watched || oldest != slot_reg || (refused && drop_slot_reg == oldest);
  wire        stage = started_reg[oldest] && ended_reg[oldest];
  wire        bus_wait = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      m_axi_bready;
  wire        tick = rearm_reg ? 1'b1 : stage ? !bus_wait : fe_frame_start;
  wire [13:0] limit = rearm_reg ? 14'(GUARD_REARM) : stage ? 14'(GUARD_CYCLES) : 14'(GUARD_FRAMES);
  wire        due = !restart && stage == stage_reg && !fired_reg && !streaming[oldest] && tick &&
      ticks_reg + 14'd1 == limit && !slot_free[oldest];
  wire        booked = started_reg[oldest] || (ev_start && ev_slot == oldest);

  always @(posedge clk) begin : reference
    integer slot;
    if (!rst_n) begin
      started_reg   <= 2'b00;
      ended_reg     <= 2'b00;
      ticks_reg     <= 14'd0;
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
        if ((rd_last && rd_slot == slot[0]) || ev_abort[slot]) ended_reg[slot] <= 1'b1;
      end
      slot_reg      <= oldest;
      stage_reg     <= stage;
      clear_due_reg <= ctl_abort || (due && (booked || (!started_reg[!oldest] && !rearm_reg)));
      drop_due_reg  <= due && !booked && (started_reg[!oldest] || rearm_reg);
      drop_slot_reg <= oldest;
      if (restart) begin
        ticks_reg <= 14'd0;
        fired_reg <= 1'b0;
        rearm_reg <= 1'b0;
      end else if (stage != stage_reg) begin
        ticks_reg <= 14'd0;
        rearm_reg <= 1'b0;
      end else if (rearm_reg && booked) begin
        ticks_reg <= 14'd0;
        rearm_reg <= 1'b0;
      end else if (due && !booked && !started_reg[!oldest] && !rearm_reg) begin
        ticks_reg <= 14'd0;
        rearm_reg <= 1'b1;
      end else if (due) begin
        ticks_reg <= 14'd0;
        fired_reg <= 1'b1;
        rearm_reg <= 1'b0;
      end else if (tick && !fired_reg && !streaming[oldest] && ticks_reg + 14'd1 != limit) begin
        ticks_reg <= ticks_reg + 14'd1;
      end
      checks <= checks + 1;
      if (guard_fire) fires <= fires + 1;
    end
  end

  // the guard fires exactly when its reference reaches the limit, never early and never late
  a_fire_exact: assert property (@(posedge clk) disable iff (!rst_n) guard_fire == due);

  // a fire with a reservation, or with none anywhere before the short count, clears in the next
  // cycle, and every clear has a fire, an abort request or a failed check of its own behind it
  a_clear: assert property (@(posedge clk) disable iff (!rst_n) ##1 event_clear == clear_due_reg);

  // a drop follows a fire without a reservation, for the watched slot, unless it is reserved
  a_drop_cause: assert property (@(posedge clk) disable iff (!rst_n)
      guard_drop |-> drop_due_reg && guard_drop_slot == drop_slot_reg);
  a_drop_given: assert property (@(posedge clk) disable iff (!rst_n)
      drop_due_reg && !slot_reserved[drop_slot_reg] |-> guard_drop);

  // the clear ends every reserved slot that is neither on its way, complete nor ended already
  wire [1:0] booked_mask = (slot_reserved & ~slot_free) | (ev_start ? (2'b01 << ev_slot) : 2'b00);
  a_ended: assert property (@(posedge clk) disable iff (!rst_n)
      ev_abort == (event_clear ? (booked_mask & ~streaming & ~complete & ~aborted) : 2'b00));
  a_ended_set: assert property (@(posedge clk) disable iff (!rst_n)
      ev_abort[0] |=> aborted[0]);
  a_ended_set1: assert property (@(posedge clk) disable iff (!rst_n)
      ev_abort[1] |=> aborted[1]);

  // a held slot whose window has closed is never watched past the limit without a fire
  a_bound: assert property (@(posedge clk) disable iff (!rst_n)
      restart || stage != stage_reg || ticks_reg < limit);

endmodule

bind crs_record crs_record_guard_sva #(
    .GUARD_FRAMES(GUARD_FRAMES),
    .GUARD_CYCLES(GUARD_CYCLES),
    .GUARD_REARM (GUARD_REARM)
) u_guard_sva (
    .clk(clk),
    .rst_n(rst_n),
    .slot_held(slot_held),
    .slot_capturing(slot_capturing),
    .slot_oldest(slot_oldest),
    .fe_frame_start(fe_frame_start),
    .rd_last(rd_last),
    .rd_slot(rd_slot),
    .ev_start(ev_start),
    .ev_slot(ev_slot),
    .slot_free(slot_free),
    .slot_reserved(slot_reserved),
    .streaming(streaming),
    .ev_abort(ev_abort),
    .complete(complete),
    .aborted(aborted_reg),
    .ctl_abort(ctl_abort || control_bad),
    .guard_fire(guard_fire),
    .event_clear(event_clear),
    .guard_drop(guard_drop),
    .guard_drop_slot(guard_drop_slot),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_bready(m_axi_bready)
);
