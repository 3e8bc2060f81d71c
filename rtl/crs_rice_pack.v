module crs_rice_pack (
    input         clk,
    input         rst_n,
    input         code_valid,
    input  [31:0] code,
    input  [ 5:0] code_length,
    input         code_first,
    input         code_last,
    input         code_ue,
    input         event_clear,
    input         close,
    input         close_event,
    output        pack_idle,
    output        pay_valid,
    output [63:0] pay_data,
    output        pay_last,
    output        pay_ue,
    output        held_ce,
    output        held_ue,
    output        tmr_fix
);

  localparam WORD_W = 64;
  localparam MERGE_W = 96;
  localparam FILL_W = 7;
  // fewer than 64 bits are held, so the held count needs no top bit that an upset could set
  localparam HELD_W = 6;
  localparam [FILL_W-1:0] WORD_BITS = 7'd64;
  // buffer and count form one entry with the count in the high bits
  localparam HELD_ENTRY_W = WORD_W + HELD_W;
  localparam CHECK_W = 8;

  reg  [              WORD_W-1:0] buffer_reg;
  reg  [              HELD_W-1:0] fill_reg;
  reg  [             CHECK_W-1:0] held_check_reg;
  reg  [              WORD_W-1:0] pay_data_reg;

  // packer control, voted
  wire                            flush;
  wire                            idle_bad;
  wire                            event_open;
  wire                            ue;
  wire                            pay_valid_voted;
  wire                            pay_last_voted;
  wire                            flush_next;
  wire                            idle_bad_next;
  wire                            event_next;
  wire                            pay_valid_next;
  wire                            pay_last_next;

  wire [             MERGE_W-1:0] placed;
  wire [             MERGE_W-1:0] merged;
  wire [              FILL_W-1:0] total;
  wire                            emit_full;
  wire                            exact_end;
  wire [              WORD_W-1:0] rest;
  wire [              HELD_W-1:0] rest_fill;
  wire                            flush_want;
  wire                            emit_flush;
  wire                            ue_next;
  wire [              WORD_W-1:0] buffer;
  wire [              HELD_W-1:0] fill;
  // verilator lint_off UNUSEDSIGNAL
  // the syndrome is not needed, and only the check bits of the encoded entry are
  wire [             CHECK_W-1:0] held_syndrome;
  wire [HELD_ENTRY_W+CHECK_W-1:0] rest_code;
  // verilator lint_on UNUSEDSIGNAL
  wire                            event_end;
  wire                            idle_fail;
  wire                            drop;

  // held bits as corrected by their check bits
  crs_secded_dec #(
      .DATA_W(HELD_ENTRY_W)
  ) u_held_dec (
      .code({held_check_reg, fill_reg, buffer_reg}),
      .data({fill, buffer}),
      .ce(held_ce),
      .ue(held_ue),
      .syndrome(held_syndrome)
  );

  // append the code above the bits already held
  assign placed = {{MERGE_W - 32{1'b0}}, code} << fill;
  assign merged = {{MERGE_W - WORD_W{1'b0}}, buffer} | (code_valid ? placed : {MERGE_W{1'b0}});
  assign total = {1'b0, fill} + (code_valid ? {1'b0, code_length} : {FILL_W{1'b0}});

  assign emit_full = (total >= WORD_BITS);
  assign exact_end = code_valid & code_last & (total == WORD_BITS);
  assign rest = emit_full ? {{2 * WORD_W - MERGE_W{1'b0}}, merged[MERGE_W-1:WORD_W]} :
      merged[WORD_W-1:0];
  // the count left after a full word is the sum less 64, which is its low bits
  assign rest_fill = total[HELD_W-1:0];

  // the zero-padded last word waits one cycle after a full word, so words stay two cycles apart
  assign flush_want = flush | (code_valid & code_last & ~exact_end) | (close & close_event);
  assign emit_flush = ~emit_full & ~pay_valid_voted & flush_want;

  // An uncorrectable entry marks the event uncorrectable. Between events it is dropped with the
  // held bits, because a held count would keep the packer busy, and it marks the next event.
  assign event_end = (emit_full & exact_end) | emit_flush;
  assign idle_fail = held_ue & ~event_open & ~code_valid;
  assign drop = close & ~close_event;
  assign ue_next = ~event_clear & ((~(code_valid & code_first) & ue) |
      (code_valid & (code_ue | (code_first & idle_bad))) | held_ue | (close & close_event));

  crs_secded_enc #(
      .DATA_W(HELD_ENTRY_W)
  ) u_rest_enc (
      .data({rest_fill, rest}),
      .code(rest_code)
  );

  // a clear drops the held bits and ends the open event without a word
  assign idle_bad_next = ~event_clear & (idle_bad | idle_fail) & ~(code_valid & code_first);
  assign event_next = ~event_clear & (event_open | (code_valid & code_first)) & ~event_end;
  assign pay_valid_next = ~event_clear & (emit_full | emit_flush);
  assign pay_last_next = ~event_clear & (emit_full ? exact_end : emit_flush);
  assign flush_next = ~event_clear & ~(emit_flush | idle_fail | drop) & flush_want;

  // A flipped flush or event flag would end an event early or late, and a flipped word valid or
  // last bit would add, lose or misframe a payload word, so the control is voted.
  crs_tmr_word #(
      .WIDTH(6),
      .RESET(6'd0)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({pay_last_next, pay_valid_next, ue_next, event_next, idle_bad_next, flush_next}),
      .value({pay_last_voted, pay_valid_voted, ue, event_open, idle_bad, flush}),
      .fix(tmr_fix)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {WORD_W{1'b0}};
      fill_reg <= {HELD_W{1'b0}};
      held_check_reg <= {CHECK_W{1'b0}};
    end else begin
      if (emit_flush || idle_fail || drop || event_clear) begin
        buffer_reg     <= {WORD_W{1'b0}};
        fill_reg       <= {HELD_W{1'b0}};
        held_check_reg <= {CHECK_W{1'b0}};
      end else begin
        buffer_reg     <= rest;
        fill_reg       <= rest_fill;
        held_check_reg <= rest_code[HELD_ENTRY_W+:CHECK_W];
      end
    end
  end

  always @(posedge clk) begin
    pay_data_reg <= emit_full ? merged[WORD_W-1:0] : rest;
  end

  assign pack_idle = ~flush & (fill == {HELD_W{1'b0}}) & ~pay_valid_voted;
  assign pay_valid = pay_valid_voted;
  assign pay_data = pay_data_reg;
  assign pay_last = pay_last_voted;
  assign pay_ue = ue;

endmodule
