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
    output [       MACROS-1:0] rsp_poison
);

  localparam SEQ_W = `CRS_SEQ_W;
  // a ring word is rewritten within 4,096 frames, so after that no poisoned word is left
  localparam [SEQ_W-1:0] EXPIRY = 4096 + 8;

  reg  [       MACROS-1:0] entry_valid_reg;
  reg  [MACROS*ADDR_W-1:0] entry_addr_reg;
  reg                      overflow_reg;
  reg  [        SEQ_W-1:0] overflow_seq_reg;
  reg  [       MACROS-1:0] hit_s1_reg;
  reg  [       MACROS-1:0] hit_s2_reg;
  wire [       MACROS-1:0] entry_full;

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
        if (wr_valid[k] && wr_bad[k] && !entry_valid_reg[k])
          entry_addr_reg[k*ADDR_W+:ADDR_W] <= wr_addr[k*ADDR_W+:ADDR_W];
      end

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

endmodule
