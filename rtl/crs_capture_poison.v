`include "crs_defs.vh"

module crs_capture_poison #(
    parameter MACROS = 8,
    parameter ADDR_W = 11
) (
    input                      clk,
    input                      rst_n,
    input  [   `CRS_SEQ_W-1:0] cur_seq,
    input  [       MACROS-1:0] wr_valid,
    input  [MACROS*ADDR_W-1:0] wr_addr,
    input  [       MACROS-1:0] wr_bad,
    input  [       MACROS-1:0] rd_valid,
    input  [MACROS*ADDR_W-1:0] rd_addr,
    output [       MACROS-1:0] rsp_poison,
    input                      frame_start,
    input                      writer_fail,
    input                      armed,
    output                     table_fail,
    output                     flag_all,
    output                     fix,
    output                     pair_fix
);

  localparam SEQ_W = `CRS_SEQ_W;
  // a ring word is rewritten within 4,096 frames, so after that no poisoned word is left
  localparam [SEQ_W-1:0] EXPIRY = 4096 + 8;
  localparam SUSPECT_W = 13;
  localparam TABLE_W = MACROS + MACROS * ADDR_W + 1 + 2 * SEQ_W;

  // The write's check comes late from the decoders, so each ring write is registered here with
  // its frame and taken into the table a cycle later. A read compares with the table's next value,
  // which holds that write, so the flags are those of a table updated in the write's own cycle.
  reg  [       MACROS-1:0] write_valid_reg;
  reg  [       MACROS-1:0] write_poisoned_reg;
  reg  [       MACROS-1:0] write_clean_reg;
  reg  [MACROS*ADDR_W-1:0] write_addr_reg;
  reg  [       MACROS-1:0] write_parity_reg;
  reg  [       MACROS-1:0] write_parity_inv_reg;
  reg  [       MACROS-1:0] write_addr_parity_reg;
  reg  [       MACROS-1:0] write_addr_parity_inv_reg;
  reg  [        SEQ_W-1:0] write_seq_reg;
  wire [       MACROS-1:0] write_fail;
  wire [       MACROS-1:0] write_fix;

  reg  [       MACROS-1:0] entry_valid_reg;
  reg  [MACROS*ADDR_W-1:0] entry_addr_reg;
  reg                      overflow_reg;
  reg  [        SEQ_W-1:0] overflow_seq_reg;
  reg  [       MACROS-1:0] hit_s1_reg;
  reg  [       MACROS-1:0] hit_s2_reg;
  wire [       MACROS-1:0] entry_valid_next;
  wire [MACROS*ADDR_W-1:0] entry_addr_next;
  wire [       MACROS-1:0] entry_full;
  wire                     overflow_next;
  wire [        SEQ_W-1:0] overflow_seq_next;

  genvar k;
  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_macro
      wire [ADDR_W-1:0] entry_addr = entry_addr_reg[k*ADDR_W+:ADDR_W];
      wire [ADDR_W-1:0] write_addr = write_addr_reg[k*ADDR_W+:ADDR_W];
      wire write_same = entry_valid_reg[k] & (entry_addr == write_addr);
      // the two copies of the write's check disagree only after a flip, and then the word is
      // taken as poisoned, which can flag only the windows that hold it
      wire write_poisoned = write_poisoned_reg[k] | ~write_clean_reg[k];
      wire write_set = write_valid_reg[k] & write_poisoned & ~entry_valid_reg[k];
      // a good write of the poisoned word clears its entry
      wire write_clear = write_valid_reg[k] & ~write_poisoned & write_same;

      // The write's check is kept with its inverse, because a parity bit after it would not fit
      // 64 MHz. The valid and address carry one parity bit and the address alone another, each
      // kept twice, the second one inverted and reset to zero like the first, so that synthesis
      // keeps the two apart. A pair fails only where both disagree with the registers. Without
      // a write the address is read by nothing, so a failure of both pairs, which only an address
      // flip gives, is taken only with a write.
      always @(posedge clk) begin
        if (!rst_n) begin
          write_valid_reg[k]               <= 1'b0;
          write_poisoned_reg[k]            <= 1'b0;
          write_clean_reg[k]               <= 1'b0;
          write_addr_reg[k*ADDR_W+:ADDR_W] <= {ADDR_W{1'b0}};
          write_parity_reg[k]              <= 1'b0;
          write_parity_inv_reg[k]          <= 1'b0;
          write_addr_parity_reg[k]         <= 1'b0;
          write_addr_parity_inv_reg[k]     <= 1'b0;
        end else begin
          write_valid_reg[k] <= wr_valid[k];
          write_poisoned_reg[k] <= wr_bad[k];
          write_clean_reg[k] <= ~wr_bad[k];
          write_addr_reg[k*ADDR_W+:ADDR_W] <= wr_addr[k*ADDR_W+:ADDR_W];
          write_parity_reg[k] <= wr_valid[k] ^ (^wr_addr[k*ADDR_W+:ADDR_W]);
          write_parity_inv_reg[k] <= ~(wr_valid[k] ^ (^wr_addr[k*ADDR_W+:ADDR_W]));
          write_addr_parity_reg[k] <= ^wr_addr[k*ADDR_W+:ADDR_W];
          write_addr_parity_inv_reg[k] <= ~^wr_addr[k*ADDR_W+:ADDR_W];
        end
      end

      wire addr_parity = ^write_addr;
      wire write_parity = write_valid_reg[k] ^ addr_parity;
      wire write_bad = (write_parity_reg[k] != write_parity) &
          (write_parity_inv_reg[k] == write_parity);
      wire addr_bad = (write_addr_parity_reg[k] != addr_parity) &
          (write_addr_parity_inv_reg[k] == addr_parity);

      assign write_fail[k] = write_bad & (write_valid_reg[k] | ~addr_bad);
      assign write_fix[k] = (write_parity_reg[k] == write_parity_inv_reg[k]) |
          (write_addr_parity_reg[k] == write_addr_parity_inv_reg[k]) |
          (write_valid_reg[k] & (write_poisoned_reg[k] == write_clean_reg[k]));

      // table update
      assign entry_full[k] = write_valid_reg[k] & write_poisoned & entry_valid_reg[k] & ~write_same;
      assign entry_valid_next[k] = write_set | (entry_valid_reg[k] & ~write_clear);
      assign entry_addr_next[k*ADDR_W+:ADDR_W] = write_set ? write_addr : entry_addr;

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_valid_reg[k] <= 1'b0;
          entry_addr_reg[k*ADDR_W+:ADDR_W] <= {ADDR_W{1'b0}};
        end else begin
          entry_valid_reg[k] <= entry_valid_next[k];
          entry_addr_reg[k*ADDR_W+:ADDR_W] <= entry_addr_next[k*ADDR_W+:ADDR_W];
        end
      end

      // read lookup
      wire rd_same = entry_valid_next[k] &
          (entry_addr_next[k*ADDR_W+:ADDR_W] == rd_addr[k*ADDR_W+:ADDR_W]);

      always @(posedge clk) begin
        if (!rst_n) begin
          hit_s1_reg[k] <= 1'b0;
          hit_s2_reg[k] <= 1'b0;
        end else begin
          hit_s1_reg[k] <= rd_valid[k] & (rd_same | overflow_next);
          hit_s2_reg[k] <= hit_s1_reg[k];
        end
      end
    end
  endgenerate

  // A second poisoned word of one macro makes every word of every ring suspect until all of them
  // have been rewritten, which flags more windows than needed but never misses one.
  wire overflow_set = |entry_full;
  wire overflow_expire = write_seq_reg - overflow_seq_reg > EXPIRY;

  assign overflow_next = overflow_set | (overflow_reg & ~overflow_expire);
  assign overflow_seq_next = overflow_set ? write_seq_reg : overflow_seq_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_seq_reg    <= {SEQ_W{1'b0}};
      overflow_reg     <= 1'b0;
      overflow_seq_reg <= {SEQ_W{1'b0}};
    end else begin
      write_seq_reg    <= cur_seq;
      overflow_reg     <= overflow_next;
      overflow_seq_reg <= overflow_seq_next;
    end
  end

  assign rsp_poison = hit_s2_reg;

  // The table and the write's frame carry one parity bit, formed from the value they take next
  // and kept twice like the write's bits. A failure, like a failure of the writer's positions,
  // flags every sample the readout sends until every ring word has been written again.
  wire [TABLE_W-1:0] table_now = {
    entry_valid_reg, entry_addr_reg, overflow_reg, overflow_seq_reg, write_seq_reg
  };
  wire [TABLE_W-1:0] table_next = {
    entry_valid_next, entry_addr_next, overflow_next, overflow_seq_next, cur_seq
  };
  wire table_parity_now = ^table_now;
  reg table_parity_reg;
  reg table_parity_inv_reg;
  wire table_fail_value;
  wire table_fail_fix;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_parity_reg     <= 1'b0;
      table_parity_inv_reg <= 1'b0;
    end else begin
      table_parity_reg     <= ^table_next;
      table_parity_inv_reg <= ~^table_next;
    end
  end

  wire table_bad = (table_parity_now != table_parity_reg) &
      (table_parity_now == table_parity_inv_reg);

  // voted like the writer's result, which starts the same flagged span
  crs_tmr_word #(
      .WIDTH(1),
      .RESET(1'b0)
  ) u_table_fail (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(table_bad | (|write_fail)),
      .value(table_fail_value),
      .fix(table_fail_fix)
  );

  assign table_fail = table_fail_value;

  // frames left to flag after a failed check, voted
  wire suspect_active;
  wire [SUSPECT_W-1:0] suspect_left;
  wire suspect_restart = writer_fail | table_fail_value;
  wire suspect_end = suspect_left == {SUSPECT_W{1'b0}};
  wire suspect_fix;
  wire [SUSPECT_W:0] suspect_next = suspect_restart ? {1'b1, EXPIRY[SUSPECT_W-1:0]} :
      !frame_start ? {suspect_active, suspect_left} :
      suspect_end ? {1'b0, suspect_left} : {suspect_active, suspect_left - 1'b1};

  crs_tmr_word #(
      .WIDTH(SUSPECT_W + 1),
      .RESET({(SUSPECT_W + 1) {1'b0}})
  ) u_suspect (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(suspect_next),
      .value({suspect_active, suspect_left}),
      .fix(suspect_fix)
  );

  assign flag_all = suspect_active | suspect_restart;
  assign fix = suspect_fix | table_fail_fix;

  // a copy of a check bit that differs from its pair was flipped alone, and nothing failed
  assign pair_fix = armed & ((table_parity_reg == table_parity_inv_reg) | (|write_fix));

endmodule
