module crs_err_tally #(
    parameter SOURCES = 1
) (
    input                clk,
    input                rst_n,
    input  [SOURCES-1:0] found_valid,
    input  [SOURCES-1:0] found_ue,
    output [        2:0] ce_count,
    output [        2:0] ue_count,
    output               tmr_fix
);

  localparam SUM_W = 5;
  localparam [SUM_W-1:0] COUNT_MAX = 7;

  reg     [SUM_W-1:0] ce_found;
  reg     [SUM_W-1:0] ue_found;
  wire    [SUM_W-1:0] ce_total;
  wire    [SUM_W-1:0] ue_total;
  wire    [SUM_W-1:0] ce_sent;
  wire    [SUM_W-1:0] ue_sent;
  wire    [SUM_W-1:0] ce_rest;
  wire    [SUM_W-1:0] ce_rest_next;
  wire    [SUM_W-1:0] ue_rest_next;
  wire    [SUM_W-1:0] ue_rest;
  wire    [      3:0] word_fix;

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
  assign ce_total = ce_rest + ce_found;
  assign ue_total = ue_rest + ue_found;
  assign ce_sent = (ce_total > COUNT_MAX) ? COUNT_MAX : ce_total;
  assign ue_sent = (ue_total > COUNT_MAX) ? COUNT_MAX : ue_total;
  assign ce_rest_next = ce_total - ce_sent;
  assign ue_rest_next = ue_total - ue_sent;

  // A flipped carry would add or lose up to 31 counts, and a flipped count up to seven, so each is
  // a TMR word of its own, which keeps the parity of the next value narrow.
  crs_tmr_word #(
      .WIDTH(SUM_W),
      .RESET({SUM_W{1'b0}})
  ) u_ce_rest (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ce_rest_next),
      .value(ce_rest),
      .fix(word_fix[0])
  );

  crs_tmr_word #(
      .WIDTH(SUM_W),
      .RESET({SUM_W{1'b0}})
  ) u_ue_rest (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ue_rest_next),
      .value(ue_rest),
      .fix(word_fix[1])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_ce_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ce_sent[2:0]),
      .value(ce_count),
      .fix(word_fix[2])
  );

  crs_tmr_word #(
      .WIDTH(3),
      .RESET(3'd0)
  ) u_ue_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(ue_sent[2:0]),
      .value(ue_count),
      .fix(word_fix[3])
  );

  assign tmr_fix = |word_fix;

endmodule
