`include "crs_defs.vh"

module crs_dwt53_errq #(
    parameter [5:0] MEM_BASE = 6'd0
) (
    input         clk,
    input         rst_n,
    input  [ 4:0] report_valid,
    input  [ 4:0] report_ue,
    input  [24:0] report_addr,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output        err_lost
);

  localparam SOURCES = 5;
  localparam ADDR_W = 5;
  localparam DEPTH = 8;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // entry: address, source, ue
  localparam ENTRY_W = ADDR_W + 4;

  reg  [  DEPTH*ENTRY_W-1:0] queue_reg;
  reg  [        COUNT_W-1:0] count_reg;
  reg                        err_valid_reg;
  reg                        err_lost_reg;
  reg  [        ENTRY_W-1:0] err_entry_reg;

  reg  [  DEPTH*ENTRY_W-1:0] queue_next;
  reg  [        COUNT_W-1:0] fill;
  reg  [SOURCES*ENTRY_W-1:0] incoming;
  reg  [SOURCES*COUNT_W-1:0] position;
  wire                       pop;
  wire [        COUNT_W-1:0] base;
  wire [        COUNT_W-1:0] arrivals;
  wire [        COUNT_W+1:0] total;

  // reports of one cycle enter in memory order behind the entries already held
  assign pop = (count_reg != {COUNT_W{1'b0}});
  assign base = count_reg - {{COUNT_W - 1{1'b0}}, pop};
  assign arrivals = {3'd0, report_valid[0]} + {3'd0, report_valid[1]} +
      {3'd0, report_valid[2]} + {3'd0, report_valid[3]} + {3'd0, report_valid[4]};
  assign total = {2'b00, base} + {2'b00, arrivals};

  always @(*) begin : place
    integer source;
    integer slot;
    fill = base;
    for (source = 0; source < SOURCES; source = source + 1) begin
      incoming[source*ENTRY_W+:ENTRY_W] = {
        report_addr[source*ADDR_W+:ADDR_W], source[2:0], report_ue[source]
      };
      position[source*COUNT_W+:COUNT_W] = fill;
      if (report_valid[source]) fill = fill + 1'b1;
    end

    for (slot = 0; slot < DEPTH; slot = slot + 1) begin
      if (slot < DEPTH - 1 && pop)
        queue_next[slot*ENTRY_W+:ENTRY_W] = queue_reg[(slot+1)*ENTRY_W+:ENTRY_W];
      else queue_next[slot*ENTRY_W+:ENTRY_W] = queue_reg[slot*ENTRY_W+:ENTRY_W];
      for (source = 0; source < SOURCES; source = source + 1) begin
        if (report_valid[source] && position[source*COUNT_W+:COUNT_W] == slot[COUNT_W-1:0]) begin
          queue_next[slot*ENTRY_W+:ENTRY_W] = incoming[source*ENTRY_W+:ENTRY_W];
        end
      end
    end
  end

  // a burst beyond the queue loses its last reports, which err_lost reports
  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {COUNT_W{1'b0}};
      err_valid_reg <= 1'b0;
      err_lost_reg <= 1'b0;
    end else begin
      count_reg <= (total > {2'b00, FULL}) ? FULL : total[COUNT_W-1:0];
      err_valid_reg <= pop;
      err_lost_reg <= (total > {2'b00, FULL});
    end
  end

  always @(posedge clk) begin
    queue_reg <= queue_next;
    err_entry_reg <= queue_reg[ENTRY_W-1:0];
  end

  assign err_valid = err_valid_reg;
  assign err_lost = err_lost_reg;
  assign err_ue = err_entry_reg[0];
  // the last source is the written flags, which have an identifier of their own
  assign err_mem = err_entry_reg[3] ? `CRS_MEM_STG_DWT53 : MEM_BASE + {4'd0, err_entry_reg[2:1]};
  assign err_addr = {{16 - ADDR_W{1'b0}}, err_entry_reg[ENTRY_W-1:4]};

endmodule
