`include "crs_defs.vh"

module crs_pay_fifo (
    input clk,
    input rst_n,
    input scrub_en,
    input scrub_tick,

    output init_busy,

    // push side, a push while full is refused by the caller
    input         push_valid,
    input  [63:0] push_data,
    output        full,
    output        hwm,

    // pop side
    output        out_valid,
    output [63:0] out_data,
    output        out_ue,
    input         out_ready,
    output        skid_found_ce,
    output        skid_found_ue,

    // error reports of the two halves, half 0 in bit 0
    output [1:0] err_valid,
    output [1:0] err_ue,
    output [9:0] err_addr,
    output [1:0] err_drop,
    output [1:0] err_drop_ue,

    output tmr_fix
);

  localparam DEPTH = `CRS_PAY_FIFO_DEPTH;
  localparam HWM = `CRS_PAY_FIFO_HWM;
  localparam PTR_W = 7;
  localparam HALF_ADDR_W = 5;
  localparam SKID_DEPTH = 4;
  localparam SKID_PTR_W = 2;
  localparam CHECK_W = 8;

  reg  [                  63:0] skid_data       [0:SKID_DEPTH-1];
  wire [        SKID_DEPTH-1:0] skid_ue;
  reg  [SKID_DEPTH*CHECK_W-1:0] skid_check;

  wire [                   1:0] half_init_busy;
  wire [                   1:0] half_rsp_valid;
  wire [                  63:0] half_rsp_data   [           0:1];
  wire [                   1:0] half_rsp_ue;
  // verilator lint_off UNUSEDSIGNAL
  // corrected words need no action here, the wrappers report them
  wire [                   1:0] half_rsp_ce;
  wire [                   1:0] half_scrub_wrap;
  // verilator lint_on UNUSEDSIGNAL

  wire                          push;
  wire                          pop;
  wire                          read_issue;
  wire                          rsp_valid;
  wire [                  63:0] rsp_data;
  wire                          rsp_ue;
  wire [                   2:0] credit_used;
  wire [                  63:0] head_data;
  wire                          head_ce;
  wire                          head_ue;
  // verilator lint_off UNUSEDSIGNAL
  // the encoder passes the data through, only its check bits are kept
  wire [                  71:0] rsp_code;
  wire [           CHECK_W-1:0] head_syndrome;

  // control words in tmr
  wire [             PTR_W-1:0] wr_ptr;
  wire [             PTR_W-1:0] rd_ptr;
  wire [             PTR_W-1:0] count;
  wire [                   1:0] inflight;
  wire [                   2:0] skid_count;
  wire [        SKID_PTR_W-1:0] skid_head;
  wire [        SKID_PTR_W-1:0] skid_tail;
  wire [             PTR_W-1:0] wr_ptr_next;
  wire [             PTR_W-1:0] rd_ptr_next;
  wire [             PTR_W-1:0] count_next;
  wire [                   1:0] inflight_next;
  wire [                   2:0] skid_count_next;
  wire [        SKID_PTR_W-1:0] skid_head_next;
  wire [        SKID_PTR_W-1:0] skid_tail_next;
  reg  [        SKID_DEPTH-1:0] skid_ue_next;
  wire                          ring_write;
  wire                          skid_write;
  wire [                   2:0] word_fix;
  wire [                   1:0] ram_fix;
  // verilator lint_on UNUSEDSIGNAL

  assign init_busy = |half_init_busy;
  assign full = (count == DEPTH[PTR_W-1:0]);
  assign hwm = (count > HWM[PTR_W-1:0]);

  assign push = push_valid & ~full;
  assign pop = out_valid & out_ready;

  // prefetch into the skid buffer, words stay counted until popped
  assign credit_used = skid_count + {1'b0, inflight};
  assign read_issue = (rd_ptr != wr_ptr) && (credit_used < SKID_DEPTH[2:0]) && !init_busy;

  // The pointers, the count and the skid positions live across events, so a lost step would
  // spoil every later record or stop the stream. They are voted every cycle.
  assign ring_write = push || read_issue || pop;
  assign wr_ptr_next = wr_ptr + {{(PTR_W - 1) {1'b0}}, push};
  assign rd_ptr_next = rd_ptr + {{(PTR_W - 1) {1'b0}}, read_issue};
  assign count_next = count + {{(PTR_W - 1) {1'b0}}, push && !pop} -
      {{(PTR_W - 1) {1'b0}}, pop && !push};

  crs_tmr_word #(
      .WIDTH(3 * PTR_W),
      .RESET({(3 * PTR_W) {1'b0}})
  ) u_ring_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(ring_write),
      .wr_data({wr_ptr_next, rd_ptr_next, count_next}),
      .value({wr_ptr, rd_ptr, count}),
      .fix(word_fix[0])
  );

  // two halves of 32 words, pointer bit 5 selects the half
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      crs_ram_secded #(
          .DATA_W (64),
          .DEPTH  (32),
          .ADDR_W (HALF_ADDR_W),
          .BACKEND(0),
          .MEM_ID (`CRS_MEM_PAY_FIFO + half)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .init_start(1'b0),
          .init_busy(half_init_busy[half]),
          .rd_valid(read_issue && (rd_ptr[HALF_ADDR_W] == half)),
          .rd_addr(rd_ptr[HALF_ADDR_W-1:0]),
          .wr_valid(push && (wr_ptr[HALF_ADDR_W] == half)),
          .wr_addr(wr_ptr[HALF_ADDR_W-1:0]),
          .wr_data(push_data),
          .rsp_valid(half_rsp_valid[half]),
          .rsp_data(half_rsp_data[half]),
          .rsp_ce(half_rsp_ce[half]),
          .rsp_ue(half_rsp_ue[half]),
          .scrub_en(scrub_en),
          .scrub_tick(scrub_tick),
          .scrub_wrap(half_scrub_wrap[half]),
          .err_valid(err_valid[half]),
          .err_ue(err_ue[half]),
          .err_addr(err_addr[HALF_ADDR_W*half+:HALF_ADDR_W]),
          .err_drop(err_drop[half]),
          .err_drop_ue(err_drop_ue[half]),
          .tmr_fix(ram_fix[half])
      );
    end
  endgenerate

  assign rsp_valid = |half_rsp_valid;
  assign rsp_data = half_rsp_valid[1] ? half_rsp_data[1] : half_rsp_data[0];
  assign rsp_ue = |half_rsp_ue;

  // skid buffer
  assign skid_write = read_issue || rsp_valid || pop;
  assign inflight_next = inflight + {1'b0, read_issue} - {1'b0, rsp_valid};
  assign skid_count_next = skid_count + {2'b0, rsp_valid} - {2'b0, pop};
  assign skid_tail_next = skid_tail + {{(SKID_PTR_W - 1) {1'b0}}, rsp_valid};
  assign skid_head_next = skid_head + {{(SKID_PTR_W - 1) {1'b0}}, pop};

  crs_tmr_word #(
      .WIDTH(5 + 2 * SKID_PTR_W),
      .RESET({(5 + 2 * SKID_PTR_W) {1'b0}})
  ) u_skid_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(skid_write),
      .wr_data({inflight_next, skid_count_next, skid_head_next, skid_tail_next}),
      .value({inflight, skid_count, skid_head, skid_tail}),
      .fix(word_fix[1])
  );

  // The uncorrectable mark of a waiting word is voted too, because a flip would flag or clear
  // the flag of a word that its own check bits leave exact.
  always @(*) begin
    skid_ue_next = skid_ue;
    skid_ue_next[skid_tail] = rsp_ue;
  end

  crs_tmr_word #(
      .WIDTH(SKID_DEPTH),
      .RESET({SKID_DEPTH{1'b0}})
  ) u_skid_ue_word (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(rsp_valid),
      .wr_data(skid_ue_next),
      .value(skid_ue),
      .fix(word_fix[2])
  );

  assign tmr_fix = |{word_fix, ram_fix};

  crs_secded_enc #(
      .DATA_W(64)
  ) u_skid_enc (
      .data(rsp_data),
      .code(rsp_code)
  );

  always @(posedge clk) begin
    if (rsp_valid) begin
      skid_data[skid_tail] <= rsp_data;
      skid_check[CHECK_W*skid_tail+:CHECK_W] <= rsp_code[71:64];
    end
  end

  // the head entry is checked as it leaves and leaves corrected
  crs_secded_dec #(
      .DATA_W(64)
  ) u_skid_dec (
      .code({skid_check[CHECK_W*skid_head+:CHECK_W], skid_data[skid_head]}),
      .data(head_data),
      .ce(head_ce),
      .ue(head_ue),
      .syndrome(head_syndrome)
  );

  assign out_valid = (skid_count != 3'd0);
  assign out_data = head_data;
  assign out_ue = skid_ue[skid_head] | head_ue;
  assign skid_found_ce = pop & head_ce;
  assign skid_found_ue = pop & head_ue;

endmodule
