module crs_record_plan_formal (
    input        clk,
    input        rst_n,
    input [31:0] pay_base,
    input [15:0] pay_pages,
    input [31:0] pay_cons,
    input        ev_start,
    input        ev_slot,
    input [ 1:0] reserved,
    input        head,
    input        pay_valid,
    input        pay_last,
    input        fifo_full,
    input        desc_req,
    input        req_ready,
    input        info_ready,
    input        b_valid,
    input        b_desc,
    input        b_slot
);

  localparam MAX_PAGES = 3;

  wire        push;
  wire        in_open;
  wire        in_slot;
  wire        plan_req;
  wire        plan_pay;
  wire [31:0] plan_addr;
  wire [ 4:0] plan_beats;
  wire        plan_slot;
  wire        info_valid;
  wire [31:0] info_start;
  wire [31:0] info_length;
  wire        info_found_ce;
  wire        info_found_ue;
  wire [ 1:0] trunc;
  wire [ 1:0] plan_done;
  wire [ 1:0] bursts_idle;
  wire        cnt_truncated;
  wire [31:0] pay_prod;
  wire [ 4:0] word_fix;
  wire        check_bad;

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
      .b_valid(b_valid),
      .b_desc(b_desc),
      .b_slot(b_slot),
      .trunc(trunc),
      .plan_done(plan_done),
      .bursts_idle(bursts_idle),
      .cnt_truncated(cnt_truncated),
      .pay_prod(pay_prod),
      .word_fix(word_fix),
      .check_bad(check_bad)
  );

  // a payload burst that the writer takes, the descriptor sequencer goes first
  wire        pay_take = plan_req && plan_pay && !desc_req && req_ready;
  wire [31:0] burst_bytes = {24'd0, plan_beats, 3'd0};
  wire [31:0] ring_bytes = {4'd0, pay_pages, 12'd0};

  // payload bytes taken since reset and their ring offset
  reg         first_reg = 1'b1;
  reg  [31:0] pay_sent_reg;
  reg  [31:0] pay_offset_reg;

  wire [31:0] pay_offset_sum = pay_offset_reg + burst_bytes;
  wire [31:0] pay_offset_next = (pay_offset_sum >= ring_bytes) ? pay_offset_sum - ring_bytes :
      pay_offset_sum;

  always @(posedge clk) begin
    first_reg <= 1'b0;
    if (!rst_n) begin
      pay_sent_reg   <= 32'd0;
      pay_offset_reg <= 32'd0;
    end else if (pay_take) begin
      pay_sent_reg   <= pay_sent_reg + burst_bytes;
      pay_offset_reg <= pay_offset_next;
    end
  end

  // environment
  reg [31:0] pay_cons_reg;
  reg [31:0] pay_base_reg;
  reg [15:0] pay_pages_reg;

  always @(posedge clk) begin
    pay_cons_reg  <= pay_cons;
    pay_base_reg  <= pay_base;
    pay_pages_reg <= pay_pages;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);

    // ring registers fixed, a few pages
    assume (pay_pages != 16'd0 && pay_pages <= MAX_PAGES);
    if (!first_reg) assume (pay_base == pay_base_reg && pay_pages == pay_pages_reg);

    // software frees space only up to PAY_PROD, from 0 at reset
    assume (pay_cons[2:0] == 3'd0);
    if (!rst_n) assume (pay_cons == 32'd0);
    if (!first_reg && rst_n) assume (pay_cons - pay_cons_reg <= pay_prod - pay_cons_reg);
  end

  // Induction lemmas on the ring offset, the registered room and the registered burst limits,
  // which the properties rest on. Each is checked like a property.
  reg  [ 1:0] age_reg;
  reg         took_1_reg;
  reg         took_2_reg;
  reg  [31:0] sent_1_reg;
  reg  [31:0] sent_2_reg;
  reg  [31:0] cons_1_reg;
  reg  [31:0] cons_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg    <= 2'd0;
      took_1_reg <= 1'b0;
      took_2_reg <= 1'b0;
    end else begin
      if (age_reg != 2'd3) age_reg <= age_reg + 2'd1;
      took_1_reg <= pay_take;
      took_2_reg <= took_1_reg;
    end
    sent_1_reg <= pay_sent_reg;
    sent_2_reg <= sent_1_reg;
    cons_1_reg <= {pay_cons[31:3], 3'd0};
    cons_2_reg <= cons_1_reg;
  end

  wire [27:0] offset = u_plan.pay_offset;
  wire [ 9:0] page_words = 10'd512 - {1'b0, offset[11:3]};
  wire [31:0] used_2 = sent_2_reg - cons_2_reg;

  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      if (!u_plan.offset_valid_reg) assert (pay_sent_reg == 32'd0 && pay_offset_reg == 32'd0 && offset == 28'd0);
      assert (pay_sent_reg - {pay_cons[31:3], 3'd0} <= ring_bytes);
      assert (pay_sent_reg[2:0] == 3'd0 && pay_offset_reg[2:0] == 3'd0 && offset[2:0] == 3'd0);
      if (age_reg >= 2'd1) begin
        assert (cons_1_reg[2:0] == 3'd0 && sent_1_reg[2:0] == 3'd0 && sent_1_reg - cons_1_reg <= ring_bytes);
        if (!took_1_reg) assert (pay_sent_reg == sent_1_reg);
        assert (pay_cons[31:3] - cons_1_reg[31:3] <= pay_sent_reg[31:3] - cons_1_reg[31:3]);
      end
      if (age_reg >= 2'd2) begin
        assert (cons_2_reg[2:0] == 3'd0 && sent_2_reg[2:0] == 3'd0 && sent_2_reg - cons_2_reg <= ring_bytes);
        if (!took_2_reg) assert (sent_1_reg == sent_2_reg);
        assert (cons_1_reg - cons_2_reg <= sent_1_reg - cons_2_reg);
      end
      if (u_plan.offset_busy_reg)
        assert (u_plan.offset_quotient_reg == 20'd0 && u_plan.offset_rem_reg == 16'd0 &&
                u_plan.offset_pages_reg == pay_pages);
      if (u_plan.plan_state_reg != 3'd0) assert (u_plan.offset_valid_reg);
      if (u_plan.offset_valid_reg) begin
        assert (u_plan.offset_pages_reg == pay_pages && !u_plan.offset_busy_reg);
        assert ({4'd0, offset} == pay_offset_reg && pay_offset_reg < ring_bytes && age_reg == 2'd3);
      end
      assert (!u_plan.decide_bad && !u_plan.burst_bad);
      assert (u_plan.settle_reg == took_1_reg && u_plan.room_settle_reg == took_2_reg);
      if (age_reg >= 2'd2) begin
        assert (u_plan.cons_used_reg == cons_1_reg[31:3]);
        assert (u_plan.used_low_reg == {1'b0, sent_1_reg[15:0]} - {1'b0, cons_1_reg[15:0]});
        assert (u_plan.used_high_reg == sent_1_reg[31:16] - cons_1_reg[31:16]);
      end
      if (age_reg == 2'd3) begin
        assert (u_plan.cons_room_reg == cons_2_reg[31:3]);
        assert (u_plan.room_left_reg == {5'd0, ring_bytes[27:0]} - {1'b0, used_2});
      end
      if (u_plan.offset_valid_reg && !took_1_reg) begin
        assert (u_plan.plan_addr_reg == {pay_base[31:12], 12'd0} + {4'd0, offset});
        assert (u_plan.burst_cap_reg == ((page_words < 10'd16) ? page_words[4:0] : 5'd16));
        assert (u_plan.page_fill_reg == (page_words <= 10'd16));
        assert (u_plan.page_next_reg == offset[27:12] + 16'd1);
        assert (u_plan.last_page_reg == (offset[27:12] + 16'd1 == pay_pages));
        assert (u_plan.prod_high_next_reg == pay_sent_reg[31:8] + 24'd1);
      end
    end
  end

  // properties
  always @(posedge clk) begin
    if (rst_n && !first_reg) begin
      // PAY_PROD counts the bytes of every burst that passed the room check
      assert (pay_prod == pay_sent_reg);

      // bursts at PAY_PROD in the ring, inside freed space and inside a page
      if (pay_take) assert (plan_addr == {pay_base[31:12], 12'd0} + pay_offset_reg);
      if (pay_take) assert (pay_sent_reg + burst_bytes - pay_cons <= ring_bytes);
      if (pay_take) assert ({20'd0, plan_addr[11:0]} + burst_bytes <= 32'd4096);
      if (pay_take) assert (plan_beats != 5'd0 && plan_beats <= 5'd16);
    end
  end

  // reach the first burst, after the ring offset is built
  always @(*) begin
    cover (rst_n && !first_reg && pay_take);
  end

endmodule
