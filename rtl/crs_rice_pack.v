module crs_rice_pack (
    input         clk,
    input         rst_n,
    input         code_valid,
    input  [31:0] code,
    input  [ 5:0] code_length,
    input         code_first,
    input         code_last,
    input         code_ue,
    input         close,
    input         close_event,
    output        pack_idle,
    output        pay_valid,
    output [63:0] pay_data,
    output        pay_last,
    output        pay_ue,
    output        held_ce,
    output        held_ue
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
  reg                             flush_reg;
  reg  [             CHECK_W-1:0] held_check_reg;
  reg                             idle_bad_reg;
  reg                             event_reg;
  reg                             ue_reg;
  reg                             pay_valid_reg;
  reg  [              WORD_W-1:0] pay_data_reg;
  reg                             pay_last_reg;
  reg                             pay_ue_reg;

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
  assign flush_want = flush_reg | (code_valid & code_last & ~exact_end) | (close & close_event);
  assign emit_flush = ~emit_full & ~pay_valid_reg & flush_want;

  // An uncorrectable entry marks the event uncorrectable. Between events it is dropped with the
  // held bits, because a held count would keep the packer busy, and it marks the next event.
  assign event_end = (emit_full & exact_end) | emit_flush;
  assign idle_fail = held_ue & ~event_reg & ~code_valid;
  assign drop = close & ~close_event;
  assign ue_next = (~(code_valid & code_first) & ue_reg) |
      (code_valid & (code_ue | (code_first & idle_bad_reg))) | held_ue | (close & close_event);

  crs_secded_enc #(
      .DATA_W(HELD_ENTRY_W)
  ) u_rest_enc (
      .data({rest_fill, rest}),
      .code(rest_code)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {WORD_W{1'b0}};
      fill_reg <= {HELD_W{1'b0}};
      held_check_reg <= {CHECK_W{1'b0}};
      idle_bad_reg <= 1'b0;
      event_reg <= 1'b0;
      flush_reg <= 1'b0;
      ue_reg <= 1'b0;
      pay_valid_reg <= 1'b0;
      pay_last_reg <= 1'b0;
    end else begin
      ue_reg <= ue_next;
      idle_bad_reg <= (idle_bad_reg | idle_fail) & ~(code_valid & code_first);
      event_reg <= (event_reg | (code_valid & code_first)) & ~event_end;
      pay_valid_reg <= emit_full | emit_flush;
      pay_last_reg <= emit_full ? exact_end : emit_flush;
      if (emit_flush || idle_fail || drop) begin
        buffer_reg     <= {WORD_W{1'b0}};
        fill_reg       <= {HELD_W{1'b0}};
        held_check_reg <= {CHECK_W{1'b0}};
        flush_reg      <= 1'b0;
      end else begin
        buffer_reg     <= rest;
        fill_reg       <= rest_fill;
        held_check_reg <= rest_code[HELD_ENTRY_W+:CHECK_W];
        flush_reg      <= flush_want;
      end
    end
  end

  always @(posedge clk) begin
    pay_data_reg <= emit_full ? merged[WORD_W-1:0] : rest;
    pay_ue_reg   <= ue_next;
  end

  assign pack_idle = ~flush_reg & (fill == {HELD_W{1'b0}}) & ~pay_valid_reg;
  assign pay_valid = pay_valid_reg;
  assign pay_data = pay_data_reg;
  assign pay_last = pay_last_reg;
  assign pay_ue = pay_ue_reg;

endmodule
