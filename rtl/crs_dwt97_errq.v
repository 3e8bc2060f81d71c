module crs_dwt97_errq #(
    parameter SOURCES = 14
) (
    input                     clk,
    input                     rst_n,
    input  [     SOURCES-1:0] report_valid,
    input  [     SOURCES-1:0] report_ue,
    input  [   6*SOURCES-1:0] report_mem,
    input  [  16*SOURCES-1:0] report_addr,
    output                    err_valid,
    output                    err_ue,
    output [             5:0] err_mem,
    output [            15:0] err_addr,
    output [             2:0] err_ce_count,
    output [             2:0] err_ue_count,
    output                    err_lost
);

  localparam DEPTH = 2;
  localparam COUNT_W = 2;
  localparam ENTRY_W = 6 + 16 + 1;
  localparam TALLY_W = 6;
  localparam [TALLY_W-1:0] COUNT_MAX = 6'd7;

  reg  [  DEPTH*ENTRY_W-1:0] queue_reg;
  reg  [        COUNT_W-1:0] count_reg;
  reg                        err_valid_reg;
  reg  [        ENTRY_W-1:0] err_entry_reg;
  reg                        err_lost_reg;
  reg  [        TALLY_W-1:0] ce_pending_reg;
  reg  [        TALLY_W-1:0] ue_pending_reg;
  reg  [              2:0] ce_count_reg;
  reg  [              2:0] ue_count_reg;

  reg  [  DEPTH*ENTRY_W-1:0] queue_next;
  reg  [        COUNT_W-1:0] count_next;
  reg                        lost_next;
  reg  [        TALLY_W-1:0] ce_new;
  reg  [        TALLY_W-1:0] ue_new;
  wire                       pop;
  wire [        TALLY_W-1:0] ce_total;
  wire [        TALLY_W-1:0] ue_total;
  wire [        TALLY_W-1:0] ce_out;
  wire [        TALLY_W-1:0] ue_out;

  // the oldest entry leaves every cycle, arrivals follow in source order behind the rest
  assign pop = (count_reg != {COUNT_W{1'b0}});

  always @(*) begin : place
    integer source;
    integer slot;
    reg [COUNT_W:0] fill;
    queue_next = queue_reg;
    if (pop) queue_next[0+:ENTRY_W] = queue_reg[ENTRY_W+:ENTRY_W];
    fill = {1'b0, count_reg} - {{COUNT_W{1'b0}}, pop};
    lost_next = 1'b0;
    ce_new = {TALLY_W{1'b0}};
    ue_new = {TALLY_W{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      if (report_valid[source]) begin
        if (report_ue[source]) ue_new = ue_new + 1'b1;
        else ce_new = ce_new + 1'b1;
        if (fill < DEPTH) begin
          for (slot = 0; slot < DEPTH; slot = slot + 1) begin
            if (fill == slot[COUNT_W:0]) begin
              queue_next[slot*ENTRY_W+:ENTRY_W] = {
                report_mem[source*6+:6], report_addr[source*16+:16], report_ue[source]
              };
            end
          end
          fill = fill + 1'b1;
        end else begin
          lost_next = 1'b1;
        end
      end
    end
    count_next = fill[COUNT_W-1:0];
  end

  // counts go out at most seven a cycle, a larger burst is carried to the next cycles
  assign ce_total = ce_pending_reg + ce_new;
  assign ue_total = ue_pending_reg + ue_new;
  assign ce_out = (ce_total > COUNT_MAX) ? COUNT_MAX : ce_total;
  assign ue_out = (ue_total > COUNT_MAX) ? COUNT_MAX : ue_total;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      err_valid_reg <= 1'b0;
      err_lost_reg <= 1'b0;
      ce_pending_reg <= {TALLY_W{1'b0}};
      ue_pending_reg <= {TALLY_W{1'b0}};
      ce_count_reg <= 3'd0;
      ue_count_reg <= 3'd0;
    end else begin
      count_reg <= count_next;
      err_valid_reg <= pop;
      err_lost_reg <= lost_next;
      ce_pending_reg <= ce_total - ce_out;
      ue_pending_reg <= ue_total - ue_out;
      ce_count_reg <= ce_out[2:0];
      ue_count_reg <= ue_out[2:0];
    end
  end

  always @(posedge clk) begin
    queue_reg <= queue_next;
    err_entry_reg <= queue_reg[0+:ENTRY_W];
  end

  assign err_valid = err_valid_reg;
  assign err_ue = err_entry_reg[0];
  assign err_addr = err_entry_reg[16:1];
  assign err_mem = err_entry_reg[ENTRY_W-1:17];
  assign err_ce_count = ce_count_reg;
  assign err_ue_count = ue_count_reg;
  assign err_lost = err_lost_reg;

endmodule
