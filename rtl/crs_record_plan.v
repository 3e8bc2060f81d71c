module crs_record_plan (
    input clk,
    input rst_n,

    // ring registers
    // verilator lint_off UNUSEDSIGNAL
    // whole register values, the alignment bits below the field are ignored
    input [31:0] pay_base,
    input [15:0] pay_pages,
    input [31:0] pay_cons,
    // verilator lint_on UNUSEDSIGNAL

    // events
    input       ev_start,
    input       ev_slot,
    input [1:0] reserved,
    input       head,

    // event clear, and the slots whose events it ends
    input       event_clear,
    input [1:0] ev_abort,

    // events whose readout ended at its first sample, whose payload words are dropped
    input [1:0] ev_cut,

    // payload stream into the fifo
    input  pay_valid,
    input  pay_last,
    input  fifo_full,
    output push,
    output in_open,
    output in_slot,

    // burst requests, the descriptor sequencer goes first
    input         desc_req,
    input         req_ready,
    output        plan_req,
    output        plan_pay,
    output [31:0] plan_addr,
    output [ 4:0] plan_beats,
    output        plan_slot,

    // payload start and length of the planned event
    output        info_valid,
    output [31:0] info_start,
    output [31:0] info_length,
    output        info_found_ce,
    output        info_found_ue,
    input         info_ready,

    // exact start and length of the head slot's payload, span_ok when its check bits agree
    output [63:0] span_word,
    output        span_ok,

    // payload responses
    input b_valid,
    input b_desc,
    input b_slot,

    // per-slot state
    output [ 1:0] trunc,
    output [ 1:0] in_done,
    output [ 1:0] plan_done,
    output [ 1:0] bursts_idle,
    output        cnt_truncated,
    output [31:0] pay_prod,
    output [ 4:0] word_fix,
    output        check_bad,
    output        plan_run
);

  localparam PTR_W = 7;
  localparam [4:0] MAX_BEATS = 5'd16;
  localparam [4:0] OFFSET_STEPS = 5'd21;

  localparam [2:0] PLAN_IDLE = 3'd0;
  localparam [2:0] PLAN_RUN = 3'd1;
  localparam [2:0] PLAN_INFO = 3'd2;
  localparam [2:0] PLAN_LENGTH = 3'd3;
  localparam [2:0] PLAN_ENCODE = 3'd4;

  // per-slot flags, voted values of u_slot_word
  wire [      1:0] in_done_reg;
  wire [      1:0] in_trunc_reg;
  wire [      1:0] trunc_reg;
  wire [      1:0] plan_done_reg;
  wire [      2:0] bursts_reg          [0:1];
  reg  [      1:0] in_done_next;
  reg  [      1:0] in_trunc_next;
  reg  [      1:0] trunc_next;
  reg  [      1:0] plan_done_next;
  reg  [      2:0] bursts_next         [0:1];

  // payload input and burst planner, voted values of u_plan_word
  wire [PTR_W-1:0] push_ptr_reg;
  wire [PTR_W-1:0] end_ptr_reg         [0:1];
  wire             end_head_reg;
  wire             end_tail_reg;
  wire [      2:0] plan_state_reg;
  wire             plan_slot_reg;
  wire [PTR_W-1:0] plan_ptr_reg;
  reg  [PTR_W-1:0] push_ptr_next;
  reg  [PTR_W-1:0] end_ptr_next        [0:1];
  reg              end_head_next;
  reg              end_tail_next;
  reg  [      2:0] plan_state_next;
  reg              plan_slot_next;
  reg  [PTR_W-1:0] plan_ptr_next;

  // the burst decision of the previous cycle, voted values of u_burst_word
  wire             burst_pay_reg;
  wire             burst_discard_reg;
  wire             burst_fail_reg;
  wire             burst_page_end_reg;
  wire [      4:0] burst_beats_reg;
  wire [      1:0] finish_reg;
  wire             decide_pay;
  wire             decide_discard;
  wire             decide_fail;
  wire [      1:0] decide_finish;

  reg              settle_reg;
  reg  [      4:0] burst_cap_reg;
  reg              page_fill_reg;
  reg  [     31:0] plan_addr_reg;
  reg  [     15:0] page_next_reg;
  reg              last_page_reg;
  reg  [     23:0] prod_high_next_reg;
  reg              room_settle_reg;
  reg  [     16:0] used_low_reg;
  reg  [     15:0] used_high_reg;
  reg  [     28:0] cons_used_reg;
  reg  [     32:0] room_left_reg;
  reg  [     28:0] cons_room_reg;

  // parity of the page and room registers, formed from their next values
  reg  [      3:0] decide_parity_reg;
  reg  [      2:0] burst_parity_reg;
  wire [      3:0] decide_parity_next;
  wire [      2:0] burst_parity_next;
  wire             decide_bad;
  wire             burst_bad;
  wire             settle_value;
  wire [      4:0] burst_cap_value;
  wire             page_fill_value;
  wire [     31:0] plan_addr_value;
  wire [     15:0] page_next_value;
  wire             last_page_value;
  wire [     23:0] prod_high_value;

  // payload start, end and length, check bits in that order
  reg  [     31:0] info_start_reg;
  reg  [     31:0] info_end_reg;
  reg  [     31:0] info_length_reg;
  reg  [     20:0] info_check_reg;
  wire             info_fixed_reg;
  wire             info_end_ue_reg;
  wire             length_again_reg;
  reg              info_fixed_next;
  reg              info_end_ue_next;
  reg              length_again_next;

  // payload span of the head slot, with a parity bit each
  reg  [     63:0] span_pick_reg;
  reg  [     63:0] span_word_reg;
  reg              span_pick_parity_reg;
  reg              span_word_parity_reg;
  wire             span_pick_ok_reg;
  wire             span_fix_reg;
  wire [     63:0] span_pick_next;
  wire [     63:0] span_word_next;
  wire             span_pick_bad;
  wire             span_word_bad;

  // ring offset after a size change, voted values of u_offset_word
  wire             offset_valid_reg;
  wire             offset_busy_reg;
  wire [     15:0] offset_pages_reg;
  wire [      4:0] offset_step_reg;
  reg  [     19:0] offset_quotient_reg;
  reg  [     15:0] offset_rem_reg;
  reg  [     15:0] offset_divisor_reg;
  reg              offset_parity_reg;
  wire             offset_fix_reg;
  wire             offset_bad;
  reg              offset_valid_next;
  reg              offset_busy_next;
  reg  [     15:0] offset_pages_next;
  reg  [      4:0] offset_step_next;
  reg  [     19:0] offset_quotient_next;
  reg  [     15:0] offset_rem_next;
  wire [      4:0] control_fix;

  // control words in tmr
  wire [     31:0] pay_prod_count;
  wire [     27:0] pay_offset;
  wire [     31:0] plan_start;
  wire             pay_offset_write;
  wire [     27:0] pay_offset_next;
  wire             plan_open;
  wire [     31:0] span_start          [0:1];
  wire [     31:0] span_end            [0:1];
  wire [      3:0] span_fix;

  wire             overflow;
  wire             in_blocked;
  wire             plan_next_slot;
  wire             plan_end_known;
  wire [PTR_W-1:0] plan_limit_ptr;
  wire [PTR_W-1:0] plan_avail;
  wire [      9:0] page_words;
  wire [      4:0] burst_cap;
  wire             full_burst;
  wire             tail_burst;
  wire [      4:0] burst_beats;
  wire             burst_due;
  wire [      4:0] discard_beats;
  wire             discard_due;
  wire             plan_finish;
  wire             plan_ended;
  wire [     16:0] used_low;
  wire [     15:0] used_high;
  wire [     31:0] pay_used;
  wire [     32:0] room_left;
  wire             cons_moved;
  wire [     27:0] ring_bytes;
  wire             room_ok;
  wire             room_fail;
  wire             plan_accept;
  wire             plan_burst;
  wire [      7:0] burst_bytes;
  wire [      7:0] plan_bytes;
  wire [     11:0] offset_low;
  wire [     27:0] offset_burst;
  wire [     16:0] offset_shift;
  wire [     31:0] length_next;
  wire [     95:0] length_copies;
  wire [     31:0] length_voted;
  wire             length_mismatch;
  wire [     31:0] start_fixed;
  wire [     31:0] end_fixed;
  wire [     31:0] length_fixed;
  wire             start_ce;
  wire             start_ue;
  wire             end_ce;
  wire             end_ue;
  wire             length_ce;
  wire             length_ue;
  wire             info_check_ce;
  wire             info_check_ue;
  wire             info_fix;
  // verilator lint_off UNUSEDSIGNAL
  // the encoders pass the data through, only their check bits are kept
  wire [     38:0] start_code;
  wire [     38:0] end_code;
  wire [     38:0] length_code;
  wire [     20:0] info_syndrome;
  // verilator lint_on UNUSEDSIGNAL
  wire [      8:0] prod_low_sum;
  wire [     23:0] prod_high;
  wire [     31:0] pay_prod_next;

  genvar copy;
  genvar slot_index;

  // payload input, words of a truncated event go no further
  assign in_slot = in_done_reg[head] ? ~head : head;
  assign in_open = reserved[in_slot] && !in_done_reg[in_slot] && !event_clear;
  assign in_blocked = in_trunc_reg[in_slot] || trunc_reg[in_slot];
  assign push = pay_valid && in_open && !in_blocked && !fifo_full;
  assign overflow = pay_valid && in_open && !in_blocked && fifo_full;

  // The clear closes the input of every ended event at the present write position, which no push
  // moves in that cycle. Ended events follow each other in input order, so when two close at once
  // both end entries take the same pointer.
  always @(*) begin : input_next
    integer slot;
    reg [1:0] closing;
    push_ptr_next  = push_ptr_reg + {6'd0, push};
    end_ptr_next[0] = end_ptr_reg[0];
    end_ptr_next[1] = end_ptr_reg[1];
    end_tail_next  = end_tail_reg;
    if (pay_valid && pay_last && in_open) begin
      end_ptr_next[end_tail_reg] = push_ptr_reg + {6'd0, push};
      end_tail_next = ~end_tail_reg;
    end
    for (slot = 0; slot < 2; slot = slot + 1)
      closing[slot] = ev_abort[slot] && (!in_done_reg[slot] || (ev_start && ev_slot == slot[0]));
    if (closing == 2'b11) begin
      end_ptr_next[0] = push_ptr_reg;
      end_ptr_next[1] = push_ptr_reg;
    end else if (closing != 2'b00) begin
      end_ptr_next[end_tail_reg] = push_ptr_reg;
      end_tail_next = ~end_tail_reg;
    end
  end

  // burst planner
  assign plan_next_slot = plan_done_reg[head] ? ~head : head;
  assign plan_end_known = in_done_reg[plan_slot_reg];
  assign plan_limit_ptr = plan_end_known ? end_ptr_reg[end_head_reg] : push_ptr_reg;
  assign plan_avail = plan_limit_ptr - plan_ptr_reg;

  // The page limit, the next page and the burst address are registered from the ring offset. They
  // are one cycle behind a burst's offset update, so no request is made in the cycle after a burst.
  assign page_words = 10'd512 - {1'b0, pay_offset[11:3]};
  assign burst_cap = burst_cap_reg;

  // A failed check of the room registers holds the decisions for two more cycles, because the
  // flipped used space reaches the registered room a cycle later.
  assign settle_value = plan_burst || decide_bad;
  assign burst_cap_value = (page_words < {5'd0, MAX_BEATS}) ? page_words[4:0] : MAX_BEATS;
  assign page_fill_value = page_words <= {5'd0, MAX_BEATS};
  assign plan_addr_value = {pay_base[31:12], 12'd0} + {4'd0, pay_offset};
  assign page_next_value = pay_offset[27:12] + 16'd1;
  assign last_page_value = (pay_offset[27:12] + 16'd1 == pay_pages);
  assign prod_high_value = pay_prod_count[31:8] + 24'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg         <= 1'b0;
      room_settle_reg    <= 1'b0;
      burst_cap_reg      <= MAX_BEATS;
      page_fill_reg      <= 1'b0;
      plan_addr_reg      <= 32'd0;
      page_next_reg      <= 16'd1;
      last_page_reg      <= 1'b0;
      prod_high_next_reg <= 24'd1;
      burst_parity_reg   <= {^24'd1, ^{16'd1, 1'b0}, ^32'd0};
    end else begin
      settle_reg         <= settle_value;
      room_settle_reg    <= settle_reg;
      burst_cap_reg      <= burst_cap_value;
      page_fill_reg      <= page_fill_value;
      plan_addr_reg      <= plan_addr_value;
      page_next_reg      <= page_next_value;
      last_page_reg      <= last_page_value;
      prod_high_next_reg <= prod_high_value;
      burst_parity_reg   <= burst_parity_next;
    end
  end

  assign full_burst = (plan_avail >= {2'd0, burst_cap});
  assign tail_burst = plan_end_known && (plan_avail != {PTR_W{1'b0}});
  assign burst_beats = full_burst ? burst_cap : plan_avail[4:0];
  assign burst_due = (plan_state_reg == PLAN_RUN) && !settle_reg && !room_settle_reg &&
      !cons_moved && !decide_bad && !trunc_reg[plan_slot_reg] && (full_burst || tail_burst);
  assign discard_beats = (plan_avail > {2'd0, MAX_BEATS}) ? MAX_BEATS : plan_avail[4:0];
  assign discard_due = (plan_state_reg == PLAN_RUN) && !settle_reg && !decide_bad &&
      trunc_reg[plan_slot_reg] && (plan_avail != {PTR_W{1'b0}});
  assign plan_ended = (plan_state_reg == PLAN_RUN) && !settle_reg && !decide_bad &&
      plan_end_known && (plan_avail == {PTR_W{1'b0}});

  // Room check against the consumer, bits 2:0 of PAY_CONS are ignored. The used space is
  // registered as two 16-bit differences and the free space after it, so the burst length meets
  // only an 8-bit compare, because a burst is at most 128 bytes. PAY_PROD moves only in a burst,
  // after which no burst is decided for two cycles. A burst also waits two cycles after PAY_CONS
  // moves, until the registered space has caught up.
  assign ring_bytes = {pay_pages, 12'd0};
  assign used_low = {1'b0, pay_prod_count[15:0]} - {1'b0, pay_cons[15:3], 3'd0};
  assign used_high = pay_prod_count[31:16] - pay_cons[31:16];
  assign pay_used = {used_high_reg - {15'd0, used_low_reg[16]}, used_low_reg[15:0]};
  assign burst_bytes = {burst_beats, 3'd0};
  assign room_left = {5'd0, ring_bytes} - {1'b0, pay_used};
  assign cons_moved = pay_cons[31:3] != cons_room_reg;
  assign room_ok = !room_left_reg[32] &&
      ((room_left_reg[31:8] != 24'd0) || (room_left_reg[7:0] >= burst_bytes[7:0]));

  always @(posedge clk) begin
    used_low_reg      <= used_low;
    used_high_reg     <= used_high;
    cons_used_reg     <= pay_cons[31:3];
    room_left_reg     <= room_left;
    cons_room_reg     <= cons_used_reg;
    decide_parity_reg <= decide_parity_next;
  end

  // Checks of the page and room registers. Both groups are formed again every cycle from voted
  // state, so a flip lasts one cycle. The decision check stops the cycle's decision, and the
  // burst check stops the request whose address, page and PAY_PROD step they give. Either is
  // reported as a failed control check. A parity bit per field keeps each tree short behind its
  // adder.
  assign decide_parity_next = {
    ^room_left,
    ^{pay_cons[31:3], cons_used_reg},
    ^{used_low, used_high},
    ^(rst_n ? {settle_value, settle_reg, burst_cap_value, page_fill_value} :
        {2'b00, MAX_BEATS, 1'b0})
  };
  assign burst_parity_next = {
    ^prod_high_value, ^{page_next_value, last_page_value}, ^plan_addr_value
  };

  assign decide_bad = (^{settle_reg, room_settle_reg, burst_cap_reg, page_fill_reg} !=
      decide_parity_reg[0]) || (^{used_low_reg, used_high_reg} != decide_parity_reg[1]) ||
      (^{cons_used_reg, cons_room_reg} != decide_parity_reg[2]) ||
      (^room_left_reg != decide_parity_reg[3]);
  assign burst_bad = (^plan_addr_reg != burst_parity_reg[0]) ||
      (^{page_next_reg, last_page_reg} != burst_parity_reg[1]) ||
      (^prod_high_next_reg != burst_parity_reg[2]);
  assign check_bad = decide_bad || burst_bad;

  // Outside a plan neither group feeds anything before it is formed again, so a failure there
  // ends no event.
  assign plan_run = (plan_state_reg == PLAN_RUN);

  // The burst is decided a cycle before it is requested, because the votes of the planner word,
  // the available count, the room check and the request's fan-out do not fit one cycle. A decision
  // stays good for the next cycle unless a burst is taken in between, since only a taken burst
  // shrinks the available count or the room, so a taken burst clears it. The check is therefore
  // made in the cycle before the request, and the room it uses is that of PAY_CONS in that cycle.
  // The slot's truncation of the same cycle is taken in, so that no payload burst follows it.
  assign decide_pay = burst_due && room_ok && !trunc_next[plan_slot_reg] && !plan_accept;
  assign decide_discard = discard_due && !plan_accept;
  assign decide_fail = burst_due && !room_ok && !plan_accept;

  // The end of the plan is taken a cycle late as well, per slot, because its enables fan out to
  // every span and payload length register. Nothing is left to plan then, so it still holds.
  assign decide_finish = (plan_ended && (finish_reg == 2'b00)) ? (2'b01 << plan_slot_reg) :
      2'b00;

  crs_tmr_word #(
      .WIDTH(11),
      .RESET(11'd0)
  ) u_burst_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        decide_pay,
        decide_discard,
        decide_fail,
        full_burst && page_fill_reg,
        burst_due ? burst_beats : discard_beats,
        decide_finish
      }),
      .value({
        burst_pay_reg,
        burst_discard_reg,
        burst_fail_reg,
        burst_page_end_reg,
        burst_beats_reg,
        finish_reg
      }),
      .fix(control_fix[3])
  );

  assign plan_finish = |finish_reg;

  assign room_fail = burst_fail_reg;
  assign plan_bytes = {burst_beats_reg, 3'd0};

  assign plan_req = (burst_pay_reg && !burst_bad) || burst_discard_reg;
  assign plan_accept = plan_req && !desc_req && req_ready;
  assign plan_burst = plan_accept && burst_pay_reg;

  // A burst never crosses a page, so it wraps the ring exactly when it ends the last page. A full
  // burst reaches the page end exactly when its cap is the rest of the page, and a tail burst
  // never does.
  assign offset_low = pay_offset[11:0] + {4'd0, plan_bytes};
  assign offset_burst = burst_page_end_reg ?
      (last_page_reg ? 28'd0 : {page_next_reg, 12'd0}) : {pay_offset[27:12], offset_low};

  assign plan_open = (plan_state_reg == PLAN_IDLE) && reserved[plan_next_slot] &&
      !plan_done_reg[plan_next_slot] && offset_valid_reg && !offset_busy_reg &&
      (pay_pages == offset_pages_reg);

  assign plan_pay = burst_pay_reg;
  assign plan_addr = plan_addr_reg;
  assign plan_beats = burst_beats_reg;
  assign plan_slot = plan_slot_reg;

  always @(*) begin
    plan_state_next = plan_state_reg;
    plan_slot_next  = plan_slot_reg;
    plan_ptr_next   = plan_ptr_reg;
    end_head_next   = end_head_reg;
    case (plan_state_reg)
      PLAN_IDLE: begin
        if (plan_open) begin
          plan_state_next = PLAN_RUN;
          plan_slot_next  = plan_next_slot;
        end
      end
      PLAN_RUN: begin
        if (plan_accept) begin
          plan_ptr_next = plan_ptr_reg + {2'd0, burst_beats_reg};
        end
        if (plan_finish) plan_state_next = PLAN_LENGTH;
      end
      PLAN_LENGTH: if (!info_fix) plan_state_next = PLAN_ENCODE;
      PLAN_ENCODE: begin
        plan_state_next = (length_mismatch && !length_again_reg) ? PLAN_LENGTH : PLAN_INFO;
      end
      PLAN_INFO: begin
        if (info_ready) begin
          plan_state_next = PLAN_IDLE;
          end_head_next   = ~end_head_reg;
        end
      end
      default: plan_state_next = PLAN_IDLE;
    endcase
  end

  // The input and planner positions live across events, and a lost step would misplace the plan
  // against the FIFO for every later event, so they are one word voted every cycle.
  crs_tmr_word #(
      .WIDTH(4 * PTR_W + 9),
      .RESET({(4 * PTR_W + 9) {1'b0}})
  ) u_plan_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        push_ptr_next,
        end_ptr_next[1],
        end_ptr_next[0],
        end_head_next,
        end_tail_next,
        plan_state_next,
        plan_slot_next,
        plan_ptr_next,
        info_fixed_next,
        info_end_ue_next,
        length_again_next
      }),
      .value({
        push_ptr_reg,
        end_ptr_reg[1],
        end_ptr_reg[0],
        end_head_reg,
        end_tail_reg,
        plan_state_reg,
        plan_slot_reg,
        plan_ptr_reg,
        info_fixed_reg,
        info_end_ue_reg,
        length_again_reg
      }),
      .fix(control_fix[0])
  );

  // payload producer, ring offset and event start
  assign pay_offset_write = plan_burst || (offset_busy_reg && offset_step_reg == 5'd1 && !offset_bad);
  // No burst is planned while the offset is rebuilt, so the rebuild flag picks the data. The
  // last step writes the remainder as registered, which keeps the restoring step's compare and
  // subtraction off the offset's path.
  assign pay_offset_next = offset_busy_reg ? {offset_rem_reg, pay_prod_count[11:0]} : offset_burst;

  // Carry select, so that the burst length only passes the low byte. The incremented high part is
  // registered, which the cycle without a request after each burst keeps current.
  assign prod_low_sum = {1'b0, pay_prod_count[7:0]} + {1'b0, plan_bytes};
  assign prod_high = pay_prod_count[31:8];
  assign pay_prod_next = {prod_low_sum[8] ? prod_high_next_reg : prod_high, prod_low_sum[7:0]};

  crs_tmr_word #(
      .WIDTH(32),
      .RESET(32'd0)
  ) u_pay_prod (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(plan_burst),
      .wr_data(pay_prod_next),
      .value(pay_prod_count),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(28),
      .RESET(28'd0)
  ) u_pay_offset (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(pay_offset_write),
      .wr_data(pay_offset_next),
      .value(pay_offset),
      .fix(word_fix[1])
  );

  crs_tmr_word #(
      .WIDTH(32),
      .RESET(32'd0)
  ) u_plan_start (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(plan_open),
      .wr_data(pay_prod_count),
      .value(plan_start),
      .fix(word_fix[2])
  );

  // The start and end are registered when the plan ends and the length after them, so that
  // neither the subtraction nor the descriptor buffer's encoder is behind a vote. No burst can move
  // PAY_PROD in the cycle that the plan ends, because that cycle has no payload left.
  //
  // The length is formed from the stored start and end, because a decoder before the subtraction
  // leaves no margin at 64 MHz. A start or end that the check corrects is written back instead,
  // and the length is formed again a cycle later. The correction is kept until the write of start
  // and length counts it, and so is an uncorrectable end.
  //
  // The subtraction and the length's encoder do not fit one cycle either, so the length waits one
  // cycle in three copies that synthesis keeps apart. They load every cycle, which keeps the enable
  // off the subtraction's path. Copies that disagree are counted like a correction and the length
  // is formed again once, which also undoes the same bit flipped in two copies. A second
  // disagreement takes the majority, so that a stuck copy cannot hold the planner.
  crs_secded_enc #(
      .DATA_W(32)
  ) u_start_enc (
      .data((plan_state_reg == PLAN_LENGTH) ? start_fixed : plan_start),
      .code(start_code)
  );

  crs_secded_enc #(
      .DATA_W(32)
  ) u_end_enc (
      .data((plan_state_reg == PLAN_LENGTH) ? end_fixed : pay_prod_count),
      .code(end_code)
  );

  crs_secded_enc #(
      .DATA_W(32)
  ) u_length_enc (
      .data(length_voted),
      .code(length_code)
  );

  crs_secded_dec #(
      .DATA_W(32)
  ) u_start_dec (
      .code({info_check_reg[6:0], info_start_reg}),
      .data(start_fixed),
      .ce(start_ce),
      .ue(start_ue),
      .syndrome(info_syndrome[6:0])
  );

  crs_secded_dec #(
      .DATA_W(32)
  ) u_end_dec (
      .code({info_check_reg[13:7], info_end_reg}),
      .data(end_fixed),
      .ce(end_ce),
      .ue(end_ue),
      .syndrome(info_syndrome[13:7])
  );

  crs_secded_dec #(
      .DATA_W(32)
  ) u_length_dec (
      .code({info_check_reg[20:14], info_length_reg}),
      .data(length_fixed),
      .ce(length_ce),
      .ue(length_ue),
      .syndrome(info_syndrome[20:14])
  );

  assign length_next = info_end_reg - info_start_reg;
  assign info_fix = (plan_state_reg == PLAN_LENGTH) && (start_ce || end_ce);

  // length copies
  generate
    for (copy = 0; copy < 3; copy = copy + 1) begin : g_length_copy
      crs_copy_reg #(
          .WIDTH(32)
      ) u_copy (
          .clk(clk),
          .load_word(length_next),
          .word(length_copies[32*copy+:32])
      );
    end
  endgenerate

  assign length_voted = (length_copies[31:0] & length_copies[63:32]) |
      (length_copies[31:0] & length_copies[95:64]) | (length_copies[63:32] & length_copies[95:64]);
  assign length_mismatch = (length_copies[31:0] != length_copies[63:32]) ||
      (length_copies[31:0] != length_copies[95:64]);

  always @(posedge clk) begin
    if (plan_finish) begin
      info_start_reg       <= plan_start;
      info_end_reg         <= pay_prod_count;
      info_check_reg[6:0]  <= start_code[38:32];
      info_check_reg[13:7] <= end_code[38:32];
    end
    if (plan_state_reg == PLAN_LENGTH) begin
      if (start_ce) begin
        info_start_reg      <= start_fixed;
        info_check_reg[6:0] <= start_code[38:32];
      end
      if (end_ce) begin
        info_end_reg         <= end_fixed;
        info_check_reg[13:7] <= end_code[38:32];
      end
    end
    if (plan_state_reg == PLAN_ENCODE) begin
      info_length_reg       <= length_voted;
      info_check_reg[20:14] <= length_code[38:32];
    end
  end

  // counting flags of the check, in u_plan_word because the second length pass hangs on them
  always @(*) begin
    info_fixed_next   = info_fixed_reg;
    info_end_ue_next  = info_end_ue_reg;
    length_again_next = length_again_reg;
    if (plan_finish) begin
      info_fixed_next   = 1'b0;
      length_again_next = 1'b0;
    end
    if (plan_state_reg == PLAN_LENGTH) begin
      if (info_fix) info_fixed_next = 1'b1;
      info_end_ue_next = end_ue;
    end
    if (plan_state_reg == PLAN_ENCODE && length_mismatch) begin
      info_fixed_next   = 1'b1;
      length_again_next = 1'b1;
    end
  end

  // The start and end of each slot's payload are also kept in TMR words until its descriptor is
  // sent, because a record flagged for an uncorrectable start or length must still carry the
  // exact values. Both are voted, so a single upset in the planner cannot reach them.
  generate
    for (slot_index = 0; slot_index < 2; slot_index = slot_index + 1) begin : g_span
      crs_tmr_word #(
          .WIDTH(32),
          .RESET(32'd0)
      ) u_start (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(finish_reg[slot_index]),
          .wr_data(plan_start),
          .value(span_start[slot_index]),
          .fix(span_fix[2*slot_index])
      );

      crs_tmr_word #(
          .WIDTH(32),
          .RESET(32'd0)
      ) u_end (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(finish_reg[slot_index]),
          .wr_data(pay_prod_count),
          .value(span_end[slot_index]),
          .fix(span_fix[2*slot_index+1])
      );
    end
  endgenerate

  // The vote and the subtraction do not fit one cycle, so they take two stages, both loaded every
  // cycle. Word 4 leaves at least 32 cycles after the head moves or its span words are written,
  // because the check pass reads every word first.
  // Each stage keeps a parity bit formed from its next value. A stage that fails its check is
  // formed again in the next cycle, so word 4 waits until both are clean and the upset is counted
  // like a TMR correction. A flipped pick stage passes its flip on with good parity, so its check
  // result is kept for the cycle after.
  assign span_pick_next = {span_end[head], span_start[head]};
  assign span_word_next = {span_pick_reg[63:32] - span_pick_reg[31:0], span_pick_reg[31:0]};
  assign span_pick_bad = (^span_pick_reg) != span_pick_parity_reg;
  assign span_word_bad = (^span_word_reg) != span_word_parity_reg;

  always @(posedge clk) begin
    span_pick_reg        <= span_pick_next;
    span_word_reg        <= span_word_next;
    span_pick_parity_reg <= ^span_pick_next;
    span_word_parity_reg <= ^span_word_next;
  end

  // The pick check's result holds word 4 and both results reach TMR_FIX, so a flip of either
  // would hold a good word or add a count. They are voted with the offset check's result.
  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_check_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({!span_pick_bad, span_pick_bad || span_word_bad, offset_bad}),
      .value({span_pick_ok_reg, span_fix_reg, offset_fix_reg}),
      .fix(control_fix[4])
  );

  assign span_word = span_word_reg;
  assign span_ok = span_pick_ok_reg && !span_word_bad;
  assign word_fix[3] = |span_fix;
  assign word_fix[4] = span_fix_reg || offset_fix_reg || (|control_fix);

  assign info_valid = (plan_state_reg == PLAN_INFO);
  assign info_start = start_fixed;
  assign info_length = length_fixed;
  assign info_check_ue = info_end_ue_reg || start_ue || length_ue;
  assign info_check_ce = info_fixed_reg || start_ce || length_ce;
  assign info_found_ue = info_valid && info_ready && info_check_ue;
  assign info_found_ce = info_valid && info_ready && info_check_ce && !info_check_ue;
  assign cnt_truncated = info_valid && info_ready && trunc_reg[plan_slot_reg];

  // The byte offset inside the ring is kept beside PAY_PROD to avoid a modulo. After the ring
  // size changes it is rebuilt from PAY_PROD by a 20-step restoring remainder and a write step.
  assign offset_shift = {offset_rem_reg, offset_quotient_reg[19]};

  always @(*) begin
    offset_valid_next    = offset_valid_reg;
    offset_busy_next     = offset_busy_reg;
    offset_pages_next    = offset_pages_reg;
    offset_step_next     = offset_step_reg;
    offset_quotient_next = offset_quotient_reg;
    offset_rem_next      = offset_rem_reg;
    if (offset_busy_reg) begin
      offset_step_next = offset_step_reg - 5'd1;
      offset_quotient_next = {offset_quotient_reg[18:0], 1'b0};
      offset_rem_next      = offset_shift[15:0] -
          ((offset_shift >= {1'b0, offset_divisor_reg}) ? offset_divisor_reg : 16'd0);
      if (offset_step_reg == 5'd1) begin
        offset_busy_next  = 1'b0;
        offset_valid_next = 1'b1;
      end
    end else if ((!offset_valid_reg || pay_pages != offset_pages_reg) &&
                 plan_state_reg == PLAN_IDLE) begin
      offset_busy_next     = 1'b1;
      offset_valid_next    = 1'b0;
      offset_pages_next    = pay_pages;
      offset_step_next     = OFFSET_STEPS;
      offset_quotient_next = pay_prod_count[31:12];
      offset_rem_next      = 16'd0;
    end
  end

  // The rebuild's control is voted. Its quotient and remainder carry a parity bit instead, and the
  // restoring step takes the ring size from a copy of the voted one, because a vote in front of the
  // step does not fit 64 MHz. A failed check or a copy that differs starts the rebuild again from
  // PAY_PROD, which no burst moves meanwhile, and is counted like a TMR correction.
  crs_tmr_word #(
      .WIDTH(23),
      .RESET(23'd0)
  ) u_offset_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        offset_valid_next && !offset_bad,
        offset_busy_next && !offset_bad,
        offset_pages_next,
        offset_step_next
      }),
      .value({offset_valid_reg, offset_busy_reg, offset_pages_reg, offset_step_reg}),
      .fix(control_fix[1])
  );

  assign offset_bad = offset_busy_reg &&
      (((^{offset_quotient_reg, offset_rem_reg}) != offset_parity_reg) ||
       (offset_divisor_reg != offset_pages_reg));

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_quotient_reg <= 20'd0;
      offset_rem_reg      <= 16'd0;
      offset_divisor_reg  <= 16'd0;
      offset_parity_reg   <= 1'b0;
    end else begin
      offset_quotient_reg <= offset_quotient_next;
      offset_rem_reg      <= offset_rem_next;
      offset_divisor_reg  <= offset_pages_next;
      offset_parity_reg   <= ^{offset_quotient_next, offset_rem_next};
    end
  end

  // per-slot flags, an ended event's input is closed and a payload still open is cut
  always @(*) begin : slot_flags
    integer slot;
    in_done_next   = in_done_reg;
    in_trunc_next  = in_trunc_reg;
    trunc_next     = trunc_reg;
    plan_done_next = plan_done_reg;
    bursts_next[0] = bursts_reg[0];
    bursts_next[1] = bursts_reg[1];
    for (slot = 0; slot < 2; slot = slot + 1) begin
      if (ev_start && ev_slot == slot[0]) begin
        in_done_next[slot]   = 1'b0;
        in_trunc_next[slot]  = 1'b0;
        trunc_next[slot]     = 1'b0;
        plan_done_next[slot] = 1'b0;
        bursts_next[slot]    = 3'd0;
      end else begin
        if (pay_valid && pay_last && in_open && in_slot == slot[0]) in_done_next[slot] = 1'b1;
        if (overflow && in_slot == slot[0]) in_trunc_next[slot] = 1'b1;
        if ((overflow && in_slot == slot[0]) || (room_fail && plan_slot_reg == slot[0]))
          trunc_next[slot] = 1'b1;
        if (info_valid && info_ready && plan_slot_reg == slot[0]) plan_done_next[slot] = 1'b1;
        bursts_next[slot] = bursts_reg[slot] +
            {2'd0, plan_burst && plan_slot_reg == slot[0]} -
            {2'd0, b_valid && !b_desc && b_slot == slot[0]};
      end
      if (ev_abort[slot] && !in_done_next[slot]) begin
        in_done_next[slot] = 1'b1;
        trunc_next[slot]   = 1'b1;
      end
      if (ev_cut[slot]) trunc_next[slot] = 1'b1;
    end
  end

  // The flags sequence the slot's record and the burst counts hold its descriptor until every
  // response is in, so no clear could rebuild them. They are voted every cycle.
  crs_tmr_word #(
      .WIDTH(14),
      .RESET(14'd0)
  ) u_slot_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({
        in_done_next, in_trunc_next, trunc_next, plan_done_next, bursts_next[1], bursts_next[0]
      }),
      .value({in_done_reg, in_trunc_reg, trunc_reg, plan_done_reg, bursts_reg[1], bursts_reg[0]}),
      .fix(control_fix[2])
  );

  assign trunc = trunc_reg;
  assign in_done = in_done_reg;
  assign plan_done = plan_done_reg;
  assign bursts_idle = {bursts_reg[1] == 3'd0, bursts_reg[0] == 3'd0};
  assign pay_prod = pay_prod_count;

endmodule
