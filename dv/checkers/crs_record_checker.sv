module crs_record_checker (
    input clk,
    input rst_n,

    input        ev_start,
    input        ev_slot,
    input        desc_avail,
    input        pay_valid,
    input        fv_valid,
    input        fv_slot,
    input        res_valid,
    input        res_slot,
    input [ 1:0] slot_free,
    input        cnt_record,
    input        cnt_drop_desc_err,
    input        cnt_truncated,
    input [15:0] desc_cons,
    input [ 3:0] desc_count,
    input [31:0] desc_base,
    input [31:0] pay_base,
    input [15:0] pay_pages,
    input [31:0] pay_cons,
    input [31:0] pay_prod,

    input [ 1:0] reserved,
    input        head,
    input [ 1:0] plan_done_reg,
    input [ 1:0] in_done_reg,
    input        in_open,
    input        res_busy,
    input [ 2:0] bursts_0,
    input [ 2:0] bursts_1,
    input [15:0] desc_prod_count,
    input [ 2:0] desc_state_reg,
    input        desc_finish,
    input        desc_fix_needed,
    input        send_busy,
    input        fix_start,
    input [ 4:0] req_beats,
    input        req_valid,
    input        req_ready,
    input [ 1:0] req_kind,
    input [31:0] req_addr,
    input        req_slot,
    input [ 3:0] err_waiting,
    input        err_valid,
    input [ 6:0] plan_avail,
    input [ 2:0] plan_state_reg,
    input        plan_slot_reg,
    input        plan_burst,
    input        room_ok,
    input [ 4:0] burst_beats,
    input [27:0] pay_offset,
    input [27:0] ring_bytes,
    input        offset_valid_reg,

    input        m_axi_awvalid,
    input        m_axi_awready,
    input [31:0] m_axi_awaddr,
    input [ 7:0] m_axi_awlen,
    input [ 2:0] m_axi_awsize,
    input [ 1:0] m_axi_awburst,
    input [ 3:0] m_axi_awcache,
    input [ 2:0] m_axi_awprot,
    input        m_axi_wvalid,
    input        m_axi_wready,
    input [63:0] m_axi_wdata,
    input [ 7:0] m_axi_wstrb,
    input        m_axi_wlast,
    input        m_axi_bvalid,
    input        m_axi_bready
);

  localparam MAX_OUTSTANDING = 4;

  // reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready)
  else $error("record: AXI valid or ready while reset is low");

  // address channel
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("record: AW dropped or changed while stalled");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01 &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awaddr[2:0] == 3'd0)
  else
    $error(
        "record: AW attributes %0d %0d %b %b addr %h",
        m_axi_awsize,
        m_axi_awburst,
        m_axi_awcache,
        m_axi_awprot,
        m_axi_awaddr
    );

  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awlen < 8'd16)
  else $error("record: burst of %0d beats", m_axi_awlen + 1);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> {1'b0, m_axi_awaddr[11:0]} + ({5'd0, m_axi_awlen} + 13'd1) * 13'd8 <= 13'd4096)
  else $error("record: burst at %h of %0d beats crosses 4 KB", m_axi_awaddr, m_axi_awlen + 1);

  // data channel
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ) && $stable(
      m_axi_wstrb
  ))
  else $error("record: W dropped or changed while stalled");

  a_w_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb == 8'hFF)
  else $error("record: partial strobes %h", m_axi_wstrb);

  // burst lengths in address order, a data beat never runs ahead of its address
  reg [3:0] len_q[0:7];
  reg [2:0] len_head;
  reg [2:0] len_tail;
  reg [3:0] len_count;
  reg [3:0] beat;
  reg aw_seen;
  reg [3:0] outstanding;
  wire aw_new = m_axi_awvalid && !aw_seen;
  wire w_done = m_axi_wvalid && m_axi_wready;
  wire w_end = w_done && (beat == len_q[len_head]);
  wire b_done = m_axi_bvalid && m_axi_bready;

  always @(posedge clk) begin
    if (!rst_n) begin
      len_head <= 3'd0;
      len_tail <= 3'd0;
      len_count <= 4'd0;
      beat <= 4'd0;
      aw_seen <= 1'b0;
      outstanding <= 4'd0;
    end else begin
      aw_seen <= m_axi_awvalid && !m_axi_awready;
      if (aw_new) begin
        len_q[len_tail] <= m_axi_awlen[3:0];
        len_tail <= len_tail + 3'd1;
      end
      if (w_end) len_head <= len_head + 3'd1;
      len_count <= len_count + {3'd0, aw_new} - {3'd0, w_end};
      if (w_done) beat <= w_end ? 4'd0 : beat + 4'd1;
      outstanding <= outstanding + {3'd0, aw_new} - {3'd0, b_done};
    end
  end

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> len_count != 4'd0)
  else $error("record: write data offered before its address");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid |-> m_axi_wlast == (beat == len_q[len_head]))
  else
    $error(
        "record: WLAST %b on beat %0d of a %0d-beat burst", m_axi_wlast, beat, len_q[len_head] + 1
    );

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= MAX_OUTSTANDING)
  else $error("record: %0d bursts outstanding", outstanding);

  a_bready_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> outstanding != 4'd0 || aw_new)
  else $error("record: BREADY with no burst outstanding");

  // upstream rules the writer relies on
  a_start_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_start |-> desc_avail && !reserved[ev_slot])
  else $error("record: ev_start for slot %0d without a free descriptor or slot", ev_slot);

  // the registered room misses a reservation made in the cycle before
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ev_start |=> !ev_start)
  else $error("record: ev_start in two consecutive cycles");

  a_payload_open :
  assert property (@(posedge clk) disable iff (!rst_n) pay_valid |-> in_open)
  else $error("record: payload word with no event open");

  a_features_slot :
  assert property (@(posedge clk) disable iff (!rst_n) fv_valid |-> reserved[fv_slot])
  else $error("record: feature for slot %0d that holds no event", fv_slot);

  a_result_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid |-> reserved[res_slot] && !res_busy)
  else $error("record: result for slot %0d that holds no event, or while one is stored", res_slot);

  // reservation and outcome
  a_reservation :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, desc_prod_count - desc_cons} + {15'd0, reserved[0]} + {15'd0, reserved[1]} <=
      (17'd1 << desc_count))
  else $error("record: more descriptors reserved than free");

  a_free_one :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_free != 2'b11 && ((slot_free & ~reserved) == 2'b00))
  else $error("record: slot_free %b with reserved %b", slot_free, reserved);

  a_free_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot_free != 2'b00 |-> slot_free == (2'b01 << head))
  else $error("record: a slot other than the oldest was freed");

  a_outcome :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cnt_record || cnt_drop_desc_err) == (slot_free != 2'b00) && !(cnt_record && cnt_drop_desc_err))
  else
    $error(
        "record: outcome pulses record %b drop %b free %b", cnt_record, cnt_drop_desc_err, slot_free
    );

  a_head_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserved == 2'b11 |-> !plan_done_reg[~head] || plan_done_reg[head])
  else $error("record: younger event planned before the older one");

  a_input_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    reserved == 2'b11 |-> !in_done_reg[~head] || in_done_reg[head])
  else $error("record: younger event's payload ended before the older one's");

  a_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
    bursts_0 <= MAX_OUTSTANDING && bursts_1 <= MAX_OUTSTANDING)
  else $error("record: per-slot burst counts %0d %0d", bursts_0, bursts_1);

  // The descriptor outcome needs every word streamed, because only then is it known whether
  // words 0 to 3 are written again.
  a_finish_after_stream :
  assert property (@(posedge clk) disable iff (!rst_n) desc_finish |-> !send_busy)
  else $error("record: descriptor outcome while its words still stream");

  a_fix_only_flagged :
  assert property (@(posedge clk) disable iff (!rst_n) fix_start |-> desc_fix_needed)
  else $error("record: descriptor words rewritten without an uncorrectable word");

  a_fix_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_kind == 2'd1 && req_beats != 5'd16 |-> desc_state_reg == 3'd5 && req_beats == 5'd4)
  else $error("record: descriptor burst of %0d beats in state %0d", req_beats, desc_state_reg);

  // error reports leave one a cycle while any wait
  a_err_drain :
  assert property (@(posedge clk) disable iff (!rst_n) err_waiting != 4'd0 |=> err_valid)
  else $error("record: error reports wait but none is forwarded");

  // planner
  a_plan_avail :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_state_reg == 2'd1 |-> plan_avail <= 7'd64)
  else $error("record: %0d words unplanned, more than the FIFO holds", plan_avail);

  a_plan_room :
  assert property (@(posedge clk) disable iff (!rst_n) plan_burst |-> room_ok && offset_valid_reg)
  else $error("record: payload burst without room");

  a_plan_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_burst |-> {1'b0, pay_offset[11:0]} + {5'd0, burst_beats, 3'd0} <= 13'd4096 &&
      burst_beats != 5'd0 && burst_beats <= 5'd16)
  else $error("record: planned burst of %0d beats at offset %h", burst_beats, pay_offset);

  a_offset_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    offset_valid_reg && ring_bytes != 28'd0 |-> pay_offset < ring_bytes)
  else $error("record: ring offset %h outside the ring of %h bytes", pay_offset, ring_bytes);

  a_truncated_once :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_truncated |-> plan_state_reg == 2'd2)
  else $error("record: truncation counted outside the end of an event");

  // free space and order against a model of the events and bytes taken by the writer
  wire        desc_take = req_valid && req_ready && req_kind == 2'd1;
  wire        pay_take = req_valid && req_ready && req_kind == 2'd0;
  wire [16:0] desc_size = 17'd1 << desc_count;
  wire [15:0] desc_index = desc_prod_count & (desc_size[15:0] - 16'd1);
  wire [31:0] desc_at = {desc_base[31:8], 8'd0} + {8'd0, desc_index, 8'd0};
  wire [31:0] pay_ring = {4'd0, pay_pages, 12'd0};
  wire [31:0] pay_bytes = {24'd0, req_beats, 3'd0};
  wire        ended = slot_free != 2'b00;

  reg  [ 1:0] held_reg;
  reg         oldest_reg;
  reg  [ 1:0] desc_bursts_reg;
  reg  [15:0] records_reg;
  reg  [31:0] pay_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg        <= 2'b00;
      oldest_reg      <= 1'b0;
      desc_bursts_reg <= 2'd0;
      records_reg     <= 16'd0;
      pay_sent_reg    <= 32'd0;
    end else begin
      held_reg <= (held_reg & ~slot_free) | (ev_start ? (2'b01 << ev_slot) : 2'b00);
      if (ev_start && (held_reg & ~slot_free) == 2'b00) oldest_reg <= ev_slot;
      else if (ended) oldest_reg <= !oldest_reg;
      if (ended) desc_bursts_reg <= 2'd0;
      else if (desc_take) desc_bursts_reg <= desc_bursts_reg + 2'd1;
      if (cnt_record) records_reg <= records_reg + 16'd1;
      if (pay_take) pay_sent_reg <= pay_sent_reg + pay_bytes;
    end
  end

  a_desc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_take |-> desc_prod_count - desc_cons < desc_size[15:0])
  else $error("record: descriptor %0d written with DESC_CONS at %0d", desc_prod_count, desc_cons);

  a_desc_at_prod :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_take |-> req_addr[31:8] == desc_at[31:8] && req_addr[6:0] == 7'd0)
  else $error("record: descriptor burst at %h, DESC_PROD %0d", req_addr, desc_prod_count);

  a_desc_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_take |-> req_slot == oldest_reg && held_reg[oldest_reg])
  else $error("record: descriptor of slot %0d ahead of the oldest event", req_slot);

  a_desc_bursts :
  assert property (@(posedge clk) disable iff (!rst_n)
    desc_take |-> (desc_bursts_reg == 2'd0 && !req_addr[7] && req_beats == 5'd16) ||
      (desc_bursts_reg == 2'd1 && req_addr[7] && req_beats == 5'd16) ||
      (desc_bursts_reg == 2'd2 && !req_addr[7] && req_beats == 5'd4))
  else $error("record: descriptor burst %0d at %h of %0d beats", desc_bursts_reg, req_addr, req_beats);

  a_end_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
    ended |-> slot_free == (2'b01 << oldest_reg) && held_reg[oldest_reg] && desc_bursts_reg >= 2'd2)
  else $error("record: slot_free %b, oldest event in slot %0d", slot_free, oldest_reg);

  a_prod_records :
  assert property (@(posedge clk) disable iff (!rst_n) desc_prod_count == records_reg)
  else $error("record: DESC_PROD %0d after %0d records", desc_prod_count, records_reg);

  a_pay_prod :
  assert property (@(posedge clk) disable iff (!rst_n) pay_prod == pay_sent_reg)
  else $error("record: PAY_PROD %h after %h bytes of bursts", pay_prod, pay_sent_reg);

  a_pay_at_prod :
  assert property (@(posedge clk) disable iff (!rst_n)
    pay_take |-> req_addr == {pay_base[31:12], 12'd0} + pay_sent_reg % pay_ring)
  else $error("record: payload burst at %h, PAY_PROD %h", req_addr, pay_sent_reg);

  a_pay_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pay_take |-> pay_sent_reg + pay_bytes - {pay_cons[31:3], 3'd0} <= pay_ring)
  else $error("record: payload burst to %h past PAY_CONS %h", pay_sent_reg + pay_bytes, pay_cons);

  // cover points
  c_both_reserved :
  cover property (@(posedge clk) disable iff (!rst_n) reserved == 2'b11);
  c_w_before_aw_done :
  cover property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && m_axi_wready && m_axi_awvalid && !m_axi_awready);
  c_four_outstanding :
  cover property (@(posedge clk) disable iff (!rst_n) outstanding == 4'd4);
  c_plan_slot1 :
  cover property (@(posedge clk) disable iff (!rst_n) plan_burst && plan_slot_reg);
  c_fix_burst :
  cover property (@(posedge clk) disable iff (!rst_n) fix_start);
  c_err_backlog :
  cover property (@(posedge clk) disable iff (!rst_n) $countones(err_waiting) >= 2);

endmodule

module crs_pay_fifo_checker (
    input clk,
    input rst_n,
    input push_valid,
    input full,
    input hwm,
    input out_valid,
    input out_ready,
    input [63:0] out_data,
    input out_ue,
    input [6:0] wr_ptr_reg,
    input [6:0] rd_ptr_reg,
    input [6:0] count_reg,
    input [1:0] inflight_reg,
    input [2:0] skid_count_reg,
    input init_busy
);

  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full && !init_busy)
  else $error("pay fifo: push while full or in init");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 7'd64)
  else $error("pay fifo: count %0d", count_reg);

  a_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n)
    count_reg == (wr_ptr_reg - rd_ptr_reg) + {5'd0, inflight_reg} + {4'd0, skid_count_reg})
  else
    $error(
        "pay fifo: count %0d is not RAM %0d + in flight %0d + skid %0d",
        count_reg,
        wr_ptr_reg - rd_ptr_reg,
        inflight_reg,
        skid_count_reg
    );

  a_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    {1'b0, skid_count_reg} + {2'd0, inflight_reg} <= 4'd4)
  else
    $error(
        "pay fifo: skid %0d and in flight %0d overfill the buffer", skid_count_reg, inflight_reg
    );

  // a single upset of the waiting entry is corrected, so only an uncorrectable one shows
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && !out_ready |=> out_valid && ($stable(
      out_data
  ) || out_ue))
  else $error("pay fifo: head word changed while not taken");

  a_hwm :
  assert property (@(posedge clk) disable iff (!rst_n) hwm == (count_reg > 7'd40))
  else $error("pay fifo: pay_hwm %b at count %0d", hwm, count_reg);

  a_full :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count_reg == 7'd64))
  else $error("pay fifo: full %b at count %0d", full, count_reg);

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);

endmodule

module crs_axi_writer_checker (
    input clk,
    input rst_n,
    input req_valid,
    input req_ready,
    input [1:0] req_kind,
    input [4:0] req_beats,
    input [2:0] outstanding_reg,
    input [3:0] wq_count_reg,
    input w_active_reg,
    input [4:0] w_left_reg,
    input ds_valid,
    input ds_ready,
    input pay_valid,
    input pay_ready
);

  a_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_beats != 5'd0 && req_beats <= 5'd16 && req_kind != 2'd3)
  else $error("axi writer: request of %0d beats, kind %0d", req_beats, req_kind);

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg <= 3'd4)
  else $error("axi writer: %0d outstanding", outstanding_reg);

  a_wq :
  assert property (@(posedge clk) disable iff (!rst_n) wq_count_reg <= 4'd8)
  else $error("axi writer: data queue holds %0d", wq_count_reg);

  a_w_left :
  assert property (@(posedge clk) disable iff (!rst_n)
    w_active_reg |-> w_left_reg != 5'd0 && w_left_reg <= 5'd16)
  else $error("axi writer: %0d beats left in an active burst", w_left_reg);

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(ds_ready && pay_ready))
  else $error("axi writer: both sources selected");

  c_descriptor_stall :
  cover property (@(posedge clk) disable iff (!rst_n) ds_valid && !ds_ready);
  c_payload_stall :
  cover property (@(posedge clk) disable iff (!rst_n) pay_valid && !pay_ready && w_active_reg);

endmodule

module crs_desc_buf_checker (
    input clk,
    input rst_n,
    input res_check,
    input [2:0] res_hold_step_reg,
    input res_head_ce,
    input res_head_ue,
    input margin_ce,
    input margin_ue,
    input score_low_ce,
    input score_high_ce,
    input [2:0] score_low_index,
    input [2:0] score_high_index,
    input [8*24-1:0] res_hold_scores_reg,
    input [8*6-1:0] res_hold_score_check_reg,
    input fv_valid,
    input [5:0] fv_index,
    input [2:0] fv_held_ce,
    input [2:0] fv_held_ue,
    input fv_found_ce,
    input fv_found_ue,
    input [1:0] res_found_ce,
    input [1:0] res_found_ue,
    input skid_found_ce,
    input skid_found_ue
);

  wire [7:0] score_ce;
  wire [7:0] score_ue;

  genvar score;
  generate
    for (score = 0; score < 8; score = score + 1) begin : g_score
      wire [23:0] data;
      wire [ 5:0] syndrome;
      crs_secded_dec #(
          .DATA_W(24)
      ) u_dec (
          .code({res_hold_score_check_reg[6*score+:6], res_hold_scores_reg[24*score+:24]}),
          .data(data),
          .ce(score_ce[score]),
          .ue(score_ue[score]),
          .syndrome(syndrome)
      );

      a_score_rewritten :
      assert property (@(posedge clk) disable iff (!rst_n)
        res_check && res_hold_step_reg >= 3'd2 &&
          ((score_low_ce && score_low_index == score) ||
           (score_high_ce && score_high_index == score)) |=> !score_ce[score] && !score_ue[score])
      else $error("desc buf: score %0d corrected at a write but not rewritten clean", score);
    end
  endgenerate

  // a held result field that a write corrected holds a clean code in the next cycle
  a_head_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_check && res_hold_step_reg <= 3'd1 && res_head_ce |=> !res_head_ce && !res_head_ue)
  else $error("desc buf: class and flags corrected at a write but not rewritten clean");

  a_margin_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_check && res_hold_step_reg == 3'd1 && margin_ce |=> !margin_ce && !margin_ue)
  else $error("desc buf: margin corrected at a write but not rewritten clean");

  // each check counts in one kind only, and a feature word only when its fourth feature writes it
  a_found_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(fv_found_ce && fv_found_ue) && ((res_found_ce & res_found_ue) == 2'b00) &&
      !(skid_found_ce && skid_found_ue))
  else $error("desc buf: a check counted as both CE and UE");

  a_feature_found :
  assert property (@(posedge clk) disable iff (!rst_n)
    (fv_found_ce || fv_found_ue) |-> fv_valid && fv_index[1:0] == 2'd3 &&
      (|fv_held_ce || |fv_held_ue))
  else $error("desc buf: feature word error counted outside a word write");

  c_head_rewritten :
  cover property (@(posedge clk) disable iff (!rst_n) res_check && res_head_ce);
  c_result_ue :
  cover property (@(posedge clk) disable iff (!rst_n) |res_found_ue);
  c_result_pair :
  cover property (@(posedge clk) disable iff (!rst_n)
    (res_found_ce[0] || res_found_ue[0]) && (res_found_ce[1] || res_found_ue[1]));

endmodule

module crs_record_plan_checker (
    input clk,
    input rst_n,
    input [2:0] plan_state_reg,
    input info_fix,
    input start_ce,
    input end_ce,
    input length_mismatch,
    input length_again_reg,
    input info_found_ce,
    input info_found_ue
);

  // a start or end corrected while the length is formed is written back clean, and the length is
  // formed again
  a_info_rewritten :
  assert property (@(posedge clk) disable iff (!rst_n)
    info_fix |=> plan_state_reg == 2'd3 && !start_ce && !end_ce)
  else $error("record plan: corrected start or end not written back clean");

  // length copies that disagree are formed again once
  a_length_again :
  assert property (@(posedge clk) disable iff (!rst_n)
    plan_state_reg == 3'd4 && length_mismatch && !length_again_reg |=> plan_state_reg == 3'd3)
  else $error("record plan: disagreeing length copies were encoded");

  a_plan_state :
  assert property (@(posedge clk) disable iff (!rst_n) plan_state_reg <= 3'd4)
  else $error("record plan: unused state %0d", plan_state_reg);

  a_info_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !(info_found_ce && info_found_ue))
  else $error("record plan: start and length counted as both CE and UE");

  c_info_fix :
  cover property (@(posedge clk) disable iff (!rst_n) info_fix);
  c_length_again :
  cover property (@(posedge clk) disable iff (!rst_n) plan_state_reg == 3'd4 && length_mismatch);

endmodule

// payload words in the clear cycle and the next are dropped, as cleared units may still send them
bind crs_record crs_record_checker u_record_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ev_start(ev_start),
    .ev_slot(ev_slot),
    .desc_avail(desc_avail),
    .pay_valid(pay_valid && !input_discard),
    .fv_valid(fv_valid),
    .fv_slot(fv_slot),
    .res_valid(res_valid),
    .res_slot(res_slot),
    .slot_free(slot_free),
    .cnt_record(cnt_record),
    .cnt_drop_desc_err(cnt_drop_desc_err),
    .cnt_truncated(cnt_truncated),
    .desc_cons(desc_cons),
    .desc_count(desc_count),
    .desc_base(desc_base),
    .pay_base(pay_base),
    .pay_pages(pay_pages),
    .pay_cons(pay_cons),
    .pay_prod(pay_prod),
    .reserved(reserved),
    .head(head),
    .plan_done_reg(plan_done),
    .in_done_reg(u_plan.in_done_reg),
    .in_open(in_open),
    .res_busy(res_busy),
    .bursts_0(u_plan.bursts_reg[0]),
    .bursts_1(u_plan.bursts_reg[1]),
    .desc_prod_count(desc_prod_count),
    .desc_state_reg(desc_state_reg),
    .desc_finish(desc_finish),
    .desc_fix_needed(desc_fix_needed),
    .send_busy(send_busy),
    .fix_start(fix_start),
    .req_beats(req_beats),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_kind(req_kind),
    .req_addr(req_addr),
    .req_slot(req_slot),
    .err_waiting(err_waiting),
    .err_valid(err_valid),
    .plan_avail(u_plan.plan_avail),
    .plan_state_reg(u_plan.plan_state_reg),
    .plan_slot_reg(plan_slot),
    .plan_burst(u_plan.plan_burst),
    .room_ok(u_plan.room_ok),
    .burst_beats(u_plan.burst_beats),
    .pay_offset(u_plan.pay_offset),
    .ring_bytes(u_plan.ring_bytes),
    .offset_valid_reg(u_plan.offset_valid_reg),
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
    .m_axi_bready(m_axi_bready)
);

bind crs_pay_fifo crs_pay_fifo_checker u_pay_fifo_checker (
    .clk(clk),
    .rst_n(rst_n),
    .push_valid(push_valid),
    .full(full),
    .hwm(hwm),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data(out_data),
    .out_ue(out_ue),
    .wr_ptr_reg(wr_ptr),
    .rd_ptr_reg(rd_ptr),
    .count_reg(count),
    .inflight_reg(inflight),
    .skid_count_reg(skid_count),
    .init_busy(init_busy)
);

bind crs_axi_writer crs_axi_writer_checker u_axi_writer_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_kind(req_kind),
    .req_beats(req_beats),
    .outstanding_reg(outstanding_reg),
    .wq_count_reg(wq_count_reg),
    .w_active_reg(w_active_reg),
    .w_left_reg(w_left_reg),
    .ds_valid(ds_valid),
    .ds_ready(ds_ready),
    .pay_valid(pay_valid),
    .pay_ready(pay_ready)
);

bind crs_desc_buf crs_desc_buf_checker u_desc_buf_checker (
    .clk(clk),
    .rst_n(rst_n),
    .res_check(res_check),
    .res_hold_step_reg(res_hold_step_reg),
    .res_head_ce(res_head_ce),
    .res_head_ue(res_head_ue),
    .margin_ce(margin_ce),
    .margin_ue(margin_ue),
    .score_low_ce(score_low_ce),
    .score_high_ce(score_high_ce),
    .score_low_index(score_low_index),
    .score_high_index(score_high_index),
    .res_hold_scores_reg(res_hold_scores_reg),
    .res_hold_score_check_reg(res_hold_score_check_reg),
    .fv_valid(fv_valid),
    .fv_index(fv_index),
    .fv_held_ce(fv_held_ce),
    .fv_held_ue(fv_held_ue),
    .fv_found_ce(fv_found_ce),
    .fv_found_ue(fv_found_ue),
    .res_found_ce(res_found_ce),
    .res_found_ue(res_found_ue),
    .skid_found_ce(skid_found_ce),
    .skid_found_ue(skid_found_ue)
);

bind crs_record_plan crs_record_plan_checker u_record_plan_checker (
    .clk(clk),
    .rst_n(rst_n),
    .plan_state_reg(plan_state_reg),
    .info_fix(info_fix),
    .start_ce(start_ce),
    .end_ce(end_ce),
    .length_mismatch(length_mismatch),
    .length_again_reg(length_again_reg),
    .info_found_ce(info_found_ce),
    .info_found_ue(info_found_ue)
);
