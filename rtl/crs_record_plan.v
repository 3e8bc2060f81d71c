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
    output        info_ue,
    input         info_ready,

    // payload responses
    input b_valid,
    input b_desc,
    input b_slot,

    // per-slot state
    output [ 1:0] trunc,
    output [ 1:0] plan_done,
    output [ 1:0] bursts_idle,
    output        cnt_truncated,
    output [31:0] pay_prod,
    output [ 2:0] word_fix
);

  localparam PTR_W = 7;
  localparam [4:0] MAX_BEATS = 5'd16;
  localparam [4:0] OFFSET_STEPS = 5'd20;

  localparam [1:0] PLAN_IDLE = 2'd0;
  localparam [1:0] PLAN_RUN = 2'd1;
  localparam [1:0] PLAN_INFO = 2'd2;
  localparam [1:0] PLAN_LENGTH = 2'd3;

  // per-slot flags
  reg  [      1:0] in_done_reg;
  reg  [      1:0] in_trunc_reg;
  reg  [      1:0] trunc_reg;
  reg  [      1:0] plan_done_reg;
  reg  [      2:0] bursts_reg          [0:1];

  // payload input
  reg  [PTR_W-1:0] push_ptr_reg;
  reg  [PTR_W-1:0] end_ptr_reg         [0:1];
  reg              end_head_reg;
  reg              end_tail_reg;

  // burst planner
  reg  [      1:0] plan_state_reg;
  reg              plan_slot_reg;
  reg  [PTR_W-1:0] plan_ptr_reg;
  reg              settle_reg;
  reg  [      4:0] burst_cap_reg;
  reg  [     31:0] plan_addr_reg;
  reg  [     15:0] page_next_reg;
  reg              last_page_reg;
  reg  [     23:0] prod_high_next_reg;

  // payload start, end and length, each with its own parity
  reg  [     31:0] info_start_reg;
  reg  [     31:0] info_end_reg;
  reg  [     31:0] info_length_reg;
  reg  [      2:0] info_parity_reg;
  reg              info_fail_reg;

  // ring offset after a size change
  reg              offset_valid_reg;
  reg              offset_busy_reg;
  reg  [     15:0] offset_pages_reg;
  reg  [      4:0] offset_step_reg;
  reg  [     19:0] offset_quotient_reg;
  reg  [     15:0] offset_rem_reg;

  // control words in tmr
  wire [     31:0] pay_prod_count;
  wire [     27:0] pay_offset;
  wire [     31:0] plan_start;
  wire             pay_offset_write;
  wire [     27:0] pay_offset_next;
  wire             plan_open;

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
  wire [     31:0] pay_used;
  wire [     32:0] pay_need;
  wire [     27:0] ring_bytes;
  wire             room_ok;
  wire             room_fail;
  wire             plan_accept;
  wire             plan_burst;
  wire [     31:0] burst_bytes;
  wire [     12:0] offset_low_sum;
  wire [     27:0] offset_burst;
  wire [     16:0] offset_shift;
  wire [     31:0] length_next;
  wire [      8:0] prod_low_sum;
  wire [     23:0] prod_high;
  wire [     31:0] pay_prod_next;

  // payload input, words of a truncated event go no further
  assign in_slot = in_done_reg[head] ? ~head : head;
  assign in_open = reserved[in_slot] && !in_done_reg[in_slot];
  assign in_blocked = in_trunc_reg[in_slot] || trunc_reg[in_slot];
  assign push = pay_valid && in_open && !in_blocked && !fifo_full;
  assign overflow = pay_valid && in_open && !in_blocked && fifo_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      push_ptr_reg <= {PTR_W{1'b0}};
      end_tail_reg <= 1'b0;
    end else begin
      if (push) push_ptr_reg <= push_ptr_reg + 1'b1;
      if (pay_valid && pay_last && in_open) end_tail_reg <= ~end_tail_reg;
    end
  end

  always @(posedge clk) begin
    if (pay_valid && pay_last && in_open) end_ptr_reg[end_tail_reg] <= push_ptr_reg + {6'd0, push};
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

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg    <= 1'b0;
      burst_cap_reg <= MAX_BEATS;
      plan_addr_reg <= 32'd0;
      page_next_reg <= 16'd1;
      last_page_reg <= 1'b0;
      prod_high_next_reg <= 24'd1;
    end else begin
      settle_reg    <= plan_burst;
      burst_cap_reg <= (page_words < {5'd0, MAX_BEATS}) ? page_words[4:0] : MAX_BEATS;
      plan_addr_reg <= {pay_base[31:12], 12'd0} + {4'd0, pay_offset};
      page_next_reg <= pay_offset[27:12] + 16'd1;
      last_page_reg <= (pay_offset[27:12] + 16'd1 == pay_pages);
      prod_high_next_reg <= pay_prod_count[31:8] + 24'd1;
    end
  end

  assign full_burst = (plan_avail >= {2'd0, burst_cap});
  assign tail_burst = plan_end_known && (plan_avail != {PTR_W{1'b0}});
  assign burst_beats = full_burst ? burst_cap : plan_avail[4:0];
  assign burst_due = (plan_state_reg == PLAN_RUN) && !settle_reg && !trunc_reg[plan_slot_reg] &&
      (full_burst || tail_burst);
  assign discard_beats = (plan_avail > {2'd0, MAX_BEATS}) ? MAX_BEATS : plan_avail[4:0];
  assign discard_due = (plan_state_reg == PLAN_RUN) && !settle_reg && trunc_reg[plan_slot_reg] &&
      (plan_avail != {PTR_W{1'b0}});
  assign plan_finish = (plan_state_reg == PLAN_RUN) && !settle_reg && plan_end_known &&
      (plan_avail == {PTR_W{1'b0}});

  // room check against the consumer, bits 2:0 of PAY_CONS are ignored
  assign ring_bytes = {pay_pages, 12'd0};
  assign pay_used = pay_prod_count - {pay_cons[31:3], 3'd0};
  assign burst_bytes = {24'd0, burst_beats, 3'd0};
  assign pay_need = {1'b0, pay_used} + {1'b0, burst_bytes};
  assign room_ok = (pay_need <= {5'd0, ring_bytes});
  assign room_fail = burst_due && !room_ok;

  assign plan_req = (burst_due && room_ok) || discard_due;
  assign plan_accept = plan_req && !desc_req && req_ready;
  assign plan_burst = plan_accept && burst_due;

  // A burst never crosses a page, so it wraps the ring exactly when it ends the last page
  assign offset_low_sum = {1'b0, pay_offset[11:0]} + {1'b0, burst_bytes[11:0]};
  assign offset_burst = offset_low_sum[12] ? (last_page_reg ? 28'd0 : {page_next_reg, 12'd0}) :
      {pay_offset[27:12], offset_low_sum[11:0]};

  assign plan_open = (plan_state_reg == PLAN_IDLE) && reserved[plan_next_slot] &&
      !plan_done_reg[plan_next_slot] && offset_valid_reg && !offset_busy_reg &&
      (pay_pages == offset_pages_reg);

  assign plan_pay = burst_due;
  assign plan_addr = plan_addr_reg;
  assign plan_beats = burst_due ? burst_beats : discard_beats;
  assign plan_slot = plan_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      plan_state_reg <= PLAN_IDLE;
      plan_slot_reg  <= 1'b0;
      plan_ptr_reg   <= {PTR_W{1'b0}};
      end_head_reg   <= 1'b0;
    end else begin
      case (plan_state_reg)
        PLAN_IDLE: begin
          if (plan_open) begin
            plan_state_reg <= PLAN_RUN;
            plan_slot_reg  <= plan_next_slot;
          end
        end
        PLAN_RUN: begin
          if (plan_accept) begin
            plan_ptr_reg <= plan_ptr_reg + {2'd0, burst_due ? burst_beats : discard_beats};
          end
          if (plan_finish) plan_state_reg <= PLAN_LENGTH;
        end
        PLAN_LENGTH: plan_state_reg <= PLAN_INFO;
        PLAN_INFO: begin
          if (info_ready) begin
            plan_state_reg <= PLAN_IDLE;
            end_head_reg   <= ~end_head_reg;
          end
        end
      endcase
    end
  end

  // payload producer, ring offset and event start
  assign pay_offset_write = plan_burst || (offset_busy_reg && offset_step_reg == 5'd1);
  assign pay_offset_next = plan_burst ? offset_burst : {
    offset_shift[15:0] - ((offset_shift >= {1'b0, offset_pages_reg}) ? offset_pages_reg : 16'd0),
    pay_prod_count[11:0]
  };

  // Carry select, so that the burst length only passes the low byte. The incremented high part is
  // registered, which the cycle without a request after each burst keeps current.
  assign prod_low_sum = {1'b0, pay_prod_count[7:0]} + {1'b0, burst_bytes[7:0]};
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

  // The start and end are registered when the plan ends and the length a cycle later, so that
  // neither the subtraction nor the descriptor buffer's encoder is behind a vote. No burst can move
  // PAY_PROD in the cycle that the plan ends, because that cycle has no payload left.
  assign length_next = info_end_reg - info_start_reg;

  always @(posedge clk) begin
    if (plan_finish) begin
      info_start_reg     <= plan_start;
      info_end_reg       <= pay_prod_count;
      info_parity_reg[0] <= ^plan_start;
      info_parity_reg[2] <= ^pay_prod_count;
    end
    if (plan_state_reg == PLAN_LENGTH) begin
      info_length_reg    <= length_next;
      info_parity_reg[1] <= ^length_next;
      info_fail_reg      <= (^info_end_reg != info_parity_reg[2]);
    end
  end

  assign info_valid = (plan_state_reg == PLAN_INFO);
  assign info_start = info_start_reg;
  assign info_length = info_length_reg;
  assign info_ue = info_valid && (info_fail_reg || (^info_start_reg != info_parity_reg[0]) ||
      (^info_length_reg != info_parity_reg[1]));
  assign cnt_truncated = info_valid && info_ready && trunc_reg[plan_slot_reg];

  // The byte offset inside the ring is kept beside PAY_PROD to avoid a modulo. After the ring
  // size changes it is rebuilt from PAY_PROD by a 20-step restoring remainder.
  assign offset_shift = {offset_rem_reg, offset_quotient_reg[19]};

  always @(posedge clk) begin
    if (!rst_n) begin
      offset_valid_reg    <= 1'b0;
      offset_busy_reg     <= 1'b0;
      offset_pages_reg    <= 16'd0;
      offset_step_reg     <= 5'd0;
      offset_quotient_reg <= 20'd0;
      offset_rem_reg      <= 16'd0;
    end else if (offset_busy_reg) begin
      offset_step_reg <= offset_step_reg - 5'd1;
      offset_quotient_reg <= {offset_quotient_reg[18:0], 1'b0};
      offset_rem_reg      <= offset_shift[15:0] -
          ((offset_shift >= {1'b0, offset_pages_reg}) ? offset_pages_reg : 16'd0);
      if (offset_step_reg == 5'd1) begin
        offset_busy_reg  <= 1'b0;
        offset_valid_reg <= 1'b1;
      end
    end else if ((!offset_valid_reg || pay_pages != offset_pages_reg) &&
                 plan_state_reg == PLAN_IDLE) begin
      offset_busy_reg     <= 1'b1;
      offset_valid_reg    <= 1'b0;
      offset_pages_reg    <= pay_pages;
      offset_step_reg     <= OFFSET_STEPS;
      offset_quotient_reg <= pay_prod_count[31:12];
      offset_rem_reg      <= 16'd0;
    end
  end

  // per-slot flags
  always @(posedge clk) begin : slot_flags
    integer slot;
    if (!rst_n) begin
      in_done_reg   <= 2'b00;
      in_trunc_reg  <= 2'b00;
      trunc_reg     <= 2'b00;
      plan_done_reg <= 2'b00;
      bursts_reg[0] <= 3'd0;
      bursts_reg[1] <= 3'd0;
    end else begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        if (ev_start && ev_slot == slot[0]) begin
          in_done_reg[slot]   <= 1'b0;
          in_trunc_reg[slot]  <= 1'b0;
          trunc_reg[slot]     <= 1'b0;
          plan_done_reg[slot] <= 1'b0;
          bursts_reg[slot]    <= 3'd0;
        end else begin
          if (pay_valid && pay_last && in_open && in_slot == slot[0]) in_done_reg[slot] <= 1'b1;
          if (overflow && in_slot == slot[0]) in_trunc_reg[slot] <= 1'b1;
          if ((overflow && in_slot == slot[0]) || (room_fail && plan_slot_reg == slot[0]))
            trunc_reg[slot] <= 1'b1;
          if (info_valid && info_ready && plan_slot_reg == slot[0]) plan_done_reg[slot] <= 1'b1;
          bursts_reg[slot] <= bursts_reg[slot] +
              {2'd0, plan_burst && plan_slot_reg == slot[0]} -
              {2'd0, b_valid && !b_desc && b_slot == slot[0]};
        end
      end
    end
  end

  assign trunc = trunc_reg;
  assign plan_done = plan_done_reg;
  assign bursts_idle = {bursts_reg[1] == 3'd0, bursts_reg[0] == 3'd0};
  assign pay_prod = pay_prod_count;

endmodule
