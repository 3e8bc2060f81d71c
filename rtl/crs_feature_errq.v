module crs_feature_errq #(
    parameter SOURCES = 7,
    parameter DEPTH   = 2,
    parameter ADDR_W  = 4
) (
    input                       clk,
    input                       rst_n,
    input  [       SOURCES-1:0] report_valid,
    input  [       SOURCES-1:0] report_ue,
    input  [     6*SOURCES-1:0] report_mem,
    input  [SOURCES*ADDR_W-1:0] report_addr,
    output                      err_valid,
    output                      err_ue,
    output [               5:0] err_mem,
    output [              15:0] err_addr,
    output                      err_lost,
    output                      tmr_fix
);

  localparam COUNT_W = 4;
  localparam [COUNT_W-1:0] FULL = DEPTH;

  // entry: address, memory, ue
  localparam ENTRY_W = ADDR_W + 7;

  reg  [  DEPTH*ENTRY_W-1:0] queue_reg;
  // voted value of u_count
  wire [        COUNT_W-1:0] count_reg;
  reg                        err_valid_reg;
  reg  [        ENTRY_W-1:0] err_entry_reg;

  reg  [  DEPTH*ENTRY_W-1:0] queue_next;
  reg  [        COUNT_W-1:0] fill;
  reg  [SOURCES*ENTRY_W-1:0] incoming;
  reg  [SOURCES*COUNT_W-1:0] position;
  reg                        lost;
  wire                       pop;
  wire [        COUNT_W-1:0] base;

  // reports of one cycle take the free places in source order, which is memory order
  assign pop  = (count_reg != {COUNT_W{1'b0}});
  assign base = count_reg - {{COUNT_W - 1{1'b0}}, pop};

  always @(*) begin : place
    integer source;
    integer slot;
    fill = base;
    lost = 1'b0;
    for (source = 0; source < SOURCES; source = source + 1) begin
      incoming[source*ENTRY_W+:ENTRY_W] = {
        report_addr[source*ADDR_W+:ADDR_W], report_mem[source*6+:6], report_ue[source]
      };
      position[source*COUNT_W+:COUNT_W] = fill;
      if (report_valid[source]) begin
        if (fill == FULL) lost = 1'b1;
        else fill = fill + 1'b1;
      end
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

  // a flipped count would send stale entries or hold real ones, so it is voted
  crs_tmr_word #(
      .WIDTH(COUNT_W),
      .RESET({COUNT_W{1'b0}})
  ) u_count (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(1'b1),
      .wr_data(fill),
      .value(count_reg),
      .fix(tmr_fix)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= pop;
    end
  end

  always @(posedge clk) begin
    queue_reg     <= queue_next;
    err_entry_reg <= queue_reg[ENTRY_W-1:0];
  end

  assign err_valid = err_valid_reg;
  assign err_ue    = err_entry_reg[0];
  assign err_mem   = err_entry_reg[6:1];
  assign err_addr  = {{16 - ADDR_W{1'b0}}, err_entry_reg[ENTRY_W-1:7]};
  assign err_lost  = lost;

endmodule
