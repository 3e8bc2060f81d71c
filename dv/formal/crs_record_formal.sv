`include "crs_defs.vh"

module crs_record_formal (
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
    input                                 m_axi_awready,
    input                                 m_axi_wready,
    input                                 m_axi_bvalid,
    input  [                         1:0] m_axi_bresp
);

  localparam [1:0] KIND_DESC = 2'd1;
  localparam MAX_DESC_LOG2 = 3;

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
      .slot_held(2'b00),
      .slot_capturing(2'b00),
      .slot_oldest(1'b0),
      .fe_frame_start(1'b0),
      .rd_valid(1'b0),
      .rd_first(1'b0),
      .rd_last(1'b0),
      .rd_slot(1'b0),
      .rd_ue(1'b0),
      .ctl_abort(1'b0),
      .event_clear(),
      .slot_reserved(),
      .guard_drop(),
      .guard_drop_slot(),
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

  // burst requests as the writer takes them, in the order it sends them
  wire        req_take = u_record.req_valid && u_record.req_ready;
  wire [ 1:0] req_kind = u_record.req_kind;
  wire [31:0] req_addr = u_record.req_addr;
  wire [ 4:0] req_beats = u_record.req_beats;
  wire        req_slot = u_record.req_slot;
  wire        desc_take = req_take && req_kind == KIND_DESC;

  // ring sizes
  wire [16:0] desc_size = 17'd1 << desc_count;
  wire [15:0] desc_mask = desc_size[15:0] - 16'd1;

  // events in start order, at most two held
  reg         first_reg = 1'b1;
  reg  [ 1:0] held_reg;
  reg         oldest_reg;
  reg         start_reg;
  reg  [ 1:0] desc_bursts_reg;
  reg  [15:0] records_reg;

  // counters for the bursts that may be answered
  reg  [ 3:0] aw_count_reg;
  reg  [ 3:0] wlast_count_reg;
  reg  [ 3:0] b_count_reg;

  wire [15:0] desc_used = desc_prod - desc_cons;
  wire [31:0] desc_expected = {desc_base[31:8], 8'd0} + {8'd0, desc_prod & desc_mask, 8'd0};
  wire        ended = slot_free != 2'b00;

  // the descriptor address is formed in two stages from DESC_PROD, so it trails it by two cycles
  reg  [15:0] entry_d1_reg;
  reg  [15:0] entry_d2_reg;
  reg  [ 1:0] entry_age_reg = 2'd0;

  always @(posedge clk) begin
    entry_d1_reg <= desc_prod & desc_mask;
    entry_d2_reg <= entry_d1_reg;
    if (first_reg) entry_age_reg <= 2'd0;
    else if (entry_age_reg != 2'd2) entry_age_reg <= entry_age_reg + 2'd1;
  end

  always @(posedge clk) begin
    first_reg <= 1'b0;
    start_reg <= rst_n && ev_start;
    if (!rst_n) begin
      held_reg        <= 2'b00;
      oldest_reg      <= 1'b0;
      desc_bursts_reg <= 2'd0;
      records_reg     <= 16'd0;
      aw_count_reg    <= 4'd0;
      wlast_count_reg <= 4'd0;
      b_count_reg     <= 4'd0;
    end else begin
      held_reg <= (held_reg & ~slot_free) | (ev_start ? (2'b01 << ev_slot) : 2'b00);
      if (ev_start && (held_reg & ~slot_free) == 2'b00) oldest_reg <= ev_slot;
      else if (ended) oldest_reg <= !oldest_reg;
      if (ended) desc_bursts_reg <= 2'd0;
      else if (desc_take) desc_bursts_reg <= desc_bursts_reg + 2'd1;
      if (cnt_record) records_reg <= records_reg + 16'd1;
      if (m_axi_awvalid && m_axi_awready) aw_count_reg <= aw_count_reg + 4'd1;
      if (m_axi_wvalid && m_axi_wready && m_axi_wlast) wlast_count_reg <= wlast_count_reg + 4'd1;
      if (m_axi_bvalid && m_axi_bready) b_count_reg <= b_count_reg + 4'd1;
    end
  end

  // environment
  reg  [15:0] desc_cons_reg;
  reg  [31:0] desc_base_reg;
  reg  [ 3:0] desc_count_reg;

  always @(posedge clk) begin
    desc_cons_reg  <= desc_cons;
    desc_base_reg  <= desc_base;
    desc_count_reg <= desc_count;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);

    // ring registers fixed, a few descriptors
    assume (desc_count != 4'd0 && desc_count <= MAX_DESC_LOG2);
    if (!first_reg) assume (desc_base == desc_base_reg && desc_count == desc_count_reg);

    // software frees space only up to what was published, from 0 at reset
    if (!rst_n) assume (desc_cons == 16'd0);
    if (!first_reg && rst_n) begin
      assume (desc_cons - desc_cons_reg <= desc_prod - desc_cons_reg);
    end

    // the capture starts a held-free slot on a free descriptor, never in consecutive cycles
    if (ev_start) assume (desc_avail && !start_reg && !held_reg[ev_slot]);

    // a response only for a burst whose address and last beat are in
    if (m_axi_bvalid) assume (aw_count_reg != b_count_reg && wlast_count_reg != b_count_reg);

    // no upset, so the planner's register checks never fail (the planner's proof shows it)
    assume (!u_record.plan_check_bad);
  end

  // the descriptor address check never fails without an upset
  always @(posedge clk) begin
    if (rst_n && !first_reg) assert (!u_record.desc_addr_bad);
  end

  wire [ 1:0] reserved = u_record.reserved;
  wire [ 2:0] desc_state = u_record.desc_state_reg;

  // descriptor bursts waiting for their responses in the writer
  wire [ 2:0] writer_out = u_record.u_axi_writer.outstanding_reg;
  wire [ 1:0] bq_head = u_record.u_axi_writer.bq_head_reg;
  wire [ 1:0] bq_tail = u_record.u_axi_writer.bq_tail_reg;
  wire [ 3:0] bq_desc = u_record.u_axi_writer.bq_desc;
  reg  [ 2:0] desc_in_bq;

  always @(*) begin : count_desc
    integer entry;
    desc_in_bq = 3'd0;
    for (entry = 0; entry < 4; entry = entry + 1) begin
      if (entry < writer_out && bq_desc[(bq_head+entry)%4]) desc_in_bq = desc_in_bq + 3'd1;
    end
  end

  // Induction lemmas on the reservation, the sequencer and the registered room, which the
  // properties below rest on. Each is checked like a property.
  wire [16:0] desc_booked = {1'b0, desc_used} + {16'd0, reserved[0]} + {16'd0, reserved[1]};

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      assert (held_reg == reserved);
      if (held_reg != 2'b00) assert (u_record.head == oldest_reg && held_reg[oldest_reg]);
      assert (desc_booked <= desc_size);
      if (u_record.desc_room_voted && !start_reg) assert (desc_booked < desc_size);
      if (desc_state != 3'd0) assert (reserved[u_record.head]);
      if (desc_state <= 3'd2) assert (desc_bursts_reg == 2'd0);
      if (desc_state == 3'd3) assert (desc_bursts_reg == 2'd1);
      if (desc_state == 3'd4 || desc_state == 3'd5) assert (desc_bursts_reg == 2'd2);
      if (desc_state == 3'd6) assert (desc_bursts_reg >= 2'd2);
      assert (desc_state <= 3'd6);
      if (entry_age_reg != 2'd0) assert (u_record.desc_entry_reg == entry_d1_reg);
      if (entry_age_reg == 2'd2)
        assert (u_record.desc_addr_reg == {desc_base[31:8], 8'd0} + {8'd0, entry_d2_reg, 8'd0});
      assert (writer_out <= 3'd4 && bq_tail - bq_head == writer_out[1:0]);
      if (desc_state == 3'd5 || desc_bursts_reg == 2'd3) assert (u_record.desc_fix_needed);
      if (desc_state == 3'd0) assert (desc_in_bq == 3'd0);
      else assert (desc_in_bq + {1'b0, u_record.desc_resp_count_reg} == {1'b0, desc_bursts_reg});
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      // descriptors only at DESC_PROD, and only while the ring has a free one
      if (desc_take) assert (desc_used < desc_size[15:0]);
      if (desc_take) assert (req_addr[31:8] == desc_expected[31:8] && req_addr[6:0] == 7'd0);

      // each event's descriptor once and whole: both halves, then at most the 4-beat repair
      if (desc_take) assert (req_slot == oldest_reg && held_reg[oldest_reg]);
      if (desc_take) assert (desc_bursts_reg != 2'd3);
      if (desc_take && desc_bursts_reg == 2'd0) assert (req_addr[7] == 1'b0 && req_beats == 5'd16);
      if (desc_take && desc_bursts_reg == 2'd1) assert (req_addr[7] == 1'b1 && req_beats == 5'd16);
      if (desc_take && desc_bursts_reg == 2'd2) assert (req_addr[7] == 1'b0 && req_beats == 5'd4);

      // events end in start order, each as one record or one descriptor error drop
      if (ended) assert (slot_free == (2'b01 << oldest_reg) && held_reg[oldest_reg]);
      if (ended) assert (desc_bursts_reg >= 2'd2);
      assert ((cnt_record || cnt_drop_desc_err) == ended);
      assert (!(cnt_record && cnt_drop_desc_err));
      assert (desc_prod == records_reg);
    end
  end

  // reach both halves of a descriptor taken while a second event is held
  always @(*) begin
    cover (rst_n && !first_reg && desc_take && desc_bursts_reg == 2'd1 && held_reg == 2'b11);
  end

endmodule
