module crs_err_count #(
    parameter SOURCES = 1
) (
    input                clk,
    input                rst_n,
    input  [SOURCES-1:0] found_valid,
    input  [SOURCES-1:0] found_ue,
    output [        2:0] ce_count,
    output [        2:0] ue_count
);

  localparam SUM_W = 5;
  localparam [SUM_W-1:0] COUNT_MAX = 7;

  reg     [SUM_W-1:0] ce_found;
  reg     [SUM_W-1:0] ue_found;
  wire    [SUM_W-1:0] ce_total;
  wire    [SUM_W-1:0] ue_total;
  wire    [SUM_W-1:0] ce_sent;
  wire    [SUM_W-1:0] ue_sent;
  reg     [SUM_W-1:0] ce_rest_reg;
  reg     [SUM_W-1:0] ue_rest_reg;
  reg     [      2:0] ce_count_reg;
  reg     [      2:0] ue_count_reg;

  integer             s;

  always @(*) begin
    ce_found = {SUM_W{1'b0}};
    ue_found = {SUM_W{1'b0}};
    for (s = 0; s < SOURCES; s = s + 1) begin
      ce_found = ce_found + {{(SUM_W - 1) {1'b0}}, found_valid[s] & ~found_ue[s]};
      ue_found = ue_found + {{(SUM_W - 1) {1'b0}}, found_valid[s] & found_ue[s]};
    end
  end

  // more than seven words in one cycle carry over to the next cycles, so none is lost
  assign ce_total = ce_rest_reg + ce_found;
  assign ue_total = ue_rest_reg + ue_found;
  assign ce_sent  = (ce_total > COUNT_MAX) ? COUNT_MAX : ce_total;
  assign ue_sent  = (ue_total > COUNT_MAX) ? COUNT_MAX : ue_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_rest_reg  <= {SUM_W{1'b0}};
      ue_rest_reg  <= {SUM_W{1'b0}};
      ce_count_reg <= 3'd0;
      ue_count_reg <= 3'd0;
    end else begin
      ce_rest_reg  <= ce_total - ce_sent;
      ue_rest_reg  <= ue_total - ue_sent;
      ce_count_reg <= ce_sent[2:0];
      ue_count_reg <= ue_sent[2:0];
    end
  end

  assign ce_count = ce_count_reg;
  assign ue_count = ue_count_reg;

endmodule
