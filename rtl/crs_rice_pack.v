module crs_rice_pack (
    input         clk,
    input         rst_n,
    input         code_valid,
    input  [31:0] code,
    input  [ 5:0] code_length,
    input         code_first,
    input         code_last,
    input         code_ue,
    output        pack_idle,
    output        pay_valid,
    output [63:0] pay_data,
    output        pay_last,
    output        pay_ue,
    output        held_fail
);

  localparam WORD_W = 64;
  localparam MERGE_W = 96;
  localparam FILL_W = 7;
  // fewer than 64 bits are held, so the held count needs no top bit that an upset could set
  localparam HELD_W = 6;
  localparam [FILL_W-1:0] WORD_BITS = 7'd64;

  reg  [ WORD_W-1:0] buffer_reg;
  reg  [ HELD_W-1:0] fill_reg;
  reg                flush_reg;
  // even parity of the held bits and their count
  reg                held_par_reg;
  reg                idle_bad_reg;
  reg                event_reg;
  reg                ue_reg;
  reg                pay_valid_reg;
  reg  [ WORD_W-1:0] pay_data_reg;
  reg                pay_last_reg;
  reg                pay_ue_reg;

  wire [MERGE_W-1:0] placed;
  wire [MERGE_W-1:0] merged;
  wire [ FILL_W-1:0] total;
  wire               emit_full;
  wire               exact_end;
  wire [ WORD_W-1:0] rest;
  wire [ HELD_W-1:0] rest_fill;
  wire               flush_want;
  wire               emit_flush;
  wire               ue_next;
  wire               held_bad;
  wire               event_end;
  wire               idle_fail;

  // append the code above the bits already held
  assign placed = {{MERGE_W - 32{1'b0}}, code} << fill_reg;
  assign merged = {{MERGE_W - WORD_W{1'b0}}, buffer_reg} | (code_valid ? placed : {MERGE_W{1'b0}});
  assign total = {1'b0, fill_reg} + (code_valid ? {1'b0, code_length} : {FILL_W{1'b0}});

  assign emit_full = (total >= WORD_BITS);
  assign exact_end = code_valid & code_last & (total == WORD_BITS);
  assign rest = emit_full ? {{2 * WORD_W - MERGE_W{1'b0}}, merged[MERGE_W-1:WORD_W]} :
      merged[WORD_W-1:0];
  // the count left after a full word is the sum less 64, which is its low bits
  assign rest_fill = total[HELD_W-1:0];

  // the zero-padded last word waits one cycle after a full word, so words stay two cycles apart
  assign flush_want = flush_reg | (code_valid & code_last & ~exact_end);
  assign emit_flush = ~emit_full & ~pay_valid_reg & flush_want;

  // Bits held across cycles are checked every cycle, and an upset marks the event uncorrectable.
  // An upset between events is dropped with the held bits, because a held count would keep the
  // packer busy, and it still marks the next event.
  assign held_bad = (^{buffer_reg, fill_reg}) != held_par_reg;
  assign event_end = (emit_full & exact_end) | emit_flush;
  assign idle_fail = held_bad & ~event_reg & ~code_valid;
  assign ue_next = (~(code_valid & code_first) & ue_reg) |
      (code_valid & (code_ue | (code_first & idle_bad_reg))) | held_bad;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {WORD_W{1'b0}};
      fill_reg <= {HELD_W{1'b0}};
      held_par_reg <= 1'b0;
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
      if (emit_flush || idle_fail) begin
        buffer_reg   <= {WORD_W{1'b0}};
        fill_reg     <= {HELD_W{1'b0}};
        held_par_reg <= 1'b0;
        flush_reg    <= 1'b0;
      end else begin
        buffer_reg   <= rest;
        fill_reg     <= rest_fill;
        held_par_reg <= ^{rest, rest_fill};
        flush_reg    <= flush_want;
      end
    end
  end

  always @(posedge clk) begin
    pay_data_reg <= emit_full ? merged[WORD_W-1:0] : rest;
    pay_ue_reg   <= ue_next;
  end

  assign pack_idle = ~flush_reg & (fill_reg == {HELD_W{1'b0}}) & ~pay_valid_reg;
  assign pay_valid = pay_valid_reg;
  assign pay_data = pay_data_reg;
  assign pay_last = pay_last_reg;
  assign pay_ue = pay_ue_reg;
  assign held_fail = held_bad;

endmodule
