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
    output                     table_fail,
    output                     flag_all,
    output                     fix
);

  localparam SEQ_W = `CRS_SEQ_W;
  // a ring word is rewritten within 4,096 frames, so after that no poisoned word is left
  localparam [SEQ_W-1:0] EXPIRY = 4096 + 8;
  localparam SUSPECT_W = 13;
  localparam TABLE_W = MACROS + MACROS * ADDR_W + 1 + SEQ_W;

  reg  [       MACROS-1:0] entry_valid_reg;
  reg  [MACROS*ADDR_W-1:0] entry_addr_reg;
  reg                      overflow_reg;
  reg  [        SEQ_W-1:0] overflow_seq_reg;
  reg  [       MACROS-1:0] hit_s1_reg;
  reg  [       MACROS-1:0] hit_s2_reg;
  wire [       MACROS-1:0] entry_full;
  wire [       MACROS-1:0] entry_parity_next;

  genvar k;
  generate
    for (k = 0; k < MACROS; k = k + 1) begin : g_macro
      wire [ADDR_W-1:0] entry_addr = entry_addr_reg[k*ADDR_W+:ADDR_W];
      wire wr_same = entry_valid_reg[k] & (entry_addr == wr_addr[k*ADDR_W+:ADDR_W]);
      wire rd_same = entry_valid_reg[k] & (entry_addr == rd_addr[k*ADDR_W+:ADDR_W]);

      assign entry_full[k] = wr_valid[k] & wr_bad[k] & entry_valid_reg[k] & ~wr_same;

      // a good write of the poisoned word clears its entry
      always @(posedge clk) begin
        if (!rst_n) begin
          entry_valid_reg[k] <= 1'b0;
        end else if (wr_valid[k] && wr_bad[k] && !entry_valid_reg[k]) begin
          entry_valid_reg[k] <= 1'b1;
        end else if (wr_valid[k] && !wr_bad[k] && wr_same) begin
          entry_valid_reg[k] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          entry_addr_reg[k*ADDR_W+:ADDR_W] <= {ADDR_W{1'b0}};
        end else if (wr_valid[k] && wr_bad[k] && !entry_valid_reg[k]) begin
          entry_addr_reg[k*ADDR_W+:ADDR_W] <= wr_addr[k*ADDR_W+:ADDR_W];
        end
      end

      // The parity change is formed for a good and for a bad write, and the write's check, which
      // comes late from the decoders, only picks one.
      wire entry_parity = entry_valid_reg[k] ^ (^entry_addr);
      wire parity_if_bad = (wr_valid[k] & ~entry_valid_reg[k]) ? ~^wr_addr[k*ADDR_W+:ADDR_W] :
          entry_parity;
      wire parity_if_good = (wr_valid[k] & wr_same) ? ^entry_addr : entry_parity;

      assign entry_parity_next[k] = wr_bad[k] ? parity_if_bad : parity_if_good;

      always @(posedge clk) begin
        if (!rst_n) begin
          hit_s1_reg[k] <= 1'b0;
          hit_s2_reg[k] <= 1'b0;
        end else begin
          hit_s1_reg[k] <= rd_valid[k] & (rd_same | overflow_reg);
          hit_s2_reg[k] <= hit_s1_reg[k];
        end
      end
    end
  endgenerate

  // A second poisoned word of one macro makes every word of every ring suspect until all of them
  // have been rewritten, which flags more windows than needed but never misses one.
  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg     <= 1'b0;
      overflow_seq_reg <= {SEQ_W{1'b0}};
    end else if (|entry_full) begin
      overflow_reg     <= 1'b1;
      overflow_seq_reg <= cur_seq;
    end else if (cur_seq - overflow_seq_reg > EXPIRY) begin
      overflow_reg <= 1'b0;
    end
  end

  assign rsp_poison = hit_s2_reg;

  // The table carries one parity bit, formed from the value it takes next. A failure, like a
  // failure of the writer's positions, flags every sample the readout sends until every ring word
  // has been written again.
  wire overflow_set = |entry_full;
  wire overflow_expire = overflow_reg & (cur_seq - overflow_seq_reg > EXPIRY);
  wire overflow_parity_next = overflow_set ? ~^cur_seq :
      (overflow_reg & ~overflow_expire) ^ (^overflow_seq_reg);
  wire [TABLE_W-1:0] table_now = {entry_valid_reg, entry_addr_reg, overflow_reg, overflow_seq_reg};
  reg table_parity_reg;
  reg table_fail_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_parity_reg <= 1'b0;
      table_fail_reg   <= 1'b0;
    end else begin
      table_parity_reg <= (^entry_parity_next) ^ overflow_parity_next;
      table_fail_reg   <= (^table_now) != table_parity_reg;
    end
  end

  assign table_fail = table_fail_reg;

  // frames left to flag after a failed check, voted
  wire suspect_active;
  wire [SUSPECT_W-1:0] suspect_left;
  wire suspect_restart = writer_fail | table_fail_reg;
  wire suspect_end = suspect_left == {SUSPECT_W{1'b0}};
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
      .fix(fix)
  );

  assign flag_all = suspect_active | suspect_restart;

endmodule
