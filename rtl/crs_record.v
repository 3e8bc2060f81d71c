`include "crs_defs.vh"

module crs_record #(
    parameter GUARD_FRAMES = 4096,
    parameter GUARD_CYCLES = 8192,
    parameter GUARD_REARM  = 96
) (
    input clk,
    input rst_n,

    input [1:0] instance_id,

    // ring registers
    input        ctrl_ring_en,
    // verilator lint_off UNUSEDSIGNAL
    // whole register values, the alignment bits below the field are ignored
    input [31:0] desc_base,
    input [ 3:0] desc_count,
    input [15:0] desc_cons,
    input [31:0] pay_base,
    input [15:0] pay_pages,
    input [31:0] pay_cons,
    // verilator lint_on UNUSEDSIGNAL

    input scrub_en,
    input scrub_tick,

    // events
    input                      ev_start,
    input                      ev_slot,
    input  [2*`CRS_SLOT_W-1:0] slot_info,
    output                     desc_avail,
    output                     ring_busy,

    // progress guard and event clear
    input  [1:0] slot_held,
    input  [1:0] slot_capturing,
    input        slot_oldest,
    input        fe_frame_start,
    input        rd_valid,
    input        rd_first,
    input        rd_last,
    input        rd_slot,
    input        rd_ue,
    input        ctl_abort,
    output       event_clear,
    output [1:0] slot_reserved,
    output       guard_drop,
    output       guard_drop_slot,

    // payload stream
    input         pay_valid,
    input  [63:0] pay_data,
    input         pay_last,
    input         pay_ue,
    output        pay_hwm,

    // feature vector
    input        fv_valid,
    input [ 5:0] fv_index,
    input [15:0] fv_data,
    input        fv_slot,
    input        fv_last,
    input        fv_ue,

    // tree result
    input                                 res_valid,
    input                                 res_slot,
    input [                          3:0] res_class,
    input [             `CRS_SCORE_W-1:0] res_margin,
    input [`CRS_CLASSES*`CRS_SCORE_W-1:0] res_scores,
    input [                          7:0] res_flags,

    // status and counts
    output [ 1:0] slot_free,
    output [15:0] desc_prod,
    output [31:0] pay_prod,
    output        cnt_record,
    output        cnt_drop_desc_err,
    output        cnt_truncated,
    output        cnt_payload_err,
    output        axi_err_valid,
    output [31:0] axi_err_addr,
    output [ 2:0] axi_err_info,

    // error report
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output [ 2:0] err_ce_count,
    output [ 2:0] err_ue_count,
    output        err_lost,

    // tmr correction written back
    output tmr_fix,

    // axi4 write master
    output        m_axi_awvalid,
    input         m_axi_awready,
    output [31:0] m_axi_awaddr,
    output [ 7:0] m_axi_awlen,
    output [ 2:0] m_axi_awsize,
    output [ 1:0] m_axi_awburst,
    output [ 3:0] m_axi_awcache,
    output [ 2:0] m_axi_awprot,
    output        m_axi_wvalid,
    input         m_axi_wready,
    output [63:0] m_axi_wdata,
    output [ 7:0] m_axi_wstrb,
    output        m_axi_wlast,
    input         m_axi_bvalid,
    output        m_axi_bready,
    input  [ 1:0] m_axi_bresp
);

  localparam SLOT_W = `CRS_SLOT_W;
  localparam [1:0] KIND_PAY = 2'd0;
  localparam [1:0] KIND_DESC = 2'd1;
  localparam [1:0] KIND_DISCARD = 2'd2;
  localparam [4:0] MAX_BEATS = 5'd16;
  localparam [31:0] DESC_HALF_BYTES = 32'd128;
  localparam [4:0] FIX_BEATS = 5'd4;

  localparam [2:0] DESC_IDLE = 3'd0;
  localparam [2:0] DESC_SCAN = 3'd1;
  localparam [2:0] DESC_FIRST = 3'd2;
  localparam [2:0] DESC_SECOND = 3'd3;
  localparam [2:0] DESC_TAIL = 3'd4;
  localparam [2:0] DESC_FIX = 3'd5;
  localparam [2:0] DESC_WAIT = 3'd6;
  localparam GUARD_W = 14;
  localparam [GUARD_W-1:0] GUARD_FRAMES_LAST = GUARD_FRAMES - 1;
  localparam [GUARD_W-1:0] GUARD_CYCLES_LAST = GUARD_CYCLES - 1;
  localparam [GUARD_W-1:0] GUARD_REARM_LAST = GUARD_REARM - 1;

  // descriptor side of the event state, one bit per slot, voted values of u_flag_word
  wire [       1:0] res_done_reg;
  wire [       1:0] fv_done_reg;
  wire [       1:0] payload_err_reg;
  wire [       1:0] window_ue_reg;
  wire [       1:0] aborted_reg;
  wire [       4:0] fv_words_reg[0:1];
  reg  [       1:0] res_done_next;
  reg  [       1:0] fv_done_next;
  reg  [       1:0] payload_err_next;
  reg  [       1:0] window_ue_next;
  reg  [       1:0] aborted_next;
  reg  [       4:0] fv_words_next[0:1];

  // descriptor sequencer, voted values of u_desc_word
  wire [       2:0] desc_state_reg;
  wire [       1:0] desc_resp_count_reg;
  wire              desc_error_reg;
  wire              desc_flagged_reg;
  reg  [       2:0] desc_state_next;
  reg  [       1:0] desc_resp_count_next;
  reg               desc_error_next;
  reg               desc_flagged_next;

  // progress guard and clear, voted values of u_guard_word and u_clear_word
  wire [GUARD_W-1:0] guard_count;
  wire               guard_stage;
  wire               guard_fired;
  wire               guard_rearm;
  wire               guard_slot;
  wire [       1:0] readout_done;
  reg  [GUARD_W-1:0] guard_count_next;
  reg                guard_stage_next;
  reg                guard_fired_next;
  reg                guard_rearm_next;
  reg  [       1:0] readout_done_next;
  wire               guard_watch;
  wire               guard_restart;
  wire               guard_stage_now;
  wire               guard_hold;
  wire               guard_tick;
  wire [GUARD_W-1:0] guard_last;
  wire               guard_fire;
  wire               guard_reserved;
  wire               guard_other_reserved;
  wire               guard_clear;
  wire               guard_drop_request;
  wire               bus_wait;
  wire               clear_value;
  wire               clear_prev_value;
  wire               drop_value;
  wire               drop_slot_value;
  wire               drop_refused;
  wire               clear_next;
  wire               input_discard;
  wire               fv_in;
  wire               res_in;
  wire [       1:0] in_done;
  wire [       1:0] complete;
  wire [       1:0] res_holding;
  wire [       1:0] streaming;
  wire [       1:0] ev_abort;
  wire [       1:0] ev_cut;
  wire              span_ok;
  wire              span_hold;
  wire              ds_valid_out;
  wire              ds_ready_in;
  wire              res_missing;
  wire              feature_missing;
  wire [       4:0] feature_word;

  wire              fifo_init_busy;
  wire              fifo_full;
  wire              fifo_out_valid;
  wire [      63:0] fifo_out_data;
  wire              fifo_out_ue;
  wire              fifo_out_ready;
  wire [       1:0] fifo_err_valid;
  wire [       1:0] fifo_err_ue;
  wire [       1:0] fifo_drop_valid;
  wire [       1:0] fifo_drop_ue;
  wire [       9:0] fifo_err_addr;

  wire              buf_init_busy;
  wire              res_busy;
  wire              res_stored;
  wire              res_stored_slot;
  wire [       1:0] hold_ue;
  wire              info_valid;
  wire [      31:0] info_start;
  wire [      31:0] info_length;
  wire              info_found_ce;
  wire              info_found_ue;
  wire              info_ready;
  wire              send_start;
  wire              send_busy;
  wire              scan_done;
  wire              scan_ue;
  wire              stream_ue;
  wire              fix_start;
  wire              ds_valid;
  wire [      63:0] ds_data;
  wire [       4:0] ds_index;
  wire              ds_payload;
  wire [      63:0] span_word;
  wire [      63:0] ds_sent;
  wire              ds_ready;
  wire [       1:0] buf_err_valid;
  wire [       1:0] buf_err_ue;
  wire [       1:0] buf_drop_valid;
  wire [       1:0] buf_drop_ue;
  wire [       9:0] buf_err_addr;

  wire              req_valid;
  wire              req_ready;
  wire [       1:0] req_kind;
  wire [      31:0] req_addr;
  wire [       4:0] req_beats;
  wire              req_slot;
  wire              pay_ue_valid;
  wire              pay_ue_slot;
  wire              errq_fix;
  wire              w_check_ce;
  wire              w_check_ue;
  wire              w_check_desc;
  wire              w_check_slot;
  wire              b_valid;
  wire              b_desc;
  wire              b_slot;
  wire [       1:0] b_resp;
  wire [      31:0] b_addr;
  // verilator lint_off UNUSEDSIGNAL
  // the writer's idle flag is checked by the bound checker only
  wire              writer_idle;
  // verilator lint_on UNUSEDSIGNAL

  // payload path
  wire              push;
  wire              in_open;
  wire              in_slot;
  wire              plan_req;
  wire              plan_pay;
  wire [      31:0] plan_addr;
  wire [       4:0] plan_beats;
  wire              plan_slot;
  wire [       1:0] trunc;
  wire [       1:0] plan_done;
  wire [       1:0] bursts_idle;
  wire [       4:0] plan_fix;

  // control words in tmr
  wire [       1:0] reserved;
  wire              head;
  wire [      15:0] desc_prod_count;
  wire              reservation_write;
  wire [       2:0] reservation_next;
  wire              desc_prod_write;
  wire [      16:0] word_fix;

  wire              init_busy;
  wire [       1:0] reserved_count;
  wire              desc_room_voted;
  // verilator lint_off UNUSEDSIGNAL
  // only the sign and the bit below it are read
  wire [      17:0] desc_room_sum;
  // verilator lint_on UNUSEDSIGNAL
  wire              desc_wrap;
  wire              desc_room;
  wire [      16:0] desc_size;
  wire [      15:0] desc_mask;
  wire [       1:0] free_mask;
  wire              desc_finish;
  wire              desc_fix_needed;
  wire              desc_ok;
  reg  [      15:0] desc_entry_reg;
  reg               desc_entry_parity_reg;
  wire              desc_entry_bad_reg;
  wire [      15:0] desc_entry_next;
  wire              desc_entry_bad;
  reg  [      23:0] desc_base_reg;
  reg               desc_base_parity_reg;
  reg  [      31:0] desc_addr_reg;
  reg               desc_addr_parity_reg;
  wire [      31:0] desc_addr_next;
  wire              desc_check_bad;
  wire              desc_addr_bad;
  wire              plan_check_bad;
  wire              plan_run;
  wire              control_found;
  wire              control_bad;

  wire              desc_req;
  wire              desc_accept;
  wire              desc_ready;

  // verilator lint_off UNUSEDSIGNAL
  // the slot fields that a descriptor does not carry
  wire [SLOT_W-1:0] head_info;
  // verilator lint_on UNUSEDSIGNAL
  wire [       7:0] local_flags;
  wire              force_none;
  reg  [      63:0] ds_word;

  // verilator lint_off UNUSEDSIGNAL
  // the queue's backlog is checked by the bound checker only
  wire [       3:0] err_waiting;
  // verilator lint_on UNUSEDSIGNAL

  // checks of the registers with check bits that found an error, group 0 payload skid,
  // 1 descriptor skid, 2 feature word, 3 tree result, 4 payload start and length
  wire              pay_skid_ce;
  wire              pay_skid_ue;
  wire              desc_skid_ce;
  wire              desc_skid_ue;
  wire              w_pay_ce;
  wire              w_pay_ue;
  wire              w_desc_ce;
  wire              w_desc_ue;
  wire              fv_found_ce;
  wire              fv_found_ue;
  wire [       1:0] res_found_ce;
  wire [       1:0] res_found_ue;
  wire [       4:0] res_found_word;
  wire [       5:0] stage_ce;
  wire [       5:0] stage_ue;
  wire [       5:0] stage_found;
  wire [       5:0] stage_pick;
  reg  [       7:0] stage_addr;
  wire [       5:0] stage_found_reg;
  wire [       5:0] stage_ue_reg;
  wire [       7:0] stage_addr_reg;

  assign init_busy = fifo_init_busy | buf_init_busy;

  // descriptor reservation
  assign reserved_count = {1'b0, reserved[0]} + {1'b0, reserved[1]};
  assign desc_size = 17'd1 << desc_count;
  assign desc_mask = desc_size[15:0] - 16'd1;

  // The used count, the reservations and the ring size are summed at once and a wrapped producer
  // index is allowed for after the sum, so that the check does not wait for the used count.
  assign desc_room_sum = {2'b00, desc_prod_count} - {2'b00, desc_cons} + {16'd0, reserved_count} -
      {1'b0, desc_size};
  assign desc_wrap = desc_prod_count < desc_cons;
  assign desc_room = desc_wrap ? (desc_room_sum[17] && !desc_room_sum[16]) : desc_room_sum[17];

  // The room is registered, because the votes, the sum and the drop decision do not fit one
  // cycle. A room one cycle old misses only the reservation of a start in that cycle, and the
  // capture never starts in two consecutive cycles. Consumer moves only add room. It is a TMR
  // word written every cycle, because a flipped room could start an event without a descriptor.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_desc_room (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(desc_room),
      .value(desc_room_voted),
      .fix(word_fix[5])
  );

  assign desc_avail = ctrl_ring_en && !init_busy && desc_room_voted;
  assign ring_busy = |reserved;

  assign free_mask = desc_finish ? (2'b01 << head) : 2'b00;

  assign reservation_write = ev_start || desc_finish;
  assign reservation_next[1:0] = (reserved & ~free_mask) | (ev_start ? (2'b01 << ev_slot) : 2'b00);
  assign reservation_next[2] = (ev_start && ((reserved & ~free_mask) == 2'b00)) ? ev_slot :
      desc_finish ? ~head : head;

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_reservation (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(reservation_write),
      .wr_data(reservation_next),
      .value({head, reserved}),
      .fix(word_fix[0])
  );

  // payload input, burst planner and payload producer
  crs_record_plan u_plan (
      .clk(clk),
      .rst_n(rst_n),
      .pay_base(pay_base),
      .pay_pages(pay_pages),
      .pay_cons(pay_cons),
      .ev_start(ev_start),
      .ev_slot(ev_slot),
      .reserved(reserved),
      .head(head),
      .event_clear(input_discard),
      .ev_abort(ev_abort),
      .ev_cut(ev_cut),
      .pay_valid(pay_valid),
      .pay_last(pay_last),
      .fifo_full(fifo_full),
      .push(push),
      .in_open(in_open),
      .in_slot(in_slot),
      .desc_req(desc_req),
      .req_ready(req_ready),
      .plan_req(plan_req),
      .plan_pay(plan_pay),
      .plan_addr(plan_addr),
      .plan_beats(plan_beats),
      .plan_slot(plan_slot),
      .info_valid(info_valid),
      .info_start(info_start),
      .info_length(info_length),
      .info_found_ce(info_found_ce),
      .info_found_ue(info_found_ue),
      .info_ready(info_ready),
      .span_word(span_word),
      .span_ok(span_ok),
      .b_valid(b_valid),
      .b_desc(b_desc),
      .b_slot(b_slot),
      .trunc(trunc),
      .in_done(in_done),
      .plan_done(plan_done),
      .bursts_idle(bursts_idle),
      .cnt_truncated(cnt_truncated),
      .pay_prod(pay_prod),
      .word_fix(plan_fix),
      .check_bad(plan_check_bad),
      .plan_run(plan_run)
  );

  assign word_fix[1] = plan_fix[0];
  assign word_fix[2] = plan_fix[1];
  assign word_fix[3] = plan_fix[2];
  assign word_fix[6] = plan_fix[3];
  assign word_fix[9] = plan_fix[4];

  // Progress guard on the oldest held slot. Until its readout has ended, frame starts are counted
  // from its window close, and after that cycles in which the interconnect holds nothing back, so
  // that neither a slow ADC nor a stalled interconnect can make it fire. The count holds while the
  // slot's descriptor is on its way, and the guard fires once per event.
  assign guard_watch = slot_held[slot_oldest] && !slot_capturing[slot_oldest];
  assign guard_restart = !guard_watch || (guard_slot != slot_oldest) ||
      (drop_refused && drop_slot_value == slot_oldest);
  assign guard_stage_now = reserved[slot_oldest] && readout_done[slot_oldest];
  assign guard_hold = streaming[slot_oldest];
  assign bus_wait = (m_axi_awvalid && !m_axi_awready) || (m_axi_wvalid && !m_axi_wready) ||
      m_axi_bready;
  assign guard_tick = guard_rearm ? 1'b1 : guard_stage_now ? !bus_wait : fe_frame_start;
  assign guard_last = guard_rearm ? GUARD_REARM_LAST :
      guard_stage_now ? GUARD_CYCLES_LAST : GUARD_FRAMES_LAST;
  assign guard_fire = !guard_restart && (guard_stage == guard_stage_now) && !guard_fired &&
      !guard_hold && guard_tick && (guard_count == guard_last) && !free_mask[slot_oldest];

  // A slot without a reservation is dropped at once when the other slot holds one, because the
  // order is broken already. Otherwise the clear frees the units and a short count gives the
  // readout its chance to start the slot before it is dropped.
  assign guard_reserved = reserved[slot_oldest] || (ev_start && ev_slot == slot_oldest);
  assign guard_other_reserved = reserved[~slot_oldest];
  assign guard_clear = guard_fire && (guard_reserved || (!guard_other_reserved && !guard_rearm));
  assign guard_drop_request = guard_fire && !guard_reserved &&
      (guard_other_reserved || guard_rearm);

  always @(*) begin : guard_next
    integer slot;
    guard_count_next = guard_count;
    guard_stage_next = guard_stage_now;
    guard_fired_next = guard_fired;
    guard_rearm_next = guard_rearm;
    if (guard_restart) begin
      guard_count_next = {GUARD_W{1'b0}};
      guard_fired_next = 1'b0;
      guard_rearm_next = 1'b0;
    end else if (guard_stage != guard_stage_now) begin
      guard_count_next = {GUARD_W{1'b0}};
      guard_rearm_next = 1'b0;
    end else if (guard_rearm && guard_reserved) begin
      guard_count_next = {GUARD_W{1'b0}};
      guard_rearm_next = 1'b0;
    end else if (guard_fire && !guard_reserved && !guard_other_reserved && !guard_rearm) begin
      guard_count_next = {GUARD_W{1'b0}};
      guard_rearm_next = 1'b1;
    end else if (guard_fire) begin
      guard_count_next = {GUARD_W{1'b0}};
      guard_fired_next = 1'b1;
      guard_rearm_next = 1'b0;
    end else if (guard_tick && !guard_hold && !guard_fired && guard_count != guard_last) begin
      guard_count_next = guard_count + 1'b1;
    end

    readout_done_next = readout_done;
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (ev_start && ev_slot == slot[0]) readout_done_next[slot] = 1'b0;
      if ((rd_last && rd_slot == slot[0]) || ev_abort[slot]) readout_done_next[slot] = 1'b1;
    end
  end

  crs_tmr_word #(
      .WIDTH(GUARD_W + 6),
      .RESET({(GUARD_W + 6) {1'b0}})
  ) u_guard_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        guard_count_next,
        guard_stage_next,
        guard_fired_next,
        guard_rearm_next,
        slot_oldest,
        readout_done_next
      }),
      .value({guard_count, guard_stage, guard_fired, guard_rearm, guard_slot, readout_done}),
      .fix(word_fix[10])
  );

  // Every failed check is reported, but only a planner check during a plan ends events, and only
  // when the planned event is not complete or ended. A failed descriptor address check holds the
  // request, and the clear would leave that event alone, so it ends nothing.
  assign control_found = plan_check_bad || desc_check_bad;
  assign control_bad = plan_check_bad && plan_run && !complete[plan_slot] &&
      !aborted_reg[plan_slot];

  // One register drives the clear to every unit, and its copy a cycle later discards what the
  // cleared units still send. The capture refuses a drop for a slot whose readout starts.
  assign clear_next = guard_clear || ctl_abort || control_bad;

  crs_tmr_word #(
      .WIDTH(4),
      .RESET(4'd0)
  ) u_clear_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({clear_next, clear_value, guard_drop_request, slot_oldest}),
      .value({clear_value, clear_prev_value, drop_value, drop_slot_value}),
      .fix(word_fix[11])
  );

  assign event_clear = clear_value;
  assign input_discard = clear_value || clear_prev_value;
  assign drop_refused = drop_value &&
      (drop_slot_value ? reservation_next[1] : reservation_next[0]);
  assign guard_drop = drop_value && !(drop_slot_value ? reserved[1] : reserved[0]);
  assign guard_drop_slot = drop_slot_value;
  assign slot_reserved = reserved;

  // Cleared units may still send in the clear cycle and the next, and that is dropped. An event
  // whose payload, vector and result are all in is complete and is written as it is.
  assign fv_in = fv_valid && !input_discard;
  assign res_in = res_valid && !input_discard;
  assign res_holding = res_busy ? (2'b01 << res_stored_slot) : 2'b00;
  assign complete = in_done & fv_done_reg & (res_done_reg | res_holding);

  // every reserved event ends at the clear but the one whose descriptor is already on its way
  assign streaming = ((desc_state_reg != DESC_IDLE) || send_start) ? (2'b01 << head) : 2'b00;
  // a readout ended at its first sample sends no window, so its payload is cut whole
  assign ev_cut = {2{rd_valid && rd_first && rd_last && rd_ue}} & {rd_slot, ~rd_slot};

  assign ev_abort = event_clear ?
      (reservation_next[1:0] & ~streaming & ~complete & ~aborted_reg) : 2'b00;

  // per-slot flags
  always @(*) begin : slot_flags
    integer slot;
    res_done_next    = res_done_reg;
    fv_done_next     = fv_done_reg;
    payload_err_next = payload_err_reg;
    window_ue_next   = window_ue_reg;
    aborted_next     = aborted_reg;
    fv_words_next[0] = fv_words_reg[0];
    fv_words_next[1] = fv_words_reg[1];
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (ev_start && ev_slot == slot[0]) begin
        res_done_next[slot]    = 1'b0;
        fv_done_next[slot]     = 1'b0;
        payload_err_next[slot] = 1'b0;
        window_ue_next[slot]   = 1'b0;
        aborted_next[slot]     = 1'b0;
        fv_words_next[slot]    = 5'd0;
      end else begin
        if (fv_in && fv_last && fv_slot == slot[0]) fv_done_next[slot] = 1'b1;
        if (fv_in && fv_index[1:0] == 2'd3 && fv_slot == slot[0])
          fv_words_next[slot] = fv_words_reg[slot] + 5'd1;
        if (res_stored && res_stored_slot == slot[0]) res_done_next[slot] = 1'b1;
        if (b_valid && !b_desc && b_slot == slot[0] && b_resp != 2'b00)
          payload_err_next[slot] = 1'b1;
        if ((pay_valid && pay_ue && in_open && in_slot == slot[0]) ||
            (fv_in && fv_ue && fv_slot == slot[0]) ||
            (pay_ue_valid && pay_ue_slot == slot[0]) ||
            (w_check_ue && !w_check_desc && w_check_slot == slot[0]) ||
            hold_ue[slot] ||
            (info_found_ue && plan_slot == slot[0]) ||
            ((scan_done && scan_ue) || stream_ue) && head == slot[0])
          window_ue_next[slot] = 1'b1;
      end

      if (ev_abort[slot]) window_ue_next[slot] = 1'b1;
      if (ev_abort[slot]) aborted_next[slot] = 1'b1;
    end
  end

  // The flags sequence the slot's record, and the ended flag and the arrival of the result and of
  // each feature word decide what an ended record carries, so they are voted every cycle.
  crs_tmr_word #(
      .WIDTH(20),
      .RESET(20'd0)
  ) u_flag_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        aborted_next,
        res_done_next,
        fv_done_next,
        payload_err_next,
        window_ue_next,
        fv_words_next[1],
        fv_words_next[0]
      }),
      .value({
        aborted_reg,
        res_done_reg,
        fv_done_reg,
        payload_err_reg,
        window_ue_reg,
        fv_words_reg[1],
        fv_words_reg[0]
      }),
      .fix(word_fix[14])
  );

  // descriptor sequencer, one descriptor at a time because its index depends on the outcome
  assign desc_ready = reserved[head] && (res_done_reg[head] || aborted_reg[head]) &&
      (fv_done_reg[head] || aborted_reg[head]) && !res_holding[head] && plan_done[head] &&
      bursts_idle[head] && !send_busy;

  assign send_start = (desc_state_reg == DESC_IDLE) && desc_ready;
  assign desc_req = (desc_state_reg == DESC_FIRST) || (desc_state_reg == DESC_SECOND) ||
      (desc_state_reg == DESC_FIX);
  assign desc_accept = desc_req && !desc_addr_bad && req_ready;

  // The descriptor address is formed in two stages, the ring entry from the voted DESC_PROD and
  // the registered DESC_BASE, then the address, because the vote, the sum and the parity do not
  // fit one cycle. Each stage is registered with parity. DESC_PROD, DESC_BASE and DESC_COUNT
  // cannot change between the start of the check pass and the last descriptor burst, so a flip
  // lasts one cycle in its stage. A flipped entry or base reaches the address a cycle later with
  // fresh parity, so a failed first-stage check holds the descriptor request in its cycle and the
  // next, and is reported once.
  assign desc_entry_next = desc_prod_count & desc_mask;
  assign desc_entry_bad = ^{desc_entry_reg, desc_entry_parity_reg} |
      ^{desc_base_reg, desc_base_parity_reg};
  assign desc_addr_next = {desc_base_reg, 8'd0} + {8'd0, desc_entry_reg, 8'd0};
  assign desc_check_bad = desc_entry_bad || ^{desc_addr_reg, desc_addr_parity_reg};
  assign desc_addr_bad = desc_check_bad || desc_entry_bad_reg;

  always @(posedge clk) begin
    desc_entry_reg        <= desc_entry_next;
    desc_entry_parity_reg <= ^desc_entry_next;
    desc_base_reg         <= desc_base[31:8];
    desc_base_parity_reg  <= ^desc_base[31:8];
    desc_addr_reg         <= desc_addr_next;
    desc_addr_parity_reg  <= ^desc_addr_next;
  end

  // A flip of the kept entry check would hold a sound descriptor request for a cycle.
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_entry_check (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(desc_entry_bad),
      .value(desc_entry_bad_reg),
      .fix(word_fix[15])
  );

  // A word that turns uncorrectable after the check pass is only seen while the descriptor
  // streams, when words 0 and 3 may have left without the flag. They are then written again
  // by a short burst before the producer index moves.
  assign desc_fix_needed = window_ue_reg[head] && !desc_flagged_reg;
  assign fix_start = (desc_state_reg == DESC_TAIL) && !send_busy && desc_fix_needed;

  // the last response can only come after every word has streamed, so the count it needs is
  // settled by then
  assign desc_finish = (desc_state_reg != DESC_IDLE) && b_valid && b_desc &&
      (desc_resp_count_reg == (desc_fix_needed ? 2'd2 : 2'd1));
  assign desc_ok = !desc_error_reg && (b_resp == 2'b00);
  assign desc_prod_write = desc_finish && desc_ok;

  crs_tmr_word #(
      .WIDTH(16),
      .RESET(16'd0)
  ) u_desc_prod (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(desc_prod_write),
      .wr_data(desc_prod_count + 16'd1),
      .value(desc_prod_count),
      .fix(word_fix[4])
  );

  always @(*) begin
    desc_state_next      = desc_state_reg;
    desc_resp_count_next = desc_resp_count_reg;
    desc_error_next      = desc_error_reg;
    desc_flagged_next    = desc_flagged_reg;
    case (desc_state_reg)
      DESC_IDLE: begin
        if (send_start) begin
          desc_state_next      = DESC_SCAN;
          desc_resp_count_next = 2'd0;
          desc_error_next      = 1'b0;
        end
      end
      DESC_SCAN: begin
        if (scan_done) begin
          desc_state_next   = DESC_FIRST;
          desc_flagged_next = window_ue_reg[head] || scan_ue;
        end
      end
      DESC_FIRST: begin
        if (desc_accept) desc_state_next = DESC_SECOND;
      end
      DESC_SECOND: begin
        if (desc_accept) desc_state_next = DESC_TAIL;
      end
      DESC_TAIL: begin
        if (!send_busy) desc_state_next = desc_fix_needed ? DESC_FIX : DESC_WAIT;
      end
      DESC_FIX: begin
        if (desc_accept) desc_state_next = DESC_WAIT;
      end
      DESC_WAIT: ;
      default:   desc_state_next = DESC_IDLE;
    endcase

    if (desc_finish) desc_state_next = DESC_IDLE;

    // the first response can arrive before the second address is taken
    if (b_valid && b_desc && desc_state_reg != DESC_IDLE) begin
      desc_resp_count_next = desc_resp_count_reg + 2'd1;
      desc_error_next      = desc_error_reg | (b_resp != 2'b00);
    end
  end

  // a lost step could drop the descriptor or hold the writer, so the sequencer is voted
  crs_tmr_word #(
      .WIDTH(7),
      .RESET({DESC_IDLE, 4'd0})
  ) u_desc_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({desc_state_next, desc_resp_count_next, desc_error_next, desc_flagged_next}),
      .value({desc_state_reg, desc_resp_count_reg, desc_error_reg, desc_flagged_reg}),
      .fix(word_fix[12])
  );

  assign cnt_record = desc_finish && desc_ok;
  assign cnt_drop_desc_err = desc_finish && !desc_ok;
  assign slot_free = free_mask;
  assign desc_prod = desc_prod_count;
  assign tmr_fix = |word_fix | errq_fix;

  // burst requests, the descriptor goes first
  assign req_valid = desc_req ? !desc_addr_bad : plan_req;
  assign req_kind = desc_req ? KIND_DESC : plan_pay ? KIND_PAY : KIND_DISCARD;
  assign req_addr = desc_req ?
      ((desc_state_reg == DESC_SECOND) ? {desc_addr_reg[31:8], DESC_HALF_BYTES[7:0]} : desc_addr_reg) :
      plan_addr;
  assign req_beats = desc_req ? ((desc_state_reg == DESC_FIX) ? FIX_BEATS : MAX_BEATS) : plan_beats;
  assign req_slot = desc_req ? head : plan_slot;

  // payload and responses
  assign cnt_payload_err = b_valid && !b_desc && (b_resp != 2'b00);
  assign axi_err_valid = b_valid && (b_resp != 2'b00);
  assign axi_err_addr = b_addr;
  assign axi_err_info = {b_desc, b_resp};

  // descriptor words
  assign head_info = slot_info[SLOT_W*head+:SLOT_W];
  assign force_none = window_ue_reg[head];
  assign local_flags = {4'd0, force_none, window_ue_reg[head], payload_err_reg[head], trunc[head]};

  // an ended event's fields that never arrived are written as 0, not as an older event's words
  assign res_missing = aborted_reg[head] && !res_done_reg[head];
  assign feature_word = ds_index - 5'd10;
  assign feature_missing = aborted_reg[head] && (feature_word >= fv_words_reg[head]);

  always @(*) begin
    case (ds_index)
      5'd0:
      ds_word = {
        head_info[`CRS_SLOT_EVENT_MSB:`CRS_SLOT_EVENT_LSB],
        head_info[`CRS_SLOT_FLAGS_MSB:`CRS_SLOT_FLAGS_LSB] |
            {1'b0, aborted_reg[head], 6'd0},
        {res_missing ? 6'd0 : ds_data[23:18], 2'b00} | local_flags,
        6'd0,
        instance_id,
        `CRS_DESC_MAGIC
      };
      5'd1:
      ds_word = {
        8'd0,
        head_info[`CRS_SLOT_GEN_MSB:`CRS_SLOT_GEN_LSB],
        head_info[`CRS_SLOT_TIME_MSB:`CRS_SLOT_TIME_LSB]
      };
      5'd2:
      ds_word = {
        head_info[`CRS_SLOT_BANK_ID_MSB:`CRS_SLOT_BANK_ID_LSB],
        15'd0,
        head_info[`CRS_SLOT_BANK],
        5'd0,
        head_info[`CRS_SLOT_P_MSB:`CRS_SLOT_P_LSB],
        4'd0,
        head_info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB]
      };
      5'd3:
      ds_word = {
        16'd0,
        res_missing ? 24'd0 : ds_data[47:24],
        4'd0,
        force_none ? `CRS_CLASS_NONE : ds_data[19:16],
        head_info[`CRS_SLOT_HIT_MSB:`CRS_SLOT_HIT_LSB]
      };
      5'd5: ds_word = {48'd0, head_info[`CRS_SLOT_W_MSB:`CRS_SLOT_W_LSB], 4'd0};
      5'd4: ds_word = ds_data;
      5'd6, 5'd7, 5'd8, 5'd9: ds_word = res_missing ? 64'd0 : ds_data;
      5'd10, 5'd11, 5'd12, 5'd13, 5'd14, 5'd15, 5'd16, 5'd17,
      5'd18, 5'd19, 5'd20, 5'd21, 5'd22, 5'd23, 5'd24, 5'd25:
      ds_word = feature_missing ? 64'd0 : ds_data;
      default: ds_word = 64'd0;
    endcase
  end

  // Word 4 takes the payload start and length from the planner's TMR words, because the stored
  // word may hold an upset. Its SECDED check still counts and reports as for any word. Taking
  // them for every record keeps the skid entry's decoder off the W data path.
  assign ds_sent = ds_payload ? span_word : ds_word;

  // Word 4 waits while the span stages fail their check, which clears within two cycles. It waits
  // whether or not the span is taken, so that the skid entry's decoder stays off the valid path.
  assign span_hold = ds_payload && !span_ok;
  assign ds_valid_out = ds_valid && !span_hold;
  assign ds_ready_in = ds_ready && !span_hold;

  // The W data register's check shares the skid entries' places, payload words the payload
  // skid's and descriptor words the descriptor skid's, so the error count keeps its width.
  assign w_pay_ce = w_check_ce && !w_check_desc;
  assign w_pay_ue = w_check_ue && !w_check_desc;
  assign w_desc_ce = w_check_ce && w_check_desc;
  assign w_desc_ue = w_check_ue && w_check_desc;
  assign stage_ce = {
    info_found_ce, res_found_ce, fv_found_ce, desc_skid_ce | w_desc_ce, pay_skid_ce | w_pay_ce
  };
  assign stage_ue = {
    info_found_ue, res_found_ue, fv_found_ue, desc_skid_ue | w_desc_ue, pay_skid_ue | w_pay_ue
  };
  assign stage_found = stage_ce | stage_ue;

  // checks in one cycle log the uncorrectable one with the lowest address, or else the corrected
  // one with the lowest address, and the groups are in address order
  assign stage_pick = (stage_ue != 6'd0) ? stage_ue : stage_ce;

  always @(*) begin
    casez (stage_pick)
      6'b?????1: stage_addr = (pay_skid_ce | pay_skid_ue) ? {3'd0, 5'd0} : {3'd5, 5'd0};
      6'b????10: stage_addr = (desc_skid_ce | desc_skid_ue) ? {3'd1, ds_index} : {3'd5, 5'd1};
      6'b???100: stage_addr = {3'd2, 5'd10 + {1'b0, fv_index[5:2]}};
      6'b??1000, 6'b?10000: stage_addr = {3'd3, res_found_word};
      default: stage_addr = {3'd4, 5'd4};
    endcase
  end

  // register check reports, voted so that a flip adds, loses or moves no report or count
  crs_tmr_word #(
      .WIDTH(20),
      .RESET(20'd0)
  ) u_stage_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({stage_found, stage_ue, stage_addr}),
      .value({stage_found_reg, stage_ue_reg, stage_addr_reg}),
      .fix(word_fix[16])
  );

  // error reports, served in memory order
  crs_record_errq u_errq (
      .clk(clk),
      .rst_n(rst_n),
      .new_valid({buf_err_valid, fifo_err_valid}),
      .new_ue({buf_err_ue, fifo_err_ue}),
      .drop_valid({buf_drop_valid, fifo_drop_valid}),
      .drop_ue({buf_drop_ue, fifo_drop_ue}),
      .new_addr({buf_err_addr, fifo_err_addr}),
      .stage_found(stage_found_reg),
      .stage_ue(stage_ue_reg),
      .stage_addr(stage_addr_reg),
      .guard_found(guard_fire),
      .guard_slot(slot_oldest),
      .control_found(control_found),
      .waiting(err_waiting),
      .err_valid(err_valid),
      .err_ue(err_ue),
      .err_mem(err_mem),
      .err_addr(err_addr),
      .err_ce_count(err_ce_count),
      .err_ue_count(err_ue_count),
      .err_lost(err_lost),
      .tmr_fix(errq_fix)
  );

  crs_pay_fifo u_pay_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .init_busy(fifo_init_busy),
      .push_valid(push),
      .push_data(pay_data),
      .full(fifo_full),
      .hwm(pay_hwm),
      .out_valid(fifo_out_valid),
      .out_data(fifo_out_data),
      .out_ue(fifo_out_ue),
      .out_ready(fifo_out_ready),
      .skid_found_ce(pay_skid_ce),
      .skid_found_ue(pay_skid_ue),
      .err_valid(fifo_err_valid),
      .err_ue(fifo_err_ue),
      .err_addr(fifo_err_addr),
      .err_drop(fifo_drop_valid),
      .err_drop_ue(fifo_drop_ue),
      .tmr_fix(word_fix[7])
  );

  crs_desc_buf u_desc_buf (
      .clk(clk),
      .rst_n(rst_n),
      .scrub_en(scrub_en),
      .scrub_tick(scrub_tick),
      .init_busy(buf_init_busy),
      .fv_valid(fv_in),
      .fv_index(fv_index),
      .fv_data(fv_data),
      .fv_slot(fv_slot),
      .res_valid(res_in),
      .res_slot(res_slot),
      .res_class(res_class),
      .res_margin(res_margin),
      .res_scores(res_scores),
      .res_flags(res_flags),
      .res_busy(res_busy),
      .res_stored(res_stored),
      .res_stored_slot(res_stored_slot),
      .hold_ue(hold_ue),
      .fv_found_ce(fv_found_ce),
      .fv_found_ue(fv_found_ue),
      .res_found_ce(res_found_ce),
      .res_found_ue(res_found_ue),
      .res_found_word(res_found_word),
      .skid_found_ce(desc_skid_ce),
      .skid_found_ue(desc_skid_ue),
      .info_valid(info_valid),
      .info_slot(plan_slot),
      .info_start(info_start),
      .info_length(info_length),
      .info_ready(info_ready),
      .send_start(send_start),
      .send_slot(head),
      .fix_start(fix_start),
      .scan_done(scan_done),
      .scan_ue(scan_ue),
      .stream_ue(stream_ue),
      .ds_valid(ds_valid),
      .ds_data(ds_data),
      .ds_index(ds_index),
      .ds_payload(ds_payload),
      .ds_ready(ds_ready_in),
      .send_busy(send_busy),
      .err_valid(buf_err_valid),
      .err_ue(buf_err_ue),
      .err_addr(buf_err_addr),
      .err_drop(buf_drop_valid),
      .err_drop_ue(buf_drop_ue),
      .tmr_fix(word_fix[8])
  );

  crs_axi_writer u_axi_writer (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_ready(req_ready),
      .req_kind(req_kind),
      .req_addr(req_addr),
      .req_beats(req_beats),
      .req_slot(req_slot),
      .pay_valid(fifo_out_valid),
      .pay_data(fifo_out_data),
      .pay_ue(fifo_out_ue),
      .pay_ready(fifo_out_ready),
      .pay_ue_valid(pay_ue_valid),
      .pay_ue_slot(pay_ue_slot),
      .w_check_ce(w_check_ce),
      .w_check_ue(w_check_ue),
      .w_check_desc(w_check_desc),
      .w_check_slot(w_check_slot),
      .ds_valid(ds_valid_out),
      .ds_data(ds_sent),
      .ds_ready(ds_ready),
      .b_valid(b_valid),
      .b_desc(b_desc),
      .b_slot(b_slot),
      .b_resp(b_resp),
      .b_addr(b_addr),
      .idle(writer_idle),
      .tmr_fix(word_fix[13]),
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
