`include "crs_defs.vh"

module crs_dwt53_errq #(
    parameter [5:0] MEM_BASE = 6'd0
) (
    input         clk,
    input         rst_n,
    input  [ 6:0] report_valid,
    input  [ 6:0] report_ue,
    input  [34:0] report_addr,
    output        err_valid,
    output        err_ue,
    output [ 5:0] err_mem,
    output [15:0] err_addr,
    output        err_lost,
    output        tmr_fix
);

  localparam SOURCES = 7;
  localparam ADDR_W = 5;
  localparam DEPTH = 8;
  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // entry: address, source, ue
  localparam ENTRY_W = ADDR_W + 4;

  // voted values of the TMR words below
  wire [  DEPTH*ENTRY_W-1:0] queue_reg;
  wire [        COUNT_W-1:0] count;
  wire [        COUNT_W-1:0] count_next;
  wire                       err_valid_reg;
  wire                       err_lost_reg;
  wire [        ENTRY_W-1:0] err_entry_reg;
  wire [          DEPTH+1:0] word_fix;

  reg  [  DEPTH*ENTRY_W-1:0] queue_next;
  reg  [        COUNT_W-1:0] fill;
  reg  [SOURCES*ENTRY_W-1:0] incoming;
  reg  [SOURCES*COUNT_W-1:0] position;
  wire                       pop;
  wire [        COUNT_W-1:0] base;
  wire [        COUNT_W-1:0] arrivals;
  wire [        COUNT_W+1:0] total;

  // reports of one cycle enter in memory order behind the entries already held
  assign pop = (count != {COUNT_W{1'b0}});
  assign base = count - {{COUNT_W - 1{1'b0}}, pop};
  assign arrivals = {3'd0, report_valid[0]} + {3'd0, report_valid[1]} +
      {3'd0, report_valid[2]} + {3'd0, report_valid[3]} + {3'd0, report_valid[4]} +
      {3'd0, report_valid[5]} + {3'd0, report_valid[6]};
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
  assign count_next = (total > {2'b00, FULL}) ? FULL : total[COUNT_W-1:0];

  // a flipped count would send stale entries or hold real ones, so it is voted
  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(count_next),
      .value(count),
      .fix(word_fix[DEPTH])
  );

  // entries and port, one word an entry to keep the votes short
  genvar held;
  generate
    for (held = 0; held < DEPTH; held = held + 1) begin : g_place
      crs_tmr_word #(
          .WIDTH(ENTRY_W),
          .RESET({ENTRY_W{1'b0}})
      ) u_entry (
          .clk(clk),
          .rst_n(rst_n),
          .wr_en(1'b1),
          .wr_data(queue_next[held*ENTRY_W+:ENTRY_W]),
          .value(queue_reg[held*ENTRY_W+:ENTRY_W]),
          .fix(word_fix[held])
      );
    end
  endgenerate

  crs_tmr_word #(
      .WIDTH(ENTRY_W + 2),
      .RESET({(ENTRY_W + 2) {1'b0}})
  ) u_port (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data({queue_reg[ENTRY_W-1:0], pop, total > {2'b00, FULL}}),
      .value({err_entry_reg, err_valid_reg, err_lost_reg}),
      .fix(word_fix[DEPTH+1])
  );

  assign tmr_fix = |word_fix;

  assign err_valid = err_valid_reg;
  assign err_lost = err_lost_reg;
  assign err_ue = err_entry_reg[0];
  // sources 4 to 6 are the written flags and the control checks, which have identifiers of their own
  assign err_mem = !err_entry_reg[3] ? MEM_BASE + {4'd0, err_entry_reg[2:1]} :
      (err_entry_reg[2:1] == 2'd0) ? `CRS_MEM_STG_DWT53 : `CRS_MEM_CTL_LIFT;
  assign err_addr = {{16 - ADDR_W{1'b0}}, err_entry_reg[ENTRY_W-1:4]};

endmodule
